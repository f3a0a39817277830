// Formal environment of gl_l2if. The L2 returns no more credits than it has
// buffers, and sends responses and snoops only against credits it holds.
module gl_l2if_env
  import gl_pkg::*;
#(
    parameter int REQ_POOL = 15,
    parameter int WB_POOL = 15,
    parameter int SNP_DAT_POOL = 15
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_req_valid,
    input l2_req_t i_req,
    input logic i_snp_ready,
    input logic i_dat_valid,
    input l2_dat_t i_dat,
    input logic i_l2_req_credit,
    input logic i_l2_rsp_valid,
    input l2_rsp_t i_l2_rsp,
    input logic i_l2_snp_valid,
    input l2_snp_t i_l2_snp,
    input logic i_l2_dat_wb_credit,
    input logic i_l2_dat_snp_credit,
    input logic i_snp_track_pick
);

  logic req_ready;
  logic rsp_next_valid;
  l2_rsp_op_e rsp_next_op;
  logic [L2_TXN_ID_WIDTH-1:0] rsp_next_id;
  logic rsp_next_beat;
  logic rsp_next_error;
  logic rsp_valid;
  l2_rsp_t rsp;
  logic snp_valid;
  l2_snp_t snp;
  logic dat_ready;
  logic l2_req_valid;
  l2_req_t l2_req;
  logic l2_rsp_credit;
  logic l2_snp_credit;
  logic l2_dat_valid;
  l2_dat_t l2_dat;
  logic protocol_err;

  gl_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  gl_l2if u_l2if (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req_valid(i_req_valid),
      .i_req(i_req),
      .o_req_ready(req_ready),
      .o_rsp_next_valid(rsp_next_valid),
      .o_rsp_next_op(rsp_next_op),
      .o_rsp_next_id(rsp_next_id),
      .o_rsp_next_beat(rsp_next_beat),
      .o_rsp_next_error(rsp_next_error),
      .o_rsp_valid(rsp_valid),
      .o_rsp(rsp),
      .o_snp_valid(snp_valid),
      .o_snp(snp),
      .i_snp_ready(i_snp_ready),
      .i_dat_valid(i_dat_valid),
      .i_dat(i_dat),
      .o_dat_ready(dat_ready),
      .o_l2_req_valid(l2_req_valid),
      .o_l2_req(l2_req),
      .i_l2_req_credit(i_l2_req_credit),
      .i_l2_rsp_valid(i_l2_rsp_valid),
      .i_l2_rsp(i_l2_rsp),
      .o_l2_rsp_credit(l2_rsp_credit),
      .i_l2_snp_valid(i_l2_snp_valid),
      .i_l2_snp(i_l2_snp),
      .o_l2_snp_credit(l2_snp_credit),
      .o_l2_dat_valid(l2_dat_valid),
      .o_l2_dat(l2_dat),
      .i_l2_dat_wb_credit(i_l2_dat_wb_credit),
      .i_l2_dat_snp_credit(i_l2_dat_snp_credit),
      .o_protocol_err(protocol_err)
  );

  assign u_l2if.u_snp_fifo.track_pick = i_snp_track_pick;

  // L2 side, read from the link counters of the unit
  always_comb begin
    if (i_rst_n) begin
      f_req_pool : assume (!(i_l2_req_credit && (32'(u_l2if.link_req_r) >= REQ_POOL)));
      f_wb_pool : assume (!(i_l2_dat_wb_credit && (32'(u_l2if.link_wb_r) >= WB_POOL)));
      f_snp_dat_pool :
      assume (!(i_l2_dat_snp_credit && (32'(u_l2if.link_snp_dat_r) >= SNP_DAT_POOL)));
      f_rsp_credit : assume (!(i_l2_rsp_valid && (u_l2if.link_rsp_r == '0)));
      f_snp_credit : assume (!(i_l2_snp_valid && (u_l2if.link_snp_r == '0)));
    end else begin
      f_reset_quiet :
      assume (!i_l2_req_credit && !i_l2_dat_wb_credit && !i_l2_dat_snp_credit &&
              !i_l2_rsp_valid && !i_l2_snp_valid);
    end
  end

endmodule
