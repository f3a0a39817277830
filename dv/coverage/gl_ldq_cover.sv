// Cover points of the test plan in the load queue: parking, replay and prediction checks

module gl_ldq_cover #(
    parameter int LD_PIPES = 2,
    parameter int DEC_LOADS = 2,
    parameter int LDQ_DEPTH = 64,
    parameter int IDX_WIDTH = 6,
    parameter int PARK_PORTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [PARK_PORTS-1:0] park_valid,
    input logic [3:0] park_reason[PARK_PORTS],
    input logic [LD_PIPES-1:0] o_replay_valid,
    input logic [LD_PIPES-1:0] i_replay_ready,
    input logic [LD_PIPES-1:0] o_replay_from_fill,
    input logic [LDQ_DEPTH-1:0] valid_r,
    input logic [LD_PIPES-1:0] o_cmpl_flush_younger,
    input logic i_flush_valid,

    input logic [DEC_LOADS-1:0] disp_fire,
    input logic [IDX_WIDTH-1:0] disp_slot[DEC_LOADS],
    input logic [LDQ_DEPTH-1:0] squash,
    input logic [LD_PIPES-1:0] ls2_valid,
    input logic [LD_PIPES-1:0] ls2_killed,
    input logic [IDX_WIDTH-1:0] ls2_idx[LD_PIPES],
    input logic [LD_PIPES-1:0] ls3_valid,
    input logic [LD_PIPES-1:0] ls3_killed,
    input logic [IDX_WIDTH-1:0] ls3_idx[LD_PIPES],
    input logic [LD_PIPES-1:0] ls4_valid,
    input logic [IDX_WIDTH-1:0] ls4_idx[LD_PIPES]
);

  // Wait reasons of gl_pkg
  localparam int REASONS = 10;

  default clocking @(posedge i_clk);
  endclocking

  logic [REASONS-1:0] parked_for;
  always_comb begin
    parked_for = '0;
    for (int port = 0; port < PARK_PORTS; port++) begin
      if (park_valid[port] && park_reason[port] < 4'(REASONS)) parked_for[park_reason[port]] = 1'b1;
    end
  end

  logic [LD_PIPES-1:0] replay_fire;
  assign replay_fire = o_replay_valid & i_replay_ready;

  // A slot dispatched again while its flushed load is still in LS2, LS3 or LS4. A live load's slot
  // is never free, so in LS4, which keeps no killed flag, a match alone means the load was flushed.
  logic flushed_slot_dispatched;
  logic [LD_PIPES-1:0] ls4_squashed;
  always_comb begin
    flushed_slot_dispatched = 1'b0;
    for (int k = 0; k < DEC_LOADS; k++) begin
      for (int p = 0; p < LD_PIPES; p++) begin
        if (disp_fire[k] && ((ls2_valid[p] && ls2_killed[p] && ls2_idx[p] == disp_slot[k]) ||
                             (ls3_valid[p] && ls3_killed[p] && ls3_idx[p] == disp_slot[k]) ||
                             (ls4_valid[p] && ls4_idx[p] == disp_slot[k]))) begin
          flushed_slot_dispatched = 1'b1;
        end
      end
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      ls4_squashed[p] = ls4_valid[p] && squash[ls4_idx[p]];
    end
  end

  c_park_replay: cover property (disable iff (!i_rst_n) parked_for[1]);
  c_park_bank: cover property (disable iff (!i_rst_n) parked_for[2]);
  c_park_mshr_full: cover property (disable iff (!i_rst_n) parked_for[3]);
  c_park_line_busy: cover property (disable iff (!i_rst_n) parked_for[4]);
  c_park_fill: cover property (disable iff (!i_rst_n) parked_for[5]);
  c_park_store_data: cover property (disable iff (!i_rst_n) parked_for[6]);
  c_park_store_address: cover property (disable iff (!i_rst_n) parked_for[7]);
  c_park_tlb: cover property (disable iff (!i_rst_n) parked_for[8]);
  c_park_head: cover property (disable iff (!i_rst_n) parked_for[9]);
  c_replay_to_fill_beat: cover property (disable iff (!i_rst_n) (replay_fire & o_replay_from_fill) != '0);
  c_replay_to_fill_beat_both: cover property (disable iff (!i_rst_n) (replay_fire & o_replay_from_fill) == '1);
  c_load_queue_full: cover property (disable iff (!i_rst_n) valid_r == '1);
  c_prediction_wrong_flush: cover property (disable iff (!i_rst_n) o_cmpl_flush_younger != '0);
  c_flushed_slot_dispatched: cover property (disable iff (!i_rst_n) flushed_slot_dispatched);
  c_flush_miss_in_ls4: cover property (disable iff (!i_rst_n) ls4_squashed != '0);

endmodule

// LS3 of one load pipe
module gl_ldq_ls3_cover (
    input logic i_clk,
    input logic i_rst_n,

    input logic o_cmpl_valid,
    input logic o_cmpl_exc,
    input logic [4:0] o_cmpl_cause,
    input logic pred_used
);

  localparam logic [4:0] CAUSE_LD_MISALIGNED = 5'd4;

  default clocking @(posedge i_clk);
  endclocking

  c_predicted_load_faults: cover property (disable iff (!i_rst_n) o_cmpl_valid && o_cmpl_exc && pred_used);
  c_predicted_load_misaligned: cover property (disable iff (!i_rst_n)
      o_cmpl_valid && o_cmpl_exc && pred_used && o_cmpl_cause == CAUSE_LD_MISALIGNED);

endmodule

bind gl_ldq gl_ldq_cover #(
    .LD_PIPES(LD_PIPES),
    .DEC_LOADS(DEC_LOADS),
    .LDQ_DEPTH(LDQ_DEPTH),
    .IDX_WIDTH(LDQ_IDX_WIDTH),
    .PARK_PORTS(PARK_PORTS)
) u_cover (
    .*,
    .ls2_valid({ls2_r[1].valid, ls2_r[0].valid}),
    .ls2_killed({ls2_r[1].killed, ls2_r[0].killed}),
    .ls2_idx('{ls2_r[0].idx, ls2_r[1].idx}),
    .ls3_valid({g_ls3[1].u_ls3.valid_r, g_ls3[0].u_ls3.valid_r}),
    .ls3_killed({g_ls3[1].u_ls3.killed_r, g_ls3[0].u_ls3.killed_r}),
    .ls3_idx('{g_ls3[0].u_ls3.idx_r, g_ls3[1].u_ls3.idx_r}),
    .ls4_valid(u_ls4.valid_r),
    .ls4_idx(u_ls4.idx_r)
);

bind gl_ldq_ls3 gl_ldq_ls3_cover u_cover (
    .*,
    .pred_used(info_r.pred_used)
);
