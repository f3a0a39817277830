// Response decode for the MSHRs, one cycle ahead of use. The link registers
// each response before the MSHRs consume it, so we decode the response as it
// enters that register, against the MSHR state it will meet one cycle later,
// and hand the outcome and the fill-beat notice on from flops. The only state
// change that can meet a legal response is the previous response to the same
// MSHR, so that one is forwarded.
module gl_mshr_rsp
  import gl_pkg::*;
  import gl_mshr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Response entering the link's register
    input logic i_next_valid,
    input l2_rsp_op_e i_next_op,
    input logic [L2_TXN_ID_WIDTH-1:0] i_next_id,
    input logic i_next_beat,
    input logic i_next_error,

    // MSHR state
    input logic [MSHR_NUM-1:0] i_mshr_valid,
    input mshr_phase_e i_mshr_phase[MSHR_NUM],
    input logic [MSHR_NUM-1:0] i_mshr_upgrade,
    input logic [MSHR_NUM-1:0] i_mshr_error,
    input logic [MSHR_NUM-1:0] i_mshr_lost,
    input logic [MSHR_NUM-1:0] i_mshr_lost_set,

    // Decode of the response the link presents this cycle
    output logic o_data_expected,
    output logic o_grant_expected,
    output logic o_grant_lost,
    output logic o_beat0_take,
    output logic o_last_take,
    output logic o_last_error,

    // Fill beat that o_fill carries in the next cycle
    output logic o_fill_next_valid,
    output mshr_id_t o_fill_next_mshr_id,
    output logic o_fill_next_beat,
    output logic o_fill_next_last,
    output logic o_fill_next_no_data
);

  logic is_mshr;
  mshr_id_t id;
  logic forward;
  mshr_phase_e phase;
  logic beat0_error;
  logic lost;
  logic data_expected;
  logic grant_expected;
  logic beat0_take;
  logic last_take;
  logic last_error;

  logic data_expected_r;
  logic grant_expected_r;
  logic grant_lost_r;
  logic beat0_take_r;
  logic last_take_r;
  logic last_error_r;
  logic error_r;
  logic notice_valid_r;
  mshr_id_t notice_id_r;
  logic notice_beat_r;
  logic notice_no_data_r;

  assign is_mshr = (i_next_id < L2_TXN_ID_WIDTH'(L2_ID_WBB_BASE));
  assign id = i_next_id[MSHR_ID_WIDTH-1:0];

  // State of the addressed MSHR after this cycle's response
  assign forward = (beat0_take_r || last_take_r) && (notice_id_r == id);

  always_comb begin
    phase = i_mshr_phase[id];
    beat0_error = i_mshr_error[id];
    if (forward) begin
      phase = last_take_r ? MSHR_DONE : MSHR_FILL;
      if (beat0_take_r) begin
        beat0_error = error_r;
      end
    end
  end

  assign lost = i_mshr_lost[id] || i_mshr_lost_set[id];

  // Expected messages and the beats taken
  assign data_expected = is_mshr && i_mshr_valid[id] &&
      (phase == (i_next_beat ? MSHR_FILL : MSHR_WAIT));
  assign grant_expected = is_mshr && i_mshr_valid[id] && (phase == MSHR_WAIT) && i_mshr_upgrade[id];
  assign beat0_take = i_next_valid && (i_next_op == L2_RSP_GRANT_DATA) && data_expected &&
      !i_next_beat;
  assign last_take = i_next_valid && (((i_next_op == L2_RSP_GRANT_DATA) && data_expected &&
      i_next_beat) || ((i_next_op == L2_RSP_GRANT) && grant_expected));
  assign last_error = i_next_error || ((i_next_op == L2_RSP_GRANT_DATA) ? beat0_error : lost);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat0_take_r <= 1'b0;
      last_take_r <= 1'b0;
      notice_valid_r <= 1'b0;
    end else begin
      beat0_take_r <= beat0_take;
      last_take_r <= last_take;
      notice_valid_r <= (beat0_take && !i_next_error) || (last_take && !last_error);
    end
  end

  always_ff @(posedge i_clk) begin
    data_expected_r <= data_expected;
    grant_expected_r <= grant_expected;
    grant_lost_r <= i_next_valid && (i_next_op == L2_RSP_GRANT) && grant_expected && lost &&
        !i_next_error;
    last_error_r <= last_error;
    error_r <= i_next_error;
    notice_id_r <= id;
    notice_beat_r <= i_next_beat || (i_next_op == L2_RSP_GRANT);
    notice_no_data_r <= (i_next_op == L2_RSP_GRANT);
  end

  assign o_data_expected = data_expected_r;
  assign o_grant_expected = grant_expected_r;
  assign o_grant_lost = grant_lost_r;
  assign o_beat0_take = beat0_take_r;
  assign o_last_take = last_take_r;
  assign o_last_error = last_error_r;

  assign o_fill_next_valid = notice_valid_r;
  assign o_fill_next_mshr_id = notice_id_r;
  assign o_fill_next_beat = notice_beat_r;
  assign o_fill_next_last = last_take_r;
  assign o_fill_next_no_data = notice_no_data_r;

`ifndef SYNTHESIS
  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(beat0_take_r && last_take_r));
  a_notice_is_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_next_valid |-> beat0_take_r || last_take_r);
`endif

endmodule
