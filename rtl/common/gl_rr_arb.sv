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
  localparam int WAIT_WIDTH = $clog2(N + 1);

  // Advances that went to others while a request was held
  logic [WAIT_WIDTH-1:0] wait_r[N];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (!i_rst_n || !i_req[i] || o_grant[i]) begin
        wait_r[i] <= '0;
      end else if (i_advance && (wait_r[i] < WAIT_WIDTH'(N))) begin
        wait_r[i] <= wait_r[i] + 1'b1;
      end
    end
  end

  // Invariants. The mask keeps every requester from some index up, and the waits of requester i
  // leave room for those ahead of it in the order.
  logic grant_onehot;
  logic mask_ok;
  logic [N-1:0] wait_ok;
  logic [N-1:0] overdue;

  assign grant_onehot = ((o_grant & (o_grant - 1'b1)) == '0);
  assign mask_ok = ((~mask_r & (~mask_r + 1'b1)) == '0);

  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic [N-1:0] below;
      logic [N-1:0] ahead;
      below = (N'(1) << i) - 1'b1;
      ahead = mask_r[i] ? (mask_r & below) : (mask_r | below);
      wait_ok[i] = (32'(wait_r[i]) + $countones(ahead) <= N - 1);
      overdue[i] = i_req[i] && !o_grant[i] && (wait_r[i] == WAIT_WIDTH'(N - 1));
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_onehot : assert (grant_onehot);
      f_grant_requested : assert ((o_grant & ~i_req) == '0);
      f_mask : assert (mask_ok);
      f_wait : assert (wait_ok == '1);
      f_progress : assert (overdue == '0);
    end
  end
`else
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_onehot);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mask_ok);
  a_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_ok == '1);
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overdue == '0);
`endif
`endif

endmodule
