// Drain hold. When a store-buffer line gets ownership, by its fill or by a
// lookup that finds it in E or M, we keep snoops to that line in gl_mshr's
// check stage until its bytes are written, for HOLD_CYCLES cycles at most.
// Without it a hart that reads the line every few cycles snoops it back to S
// between each grant and the drain's write, and the store never drains. One
// line is held at a time, and the hold ends as soon as the line needs
// ownership again, so the drain never waits on the L2 while a snoop is held.
module gl_sbuf_hold
  import gl_pkg::*;
  import gl_sbuf_pkg::*;
#(
    parameter int HOLD_CYCLES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lines that got ownership, and lines that may stay held next cycle
    input sbuf_vec_t  i_start,
    input sbuf_vec_t  i_keep,
    input line_addr_t i_line_addr[SBUF_LINES],

    // Snoop in gl_mshr's check stage
    input logic i_snoop_check_valid,
    input line_addr_t i_snoop_check_line,

    output logic o_hold,
    output sbuf_vec_t o_hold_onehot,
    output line_addr_t o_hold_line
);

  localparam int COUNT_WIDTH = $clog2(HOLD_CYCLES + 1);

  logic [COUNT_WIDTH-1:0] left_r;
  sbuf_vec_t onehot_r;
  line_addr_t line_r;

  logic kept;
  sbuf_vec_t start_pick;
  sbuf_id_t start_idx;
  logic start;

  // A line that a snoop already waits for is not held again, so a snoop
  // waits for one hold at most
  assign kept = o_hold && ((onehot_r & i_keep) != '0) && (left_r != COUNT_WIDTH'(1));
  assign start_pick = sbuf_lowest(i_start);
  assign start_idx = sbuf_encode(start_pick);
  assign start = !kept && (i_start != '0) &&
      !(i_snoop_check_valid && (i_snoop_check_line == i_line_addr[start_idx]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
    end else if (start) begin
      left_r <= COUNT_WIDTH'(HOLD_CYCLES);
    end else if (kept) begin
      left_r <= left_r - 1'b1;
    end else begin
      left_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      onehot_r <= start_pick;
      line_r   <= i_line_addr[start_idx];
    end
  end

  assign o_hold = (left_r != '0);
  assign o_hold_onehot = o_hold ? onehot_r : '0;
  assign o_hold_line = line_r;

`ifndef SYNTHESIS
  // Cycles the snoop in the check stage has waited on this hold
  logic [COUNT_WIDTH:0] snoop_wait_r;
  logic snoop_held;

  assign snoop_held = o_hold && i_snoop_check_valid && (i_snoop_check_line == line_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snoop_wait_r <= '0;
    end else if (snoop_held) begin
      snoop_wait_r <= snoop_wait_r + 1'b1;
    end else begin
      snoop_wait_r <= '0;
    end
  end

  a_snoop_wait_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      snoop_wait_r <= (COUNT_WIDTH + 1)'(HOLD_CYCLES));
  a_hold_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) left_r <= COUNT_WIDTH'(HOLD_CYCLES));
  a_hold_one_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> $onehot(onehot_r));
  a_hold_counts_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold && !start |=> (left_r < $past(
      left_r
  )));
  a_no_hold_on_waiting_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> !(i_snoop_check_valid && (i_snoop_check_line == i_line_addr[start_idx])));
`endif

endmodule
