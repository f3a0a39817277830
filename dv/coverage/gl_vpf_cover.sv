// Cover points of the test plan in the value prefetch engine

module gl_vpf_cover #(
    parameter int DEC_LOADS = 2,
    parameter int OUTSTANDING = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [DEC_LOADS-1:0] i_cand_valid,
    input logic o_pf_valid,
    input logic i_pf_ready,
    input logic i_pf_held,
    input logic cancel,
    input logic [OUTSTANDING-1:0] busy,
    input logic [$clog2(OUTSTANDING)-1:0] issue_id,
    input logic o_evt_dropped_any,
    input logic miss_alloc,
    input logic miss_refused
);

  default clocking @(posedge i_clk);
  endclocking

  c_two_candidates: cover property (disable iff (!i_rst_n) i_cand_valid == '1);
  c_prefetch_issued: cover property (disable iff (!i_rst_n) o_pf_valid && i_pf_ready);
  c_prefetch_waits_for_pipe: cover property (disable iff (!i_rst_n) o_pf_valid && !i_pf_ready);
  c_prefetch_held_then_issued: cover property (disable iff (!i_rst_n)
      o_pf_valid && i_pf_held ##1 o_pf_valid && i_pf_ready);
  c_prefetch_passes_held_entry: cover property (disable iff (!i_rst_n)
      o_pf_valid && i_pf_held ##1 o_pf_valid && i_pf_held ##1
      o_pf_valid && i_pf_ready && issue_id != $past(issue_id));
  c_every_entry_busy: cover property (disable iff (!i_rst_n) busy == '1);
  c_cancel_with_prefetches: cover property (disable iff (!i_rst_n) cancel && busy != '0);
  c_prefetch_dropped: cover property (disable iff (!i_rst_n) o_evt_dropped_any);
  c_prefetch_allocates_mshr: cover property (disable iff (!i_rst_n) miss_alloc);
  c_prefetch_refused_mshr: cover property (disable iff (!i_rst_n) miss_refused);

endmodule

bind gl_vpf gl_vpf_cover #(
    .DEC_LOADS(DEC_LOADS),
    .OUTSTANDING(VPF_OUTSTANDING)
) u_cover (
    .*,
    .o_evt_dropped_any(o_evt_dropped != '0),
    .miss_alloc(ls4_alloc),
    .miss_refused(s4_valid_r && i_miss_rsp_valid[ls4_pipe_r] && miss_rsp.result != MISS_ALLOC)
);
