// Flop FIFO with valid/ready on both sides
module gl_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push_valid,
    output logic o_push_ready,
    input logic [WIDTH-1:0] i_push_data,
    output logic o_pop_valid,
    input logic i_pop_ready,
    output logic [WIDTH-1:0] o_pop_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  logic [WIDTH-1:0] data_r[DEPTH];
  logic [PTR_WIDTH-1:0] rd_ptr_r;
  logic [PTR_WIDTH-1:0] wr_ptr_r;
  logic [COUNT_WIDTH-1:0] count_r;
  logic push;
  logic pop;

  assign o_push_ready = (count_r != COUNT_WIDTH'(DEPTH));
  assign o_pop_valid = (count_r != '0);
  assign o_pop_data = data_r[rd_ptr_r];
  assign o_count = count_r;
  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  function automatic logic [PTR_WIDTH-1:0] ptr_next(input logic [PTR_WIDTH-1:0] ptr);
    return (ptr == PTR_WIDTH'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= ptr_next(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= ptr_next(rd_ptr_r);
      end
      count_r <= count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      data_r[wr_ptr_r] <= i_push_data;
    end
  end

`ifndef SYNTHESIS
  // Tracked entry. Simulation follows the next push whenever it follows none, and the formal
  // environment drives track_pick to let the solver choose any push.
  logic track_pick;
  logic track_start;
  logic track_out;
  logic track_valid_r;
  logic [COUNT_WIDTH-1:0] track_ahead_r;
  logic [WIDTH-1:0] track_data_r;
  logic [PTR_WIDTH-1:0] track_slot;
  logic [PTR_WIDTH-1:0] fill_slot;

`ifndef FORMAL
  assign track_pick = 1'b1;
`endif

  assign track_start = push && track_pick && !track_valid_r;
  assign track_out   = track_valid_r && pop && (track_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_valid_r <= 1'b0;
    end else if (track_start) begin
      track_valid_r <= 1'b1;
      track_ahead_r <= count_r - COUNT_WIDTH'(pop);
      track_data_r  <= i_push_data;
    end else if (track_out) begin
      track_valid_r <= 1'b0;
    end else if (track_valid_r && pop) begin
      track_ahead_r <= track_ahead_r - 1'b1;
    end
  end

  // Slot ahead of the read pointer
  function automatic logic [PTR_WIDTH-1:0] ptr_ahead(input logic [PTR_WIDTH-1:0] ptr,
                                                     input logic [COUNT_WIDTH-1:0] ahead);
    logic [COUNT_WIDTH:0] sum;
    sum = (COUNT_WIDTH + 1)'(ptr) + (COUNT_WIDTH + 1)'(ahead);
    if (sum >= (COUNT_WIDTH + 1)'(DEPTH)) begin
      sum = sum - (COUNT_WIDTH + 1)'(DEPTH);
    end
    return sum[PTR_WIDTH-1:0];
  endfunction

  assign track_slot = ptr_ahead(rd_ptr_r, track_ahead_r);
  assign fill_slot  = ptr_ahead(rd_ptr_r, count_r);

  // Checks
  logic count_ok;
  logic pointers_ok;
  logic track_held;
  logic track_in_order;

  assign count_ok = (count_r <= COUNT_WIDTH'(DEPTH));
  assign pointers_ok = (32'(rd_ptr_r) < DEPTH) && (wr_ptr_r == fill_slot);
  assign track_held = !track_valid_r ||
      ((track_ahead_r < count_r) && (data_r[track_slot] == track_data_r));
  assign track_in_order = !(track_valid_r && (track_ahead_r == '0)) ||
      (o_pop_valid && (o_pop_data == track_data_r));

`ifdef FORMAL
  // Head entry held while the reader stalls
  logic pop_wait_r;
  logic [WIDTH-1:0] pop_data_r;
  logic pop_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_wait_r <= 1'b0;
    end else begin
      pop_wait_r <= o_pop_valid && !i_pop_ready;
    end
    pop_data_r <= o_pop_data;
  end

  assign pop_held = !pop_wait_r || (o_pop_valid && (o_pop_data == pop_data_r));

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_count_range : assert (count_ok);
      f_pointers : assert (pointers_ok);
      f_track_held : assert (track_held);
      f_track_in_order : assert (track_in_order);
      f_pop_data_stable : assert (pop_held);
    end
  end
`else
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid && !o_push_ready |-> !push);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok);
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pointers_ok);
  a_track_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_held);
  a_track_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_in_order);
  a_pop_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid && !i_pop_ready |=> o_pop_valid && $stable(
      o_pop_data
  ));
`endif
`endif

endmodule
