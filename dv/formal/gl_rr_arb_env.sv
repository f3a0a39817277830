// Formal environment of gl_rr_arb
module gl_rr_arb_env #(
    parameter int N = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [N-1:0] i_req,
    input logic i_advance
);

  logic [N-1:0] grant;

  gl_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  gl_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(i_req),
      .i_advance(i_advance),
      .o_grant(grant)
  );

endmodule
