// Formal environment of gl_stq_fwd, with every input free in every cycle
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
    input logic i_ls2_valid,
    input dc_tag_t i_ls2_tag
);

  stq_fwd_t ls3_fwd;

  gl_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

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
      .i_ls2_valid(i_ls2_valid),
      .i_ls2_tag(i_ls2_tag),
      .o_ls3_fwd(ls3_fwd)
  );

endmodule
