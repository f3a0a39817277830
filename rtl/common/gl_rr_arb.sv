// Round-robin arbiter, one grant per cycle
module gl_rr_arb #(
    parameter int N = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [N-1:0] i_req,
    input logic i_advance,
    output logic [N-1:0] o_grant
);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req = i_req & mask_r;
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant = i_req & (~i_req + 1'b1);
  assign o_grant = (masked_req != '0) ? masked_grant : plain_grant;

  // Requesters above the last winner go first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && (o_grant != '0)) begin
      mask_r <= ~((o_grant << 1) - 1'b1);
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
`endif

endmodule
