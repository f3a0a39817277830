// Oldest-first request register of the store buffer. The line it names stays
// on the port until the request is taken or the line leaves the wanted state.
// The line that follows a taken request is shown one cycle ahead.
module gl_sbuf_pick
  import gl_pkg::*;
  import gl_sbuf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input sbuf_vec_t i_in_state,
    input sbuf_vec_t i_want,
    input sbuf_vec_t i_older[SBUF_LINES],
    input logic i_taken,
    output logic o_present,
    output sbuf_id_t o_line,
    output logic o_next_valid,
    output sbuf_id_t o_next_line
);

  logic valid_r;
  sbuf_id_t line_r;
  sbuf_vec_t want;
  sbuf_vec_t pick;
  logic hold;

  assign o_present = valid_r && i_in_state[line_r];
  assign o_line = line_r;
  assign o_next_valid = (pick != '0);
  assign o_next_line = sbuf_encode(pick);
  assign hold = o_present && !i_taken;

  always_comb begin
    want = i_want;
    if (o_present) begin
      want[line_r] = 1'b0;
    end
    pick = sbuf_oldest(want, i_older);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (!hold) begin
      valid_r <= (pick != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      line_r <= sbuf_encode(pick);
    end
  end

`ifndef SYNTHESIS
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick));
  a_held_line_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold |=> o_line == $past(o_line));
`endif

endmodule
