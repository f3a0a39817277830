// Formal environment of gl_fifo
module gl_fifo_env #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 3,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push_valid,
    input logic [WIDTH-1:0] i_push_data,
    input logic i_pop_ready,
    input logic i_track_pick
);

  logic push_ready;
  logic pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  gl_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  gl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_push_valid),
      .o_push_ready(push_ready),
      .i_push_data(i_push_data),
      .o_pop_valid(pop_valid),
      .i_pop_ready(i_pop_ready),
      .o_pop_data(pop_data),
      .o_count(count)
  );

  assign u_fifo.track_pick = i_track_pick;

endmodule
