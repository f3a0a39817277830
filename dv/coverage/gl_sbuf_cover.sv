// Cover points of the test plan in the store buffer: coalescing, drain, ownership and the head port

module gl_sbuf_cover #(
    parameter int SBUF_LINES = 16,
    parameter int LINE_WIDTH = 50
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SBUF_LINES-1:0] valid_r,
    input logic [SBUF_LINES-1:0] stage_match,
    input logic o_drain_bank_valid,
    input logic o_drain_bank_urgent,
    input logic i_drain_bank_grant,
    input logic refused_valid,
    input logic drain_hold,
    input logic o_own_valid,
    input logic o_own_upgrade,
    input logic i_own_ready,
    input logic vt_update,
    input logic vt_update_amo,
    input logic i_flush_valid,
    input logic i_snoop_check_valid,
    input logic [LINE_WIDTH-1:0] i_snoop_check_line,
    input logic o_resv_hold,
    input logic [LINE_WIDTH-1:0] o_resv_line,
    input logic line_left,
    input logic [LINE_WIDTH-1:0] line_left_line,

    input logic [3:0] head_state,
    input logic [1:0] head_kind,
    input logic head_cmpl_fire,
    input logic resv_valid,
    input logic [LINE_WIDTH-1:0] resv_line,
    input logic resv_hit
);

  // States and kinds of gl_sbuf_amo
  localparam logic [1:0] KIND_LR = 2'd1;
  localparam logic [1:0] KIND_SC = 2'd2;
  localparam logic [3:0] HEAD_OWN = 4'd3;
  localparam logic [3:0] HEAD_OWN_WAIT = 4'd4;

  default clocking @(posedge i_clk);
  endclocking

  logic head_in_own;
  assign head_in_own = head_state == HEAD_OWN || head_state == HEAD_OWN_WAIT;

  // Lines
  c_store_coalesces: cover property (disable iff (!i_rst_n) stage_match != '0);
  c_store_buffer_full: cover property (disable iff (!i_rst_n) valid_r == '1);
  c_urgent_drain: cover property (disable iff (!i_rst_n) o_drain_bank_valid && o_drain_bank_urgent && i_drain_bank_grant);
  c_drain_write_refused: cover property (disable iff (!i_rst_n) refused_valid);
  c_drain_holds_snoop: cover property (disable iff (!i_rst_n) drain_hold);
  c_own_read_unique: cover property (disable iff (!i_rst_n) o_own_valid && !o_own_upgrade && i_own_ready);
  c_own_upgrade: cover property (disable iff (!i_rst_n) o_own_valid && o_own_upgrade && i_own_ready);
  c_value_table_store_update: cover property (disable iff (!i_rst_n) vt_update);
  c_value_table_atomic_update: cover property (disable iff (!i_rst_n) vt_update_amo);

  // Atomics at the head
  c_sc_succeeds: cover property (disable iff (!i_rst_n) head_cmpl_fire && head_kind == KIND_SC && resv_hit);
  c_sc_fails: cover property (disable iff (!i_rst_n) head_cmpl_fire && head_kind == KIND_SC && !resv_hit);
  c_lr_completes: cover property (disable iff (!i_rst_n) head_cmpl_fire && head_kind == KIND_LR);
  c_reservation_lost_to_eviction: cover property (disable iff (!i_rst_n)
      resv_valid && line_left && line_left_line == resv_line);
  c_snoop_held_off: cover property (disable iff (!i_rst_n)
      o_resv_hold && i_snoop_check_valid && i_snoop_check_line == o_resv_line);
  c_flush_in_ownership_request: cover property (disable iff (!i_rst_n) head_in_own && i_flush_valid);

endmodule

bind gl_sbuf gl_sbuf_cover #(
    .SBUF_LINES(SBUF_LINES),
    .LINE_WIDTH(LINE_ADDR_WIDTH)
) u_cover (
    .*,
    .vt_update(o_vt_update.valid),
    .vt_update_amo(o_vt_update_amo.valid),
    .line_left(i_line_left.valid),
    .line_left_line(i_line_left.line),
    .head_state(u_amo.state_r),
    .head_kind(u_amo.kind_r),
    .head_cmpl_fire(u_amo.cmpl_fire),
    .resv_valid(u_amo.resv_valid_r),
    .resv_line(u_amo.resv_line_r),
    .resv_hit(u_amo.resv_hit)
);
