// Link to the private L2 over the credited request, response, snoop and data channels. We count
// the credits that the L2 grants for requests and for the two data pools, and return our own
// response and snoop credits one pulse per cycle, beginning with those owed after reset. Responses
// reach the MSHRs through one register and snoops through a buffer as deep as their credits.
module gl_l2if
  import gl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // MSHR side
    input logic i_req_valid,
    input l2_req_t i_req,
    output logic o_req_ready,
    output logic o_rsp_next_valid,
    output l2_rsp_op_e o_rsp_next_op,
    output logic [L2_TXN_ID_WIDTH-1:0] o_rsp_next_id,
    output logic o_rsp_next_beat,
    output logic o_rsp_next_error,
    output logic o_rsp_valid,
    output l2_rsp_t o_rsp,
    output logic o_snp_valid,
    output l2_snp_t o_snp,
    input logic i_snp_ready,
    input logic i_dat_valid,
    input l2_dat_t i_dat,
    output logic o_dat_ready,

    // L2 request channel
    output logic o_l2_req_valid,
    output l2_req_t o_l2_req,
    input logic i_l2_req_credit,

    // L2 response channel
    input logic i_l2_rsp_valid,
    input l2_rsp_t i_l2_rsp,
    output logic o_l2_rsp_credit,

    // L2 snoop channel
    input logic i_l2_snp_valid,
    input l2_snp_t i_l2_snp,
    output logic o_l2_snp_credit,

    // L2 data channel, write-back and snoop credit pools
    output logic o_l2_dat_valid,
    output l2_dat_t o_l2_dat,
    input logic i_l2_dat_wb_credit,
    input logic i_l2_dat_snp_credit,

    output logic o_protocol_err
);

  localparam logic [CREDIT_WIDTH-1:0] CREDIT_MAX = '1;
  localparam int RSP_COUNT_WIDTH = $clog2(L1_RSP_CREDITS + 1);
  localparam int SNP_COUNT_WIDTH = $clog2(L1_SNP_CREDITS + 1);

  // Credits the LSU holds
  logic [CREDIT_WIDTH-1:0] req_credit_r;
  logic [CREDIT_WIDTH-1:0] wb_credit_r;
  logic [CREDIT_WIDTH-1:0] snp_dat_credit_r;
  logic req_send;
  logic dat_send;
  logic dat_is_wb;

  assign o_req_ready = (req_credit_r != '0);
  assign req_send = i_req_valid && o_req_ready;
  assign dat_is_wb = (i_dat.op == L2_DAT_WB);
  assign o_dat_ready = dat_is_wb ? (wb_credit_r != '0) : (snp_dat_credit_r != '0);
  assign dat_send = i_dat_valid && o_dat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_credit_r <= '0;
      wb_credit_r <= '0;
      snp_dat_credit_r <= '0;
    end else begin
      req_credit_r <= req_credit_r + CREDIT_WIDTH'(i_l2_req_credit) - CREDIT_WIDTH'(req_send);
      wb_credit_r <= wb_credit_r + CREDIT_WIDTH'(i_l2_dat_wb_credit) -
          CREDIT_WIDTH'(dat_send && dat_is_wb);
      snp_dat_credit_r <= snp_dat_credit_r + CREDIT_WIDTH'(i_l2_dat_snp_credit) -
          CREDIT_WIDTH'(dat_send && !dat_is_wb);
    end
  end

  // Outgoing channels leave from flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_l2_req_valid <= 1'b0;
      o_l2_dat_valid <= 1'b0;
    end else begin
      o_l2_req_valid <= req_send;
      o_l2_dat_valid <= dat_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_send) begin
      o_l2_req <= i_req;
    end
    if (dat_send) begin
      o_l2_dat <= i_dat;
    end
  end

  // Response register, taken without backpressure
  logic rsp_valid_r;
  l2_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_l2_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_l2_rsp_valid) begin
      rsp_r <= i_l2_rsp;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;

  // Pass the header on in its arrival cycle so that the MSHRs can decode it a cycle early
  assign o_rsp_next_valid = i_l2_rsp_valid;
  assign o_rsp_next_op = i_l2_rsp.op;
  assign o_rsp_next_id = i_l2_rsp.id;
  assign o_rsp_next_beat = i_l2_rsp.beat;
  assign o_rsp_next_error = i_l2_rsp.error;

  // Response credits: owed to the L2, being returned, or held by it
  logic [RSP_COUNT_WIDTH-1:0] rsp_owed_r;
  logic [RSP_COUNT_WIDTH-1:0] rsp_held_r;
  logic rsp_return;
  logic rsp_overrun;

  assign rsp_return  = (rsp_owed_r != '0);
  assign rsp_overrun = i_l2_rsp_valid && (rsp_held_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_owed_r <= RSP_COUNT_WIDTH'(L1_RSP_CREDITS);
      rsp_held_r <= '0;
      o_l2_rsp_credit <= 1'b0;
    end else begin
      rsp_owed_r <= rsp_owed_r - RSP_COUNT_WIDTH'(rsp_return) + RSP_COUNT_WIDTH'(rsp_valid_r);
      o_l2_rsp_credit <= rsp_return;
      rsp_held_r <= rsp_held_r + RSP_COUNT_WIDTH'(o_l2_rsp_credit) -
          RSP_COUNT_WIDTH'(i_l2_rsp_valid && !rsp_overrun);
    end
  end

  // Snoop buffer
  logic snp_push_ready;
  logic [SNP_COUNT_WIDTH-1:0] snp_count;
  logic snp_pop;

  gl_fifo #(
      .WIDTH($bits(l2_snp_t)),
      .DEPTH(L1_SNP_CREDITS)
  ) u_snp_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_l2_snp_valid),
      .o_push_ready(snp_push_ready),
      .i_push_data(i_l2_snp),
      .o_pop_valid(o_snp_valid),
      .i_pop_ready(i_snp_ready),
      .o_pop_data(o_snp),
      .o_count(snp_count)
  );

  assign snp_pop = o_snp_valid && i_snp_ready;

  // Snoop credits go back as entries leave the buffer
  logic [SNP_COUNT_WIDTH-1:0] snp_owed_r;
  logic [SNP_COUNT_WIDTH-1:0] snp_held_r;
  logic snp_return;
  logic snp_overrun;

  assign snp_return  = (snp_owed_r != '0);
  assign snp_overrun = i_l2_snp_valid && ((snp_held_r == '0) || !snp_push_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_owed_r <= SNP_COUNT_WIDTH'(L1_SNP_CREDITS);
      snp_held_r <= '0;
      o_l2_snp_credit <= 1'b0;
    end else begin
      snp_owed_r <= snp_owed_r - SNP_COUNT_WIDTH'(snp_return) + SNP_COUNT_WIDTH'(snp_pop);
      o_l2_snp_credit <= snp_return;
      snp_held_r <= snp_held_r + SNP_COUNT_WIDTH'(o_l2_snp_credit) -
          SNP_COUNT_WIDTH'(i_l2_snp_valid && !snp_overrun);
    end
  end

  // Link faults: a message sent without a credit, or a credit beyond the counter
  logic protocol_err_nxt;

  assign protocol_err_nxt = rsp_overrun || snp_overrun ||
      (i_l2_req_credit && (req_credit_r == CREDIT_MAX)) ||
      (i_l2_dat_wb_credit && (wb_credit_r == CREDIT_MAX)) ||
      (i_l2_dat_snp_credit && (snp_dat_credit_r == CREDIT_MAX));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_protocol_err <= 1'b0;
    end else begin
      o_protocol_err <= protocol_err_nxt;
    end
  end

`ifndef SYNTHESIS
  localparam int LINK_COUNT_WIDTH = CREDIT_WIDTH + 1;

  // We count the credits again from the link's own events, both those the LSU may still spend and
  // those the L2 holds. The spend counters are one bit wider than the LSU's so that a wrap shows
  // as a mismatch.
  logic [LINK_COUNT_WIDTH-1:0] link_req_r;
  logic [LINK_COUNT_WIDTH-1:0] link_wb_r;
  logic [LINK_COUNT_WIDTH-1:0] link_snp_dat_r;
  logic [RSP_COUNT_WIDTH-1:0] link_rsp_r;
  logic [SNP_COUNT_WIDTH-1:0] link_snp_r;
  logic link_dat_wb;
  logic link_dat_snp;

  assign link_dat_wb  = o_l2_dat_valid && (o_l2_dat.op == L2_DAT_WB);
  assign link_dat_snp = o_l2_dat_valid && (o_l2_dat.op != L2_DAT_WB);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_req_r <= '0;
      link_wb_r <= '0;
      link_snp_dat_r <= '0;
      link_rsp_r <= '0;
      link_snp_r <= '0;
    end else begin
      link_req_r <= link_req_r + LINK_COUNT_WIDTH'(i_l2_req_credit) -
          LINK_COUNT_WIDTH'(o_l2_req_valid);
      link_wb_r <= link_wb_r + LINK_COUNT_WIDTH'(i_l2_dat_wb_credit) -
          LINK_COUNT_WIDTH'(link_dat_wb);
      link_snp_dat_r <= link_snp_dat_r + LINK_COUNT_WIDTH'(i_l2_dat_snp_credit) -
          LINK_COUNT_WIDTH'(link_dat_snp);
      link_rsp_r <= link_rsp_r + RSP_COUNT_WIDTH'(o_l2_rsp_credit) -
          RSP_COUNT_WIDTH'(i_l2_rsp_valid);
      link_snp_r <= link_snp_r + SNP_COUNT_WIDTH'(o_l2_snp_credit) -
          SNP_COUNT_WIDTH'(i_l2_snp_valid);
    end
  end

  // Checks
  logic sent_with_credit;
  logic spend_counts_match;
  logic credits_returned_in_range;
  logic rsp_counts_match;
  logic snp_counts_match;

  assign sent_with_credit = !(o_l2_req_valid && (link_req_r == '0)) &&
      !(link_dat_wb && (link_wb_r == '0)) && !(link_dat_snp && (link_snp_dat_r == '0));
  assign spend_counts_match =
      (link_req_r == LINK_COUNT_WIDTH'(req_credit_r) + LINK_COUNT_WIDTH'(o_l2_req_valid)) &&
      (link_wb_r == LINK_COUNT_WIDTH'(wb_credit_r) + LINK_COUNT_WIDTH'(link_dat_wb)) &&
      (link_snp_dat_r == LINK_COUNT_WIDTH'(snp_dat_credit_r) + LINK_COUNT_WIDTH'(link_dat_snp));
  assign credits_returned_in_range = (32'(link_rsp_r) <= L1_RSP_CREDITS) &&
      (32'(link_snp_r) <= L1_SNP_CREDITS);
  assign rsp_counts_match = (32'(rsp_owed_r) + 32'(o_l2_rsp_credit) + 32'(rsp_held_r) +
      32'(rsp_valid_r) == L1_RSP_CREDITS) && (link_rsp_r == rsp_held_r);
  assign snp_counts_match = (32'(snp_owed_r) + 32'(o_l2_snp_credit) + 32'(snp_held_r) +
      32'(snp_count) == L1_SNP_CREDITS) && (link_snp_r == snp_held_r);

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_sent_with_credit : assert (sent_with_credit);
      f_spend_counts : assert (spend_counts_match);
      f_returned_in_range : assert (credits_returned_in_range);
      f_rsp_counts : assert (rsp_counts_match);
      f_snp_counts : assert (snp_counts_match);
      f_no_link_fault : assert (!protocol_err_nxt);
    end
  end
`else
  a_no_link_fault :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !protocol_err_nxt);
  a_req_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_send |-> req_credit_r != '0);
  a_dat_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dat_send |-> (dat_is_wb ? wb_credit_r : snp_dat_credit_r) != '0);
  a_sent_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_with_credit);
  a_spend_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spend_counts_match);
  a_returned_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_returned_in_range);
  a_rsp_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_counts_match);
  a_snp_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snp_counts_match);
`endif
`endif

endmodule
