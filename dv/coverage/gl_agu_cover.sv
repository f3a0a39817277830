// Cover points of the test plan in address generation and translation

module gl_agu_cover #(
    parameter int LD_PIPES = 2,
    parameter int SLOTS = 2,
    parameter int ASID_LSB = 44,
    parameter int ASID_WIDTH = 16,
    parameter int IMM_WIDTH = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [LD_PIPES-1:0] i_ld_issue_valid,
    input logic [LD_PIPES-1:0] o_ld_issue_ready,
    input logic [63:0] i_satp,
    input logic [1:0] i_priv,
    input logic i_sum,
    input logic i_mxr,
    input logic translate,
    input logic sv39,
    input logic satp_change,
    input logic i_sfence_valid,
    input logic o_ptw_req_valid,
    input logic i_ptw_req_ready,
    input logic i_ptw_rsp_valid,
    input logic i_ptw_rsp_page_fault,
    input logic i_ptw_rsp_access_fault,
    input logic [1:0] i_ptw_rsp_level,
    input logic [7:0] i_ptw_rsp_perm,
    input logic [63:0] i_ld_issue_base[LD_PIPES],
    input logic [IMM_WIDTH-1:0] i_ld_issue_imm[LD_PIPES],
    input logic i_st_issue_valid,
    input logic o_st_issue_ready,
    input logic [63:0] i_st_issue_base,
    input logic [IMM_WIDTH-1:0] i_st_issue_imm,
    input logic [SLOTS-1:0] walk_busy
);

  localparam logic [1:0] PRIV_U = 2'd0;
  localparam logic [1:0] PRIV_S = 2'd1;
  localparam int PTE_V = 0;
  localparam int PTE_G = 5;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;

  default clocking @(posedge i_clk);
  endclocking

  logic issued;
  logic leaf;
  assign issued = (i_ld_issue_valid & o_ld_issue_ready) != '0;
  assign leaf = i_ptw_rsp_valid && !i_ptw_rsp_page_fault && !i_ptw_rsp_access_fault;

  // An issued access whose address is not sign-extended from bit 38 (Sv39) or 47 (Sv48)
  function automatic logic canonical(input logic [63:0] base, input logic [IMM_WIDTH-1:0] imm);
    logic [63:0] va;
    va = base + 64'(signed'(imm));
    return sv39 ? (va[63:38] == '0 || va[63:38] == '1) : (va[63:47] == '0 || va[63:47] == '1);
  endfunction

  logic non_canonical;
  always_comb begin
    non_canonical = translate && i_st_issue_valid && o_st_issue_ready && !canonical(i_st_issue_base, i_st_issue_imm);
    for (int p = 0; p < LD_PIPES; p++) begin
      if (translate && i_ld_issue_valid[p] && o_ld_issue_ready[p] && !canonical(i_ld_issue_base[p], i_ld_issue_imm[p])) begin
        non_canonical = 1'b1;
      end
    end
  end

  // Pages and modes
  c_page_4k: cover property (disable iff (!i_rst_n) leaf && i_ptw_rsp_level == 2'd0);
  c_page_2m: cover property (disable iff (!i_rst_n) leaf && i_ptw_rsp_level == 2'd1);
  c_page_1g: cover property (disable iff (!i_rst_n) leaf && i_ptw_rsp_level == 2'd2);
  c_sv39_user: cover property (disable iff (!i_rst_n) issued && translate && sv39 && i_priv == PRIV_U);
  c_sv39_supervisor: cover property (disable iff (!i_rst_n) issued && translate && sv39 && i_priv == PRIV_S);
  c_sv48_user: cover property (disable iff (!i_rst_n) issued && translate && !sv39 && i_priv == PRIV_U);
  c_sv48_supervisor: cover property (disable iff (!i_rst_n) issued && translate && !sv39 && i_priv == PRIV_S);
  c_sum_in_supervisor: cover property (disable iff (!i_rst_n) issued && translate && i_priv == PRIV_S && i_sum);
  c_mxr: cover property (disable iff (!i_rst_n) issued && translate && i_mxr);
  c_asid_zero: cover property (disable iff (!i_rst_n)
      issued && translate && i_satp[ASID_LSB+:ASID_WIDTH] == '0);
  c_global_page: cover property (disable iff (!i_rst_n) leaf && i_ptw_rsp_perm[PTE_G]);
  c_pte_accessed_clear: cover property (disable iff (!i_rst_n)
      i_ptw_rsp_valid && i_ptw_rsp_perm[PTE_V] && !i_ptw_rsp_perm[PTE_A]);
  c_non_canonical: cover property (disable iff (!i_rst_n) non_canonical);
  c_pte_dirty_clear: cover property (disable iff (!i_rst_n)
      i_ptw_rsp_valid && i_ptw_rsp_perm[PTE_A] && !i_ptw_rsp_perm[PTE_D]);

  // Walks
  c_walk_request_held: cover property (disable iff (!i_rst_n) o_ptw_req_valid && !i_ptw_req_ready);
  c_two_walks: cover property (disable iff (!i_rst_n) walk_busy == '1);
  c_walk_response_other_pending: cover property (disable iff (!i_rst_n) i_ptw_rsp_valid && walk_busy == '1);
  c_walk_page_fault: cover property (disable iff (!i_rst_n) i_ptw_rsp_valid && i_ptw_rsp_page_fault);
  c_sfence: cover property (disable iff (!i_rst_n) i_sfence_valid);
  c_sfence_walk_in_flight: cover property (disable iff (!i_rst_n) i_sfence_valid && walk_busy != '0);
  c_satp_change_walk_in_flight: cover property (disable iff (!i_rst_n) satp_change && walk_busy != '0);

  // Reset with a walk in flight, and its response in the first reset cycle
  c_reset_walk_in_flight: cover property (!i_rst_n && $past(i_rst_n) && $past(walk_busy != '0));
  c_walk_response_in_reset: cover property (!i_rst_n && $past(i_rst_n) && i_ptw_rsp_valid);

endmodule

bind gl_agu gl_agu_cover #(
    .LD_PIPES(LD_PIPES),
    .SLOTS(TLB_MISS_SLOTS),
    .ASID_LSB(SATP_ASID_LSB),
    .ASID_WIDTH(ASID_WIDTH),
    .IMM_WIDTH(IMM_WIDTH)
) u_cover (
    .*,
    .walk_busy(u_walk.busy_r)
);
