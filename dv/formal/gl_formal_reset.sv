// Reset in the first cycle of every formal run; later resets stay free
module gl_formal_reset (
    input logic i_clk,
    input logic i_rst_n
);

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      f_reset_first : assume (!i_rst_n);
    end
  end

endmodule
