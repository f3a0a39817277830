// gl_stq_fwd as gl_stq uses it: LS2 valid comes from a flop with synchronous
// reset, like o_ls2 of gl_agu
module gl_stq_fwd_env
  import gl_pkg::*;
  import gl_stq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input stq_ptr_t i_head,
    input stq_vec_t i_entry_ready,
    input stq_vec_t i_entry_wrap,
    input page_dw_t i_entry_page_dw[STQ_DEPTH],
    input dc_tag_t i_entry_tag[STQ_DEPTH],
    input byte_mask_t i_entry_mask[STQ_DEPTH],
    input xlen_t i_entry_data[STQ_DEPTH],
    input stq_vec_t i_data_valid,

    input logic i_ls1_valid,
    input logic [PAGE_OFFSET_WIDTH-1:0] i_ls1_offset,
    input mem_size_e i_ls1_size,
    input stq_ptr_t i_ls1_stq_ptr,

    input logic i_ls2_valid_nxt,
    input dc_tag_t i_ls2_tag,

    output stq_fwd_t o_ls3_fwd
);

  logic ls2_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls2_valid_r <= 1'b0;
    end else begin
      ls2_valid_r <= i_ls2_valid_nxt;
    end
  end

  gl_stq_fwd u_fwd (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_head(i_head),
      .i_entry_ready(i_entry_ready),
      .i_entry_wrap(i_entry_wrap),
      .i_entry_page_dw(i_entry_page_dw),
      .i_entry_tag(i_entry_tag),
      .i_entry_mask(i_entry_mask),
      .i_entry_data(i_entry_data),
      .i_data_valid(i_data_valid),
      .i_ls1_valid(i_ls1_valid),
      .i_ls1_offset(i_ls1_offset),
      .i_ls1_size(i_ls1_size),
      .i_ls1_stq_ptr(i_ls1_stq_ptr),
      .i_ls2_valid(ls2_valid_r),
      .i_ls2_tag(i_ls2_tag),
      .o_ls3_fwd(o_ls3_fwd)
  );

endmodule
