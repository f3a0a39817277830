// Formal environment of gl_dc_arb, with every request free in every cycle
module gl_dc_arb_env
  import gl_pkg::*;
  import gl_dc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input dc_ls0_req_t i_ls0_req[LD_PIPES],
    input logic [LD_PIPES-1:0] i_ls0_prefetch,
    input logic i_fill_data,
    input logic i_fill_beat,
    input dc_way_t i_fill_way,
    input logic i_tag_write,
    input logic i_op_valid,
    input dc_way_t i_op_way,
    input logic i_op_need_tag,
    input half_mask_t i_op_need_half,
    input logic i_snp_valid,
    input logic i_snp_allowed,
    input logic i_lookup_valid,
    input logic i_drain_valid,
    input logic i_drain_urgent,
    input dc_bank_t i_drain_bank
);

  logic [LD_PIPES-1:0] load_grant;
  logic [LD_PIPES-1:0] load_tag_grant;
  logic op_tag_grant;
  half_mask_t op_half_grant;
  logic snp_ready;
  logic lookup_grant;
  logic drain_grant;

  gl_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  gl_dc_arb u_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ls0_req(i_ls0_req),
      .i_ls0_prefetch(i_ls0_prefetch),
      .o_load_grant(load_grant),
      .o_load_tag_grant(load_tag_grant),
      .i_fill_data(i_fill_data),
      .i_fill_beat(i_fill_beat),
      .i_fill_way(i_fill_way),
      .i_tag_write(i_tag_write),
      .i_op_valid(i_op_valid),
      .i_op_way(i_op_way),
      .i_op_need_tag(i_op_need_tag),
      .i_op_need_half(i_op_need_half),
      .o_op_tag_grant(op_tag_grant),
      .o_op_half_grant(op_half_grant),
      .i_snp_valid(i_snp_valid),
      .i_snp_allowed(i_snp_allowed),
      .o_snp_ready(snp_ready),
      .i_lookup_valid(i_lookup_valid),
      .o_lookup_grant(lookup_grant),
      .i_drain_valid(i_drain_valid),
      .i_drain_urgent(i_drain_urgent),
      .i_drain_bank(i_drain_bank),
      .o_drain_grant(drain_grant)
  );

endmodule
