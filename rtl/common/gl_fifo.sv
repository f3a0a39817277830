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
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid && !o_push_ready |-> !push);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_WIDTH'(DEPTH));
  a_pop_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid && !i_pop_ready |=> o_pop_valid && $stable(
      o_pop_data
  ));
`endif

endmodule
