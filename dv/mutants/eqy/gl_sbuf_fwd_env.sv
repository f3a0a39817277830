// gl_sbuf_fwd as the load pipes use it: LS2 valid comes from a flop with
// synchronous reset, and the forwarded bytes are read only while the LS3 stage
// is valid (gl_ldq_ls3 and gl_vpf both gate them with their own LS3 valid flop)
module gl_sbuf_fwd_env
  import gl_pkg::*;
  import gl_sbuf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input sbuf_vec_t  i_line_valid,
    input line_addr_t i_line_addr [SBUF_LINES],
    input line_mask_t i_line_mask [SBUF_LINES],
    input line_data_t i_line_data [SBUF_LINES],

    input logic i_recent_valid,
    input sbuf_id_t i_recent_line,
    input dc_bank_t i_recent_dw,
    input byte_mask_t i_recent_mask,

    input logic i_ls2_valid_nxt,
    input line_addr_t i_ls2_line,
    input dc_bank_t i_ls2_dw,

    output logic o_ls3_valid,
    output fwd_t o_ls3_fwd
);

  logic ls2_valid_r;
  logic ls3_valid_r;
  fwd_t fwd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls2_valid_r <= 1'b0;
      ls3_valid_r <= 1'b0;
    end else begin
      ls2_valid_r <= i_ls2_valid_nxt;
      ls3_valid_r <= ls2_valid_r;
    end
  end

  gl_sbuf_fwd u_fwd (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_line_valid(i_line_valid),
      .i_line_addr(i_line_addr),
      .i_line_mask(i_line_mask),
      .i_line_data(i_line_data),
      .i_recent_valid(i_recent_valid),
      .i_recent_line(i_recent_line),
      .i_recent_dw(i_recent_dw),
      .i_recent_mask(i_recent_mask),
      .i_ls2_valid(ls2_valid_r),
      .i_ls2_line(i_ls2_line),
      .i_ls2_dw(i_ls2_dw),
      .o_ls3_fwd(fwd)
  );

  assign o_ls3_valid = ls3_valid_r;
  assign o_ls3_fwd   = ls3_valid_r ? fwd : '0;

endmodule
