// Cover points of the test plan in the load queue: parking, replay and prediction checks

module gl_ldq_cover #(
    parameter int LD_PIPES = 2,
    parameter int LDQ_DEPTH = 64,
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
    input logic i_flush_valid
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
    .LDQ_DEPTH(LDQ_DEPTH),
    .PARK_PORTS(PARK_PORTS)
) u_cover (
    .*
);

bind gl_ldq_ls3 gl_ldq_ls3_cover u_cover (
    .*,
    .pred_used(info_r.pred_used)
);
