// Cover points of the test plan seen at the ports of gl_lsu and on the wires between its units

module gl_lsu_cover #(
    parameter int LD_PIPES = 2,
    parameter int DEC_LOADS = 2,
    parameter int CAUSE_WIDTH = 5,
    parameter int STQ_IDX_WIDTH = 6,
    parameter int IMM_WIDTH = 12,
    parameter int DROP_WIDTH = 2,
    parameter int FILL_WIDTH = 2,
    parameter int DEC_TAG_WIDTH = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [DEC_LOADS-1:0] i_dec_ld_valid,
    input logic [DEC_LOADS-1:0] o_pred_valid,
    input logic [DEC_TAG_WIDTH-1:0] o_pred_tag[DEC_LOADS],
    input logic o_disp_ld_ready,
    input logic [DEC_LOADS-1:0] i_disp_ld_valid,
    input logic [1:0] i_disp_ld_size[DEC_LOADS],
    input logic [DEC_LOADS-1:0] i_disp_ld_signed,
    input logic [DEC_LOADS-1:0] i_disp_ld_pred_used,
    input logic [DEC_TAG_WIDTH-1:0] i_disp_ld_dec_tag[DEC_LOADS],
    input logic o_disp_st_ready,
    input logic i_disp_st_valid,
    input logic [1:0] i_disp_st_atomic,
    input logic [3:0] i_disp_st_amo_op,
    input logic [1:0] i_disp_st_size,
    input logic i_disp_st_aq,
    input logic i_disp_st_rl,

    input logic [LD_PIPES-1:0] i_ld_issue_valid,
    input logic [LD_PIPES-1:0] o_ld_issue_ready,
    input logic [63:0] i_ld_issue_base[LD_PIPES],
    input logic [IMM_WIDTH-1:0] i_ld_issue_imm[LD_PIPES],
    input logic [1:0] i_ld_issue_size[LD_PIPES],
    input logic i_st_issue_valid,
    input logic o_st_issue_ready,
    input logic [STQ_IDX_WIDTH-1:0] i_st_issue_stq_idx,
    input logic i_st_data_valid,
    input logic o_st_data_ready,
    input logic [STQ_IDX_WIDTH-1:0] i_st_data_stq_idx,

    input logic [LD_PIPES-1:0] o_wb_valid,
    input logic [LD_PIPES-1:0] o_wb_cancel,
    input logic [LD_PIPES-1:0] o_ld_cmpl_valid,
    input logic [LD_PIPES-1:0] o_ld_cmpl_exc,
    input logic [CAUSE_WIDTH-1:0] o_ld_cmpl_cause[LD_PIPES],
    input logic o_st_cmpl_valid,
    input logic o_st_cmpl_exc,
    input logic [CAUSE_WIDTH-1:0] o_st_cmpl_cause,
    input logic o_head_cmpl_valid,
    input logic o_head_cmpl_exc,
    input logic [CAUSE_WIDTH-1:0] o_head_cmpl_cause,
    input logic o_head_started,

    input logic o_flush_req_valid,
    input logic i_flush_valid,
    input logic o_commit_st_ready,

    input logic i_reg_valid,
    input logic i_reg_write,
    input logic o_reg_ready,
    input logic o_reg_rvalid,
    input logic o_err_irq,

    input logic i_l2_rsp_valid,
    input logic [2:0] i_l2_rsp_op,
    input logic [1:0] i_l2_rsp_state,
    input logic i_l2_rsp_beat,
    input logic o_l2_rsp_credit,
    input logic o_l2_snp_credit,
    input logic i_l2_snp_valid,

    input logic violation_valid,
    input logic exposed_flush,
    input logic nc_valid,
    input logic nc_write,
    input logic nc_rsp_valid,
    input logic nc_rsp_error,
    input logic nc_rsp_write,
    input logic mshr_err_valid,
    input logic [2:0] mshr_err_op,
    input logic sbuf_err_valid,
    input logic protocol_err,
    input logic stq_empty,
    input logic ldq_empty,
    input logic sbuf_empty,
    input logic vpf_evt_issued,
    input logic [DROP_WIDTH-1:0] vpf_evt_dropped,
    input logic [FILL_WIDTH-1:0] vpf_evt_filled
);

  // Encodings of gl_pkg
  localparam logic [1:0] ATOMIC_AMO = 2'd3;
  localparam logic [2:0] RSP_GRANT = 3'd0;
  localparam logic [2:0] RSP_GRANT_DATA = 3'd1;
  localparam logic [1:0] LINE_S = 2'd1;
  localparam logic [1:0] LINE_E = 2'd2;
  localparam logic [1:0] LINE_M = 2'd3;
  localparam logic [2:0] REQ_WRITEBACK = 3'd3;
  localparam logic [2:0] REQ_WRITE_NC = 3'd5;
  localparam logic [4:0] CAUSE_LD_MISALIGNED = 5'd4;
  localparam logic [4:0] CAUSE_LD_ACCESS = 5'd5;
  localparam logic [4:0] CAUSE_ST_MISALIGNED = 5'd6;
  localparam logic [4:0] CAUSE_ST_ACCESS = 5'd7;
  localparam logic [4:0] CAUSE_LD_PAGE = 5'd13;
  localparam logic [4:0] CAUSE_ST_PAGE = 5'd15;

  default clocking @(posedge i_clk);
  endclocking

  // Load issue
  logic [LD_PIPES-1:0] issue_fire;
  logic [3:0] issue_size_seen;
  logic issue_unaligned_in_dw;
  always_comb begin
    issue_size_seen = '0;
    issue_unaligned_in_dw = 1'b0;
    for (int p = 0; p < LD_PIPES; p++) begin
      logic [2:0] offset;
      logic [3:0] bytes;
      issue_fire[p] = i_ld_issue_valid[p] && o_ld_issue_ready[p];
      offset = 3'(i_ld_issue_base[p] + 64'(signed'(i_ld_issue_imm[p])));
      bytes = 4'(1) << i_ld_issue_size[p];
      if (issue_fire[p]) begin
        issue_size_seen[i_ld_issue_size[p]] = 1'b1;
        if ((offset & 3'(bytes - 1)) != 0 && 4'(offset) + bytes <= 4'd8) issue_unaligned_in_dw = 1'b1;
      end
    end
  end

  // Completions by cause
  function automatic logic load_cause(input logic [CAUSE_WIDTH-1:0] cause);
    logic seen = 1'b0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (o_ld_cmpl_valid[p] && o_ld_cmpl_exc[p] && o_ld_cmpl_cause[p] == cause) seen = 1'b1;
    end
    return seen || (o_head_cmpl_valid && o_head_cmpl_exc && o_head_cmpl_cause == cause);
  endfunction

  function automatic logic store_cause(input logic [CAUSE_WIDTH-1:0] cause);
    return (o_st_cmpl_valid && o_st_cmpl_exc && o_st_cmpl_cause == cause) ||
        (o_head_cmpl_valid && o_head_cmpl_exc && o_head_cmpl_cause == cause);
  endfunction

  // Dispatch
  logic [DEC_LOADS-1:0] disp_ld_fire;
  logic disp_st_fire;
  logic disp_amo;
  assign disp_ld_fire = i_disp_ld_valid & {DEC_LOADS{o_disp_ld_ready}};
  assign disp_st_fire = i_disp_st_valid && o_disp_st_ready;
  assign disp_amo = disp_st_fire && i_disp_st_atomic == ATOMIC_AMO;

  logic disp_signed_narrow;
  logic disp_unsigned_narrow;
  always_comb begin
    disp_signed_narrow = 1'b0;
    disp_unsigned_narrow = 1'b0;
    for (int l = 0; l < DEC_LOADS; l++) begin
      if (disp_ld_fire[l] && i_disp_ld_size[l] != 2'd3) begin
        if (i_disp_ld_signed[l]) disp_signed_narrow = 1'b1;
        else disp_unsigned_narrow = 1'b1;
      end
    end
  end

  // Used predictions by dispatch cycle. A load dispatched in D+3 meets its own prediction on the
  // prediction port, and one dispatched later finds its tag there no more.
  logic pred_used_d3;
  logic pred_used_later;
  always_comb begin
    pred_used_d3 = 1'b0;
    pred_used_later = 1'b0;
    for (int l = 0; l < DEC_LOADS; l++) begin
      logic on_port;
      on_port = 1'b0;
      for (int k = 0; k < DEC_LOADS; k++) begin
        if (o_pred_valid[k] && o_pred_tag[k] == i_disp_ld_dec_tag[l]) on_port = 1'b1;
      end
      if (disp_ld_fire[l] && i_disp_ld_pred_used[l]) begin
        if (on_port) pred_used_d3 = 1'b1;
        else pred_used_later = 1'b1;
      end
    end
  end

  // Cycles since the end of the last reset, saturating
  logic [3:0] since_reset_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  // Prefetches issued and not yet filled or dropped
  logic [4:0] prefetches_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prefetches_r <= '0;
    else prefetches_r <= prefetches_r + 5'(vpf_evt_issued) - 5'(vpf_evt_dropped) - 5'(vpf_evt_filled);
  end

  // Pipelines and forwarding
  c_two_hits: cover property (disable iff (!i_rst_n) o_wb_valid == '1 && o_wb_cancel == '0);
  c_wakeup_cancel: cover property (disable iff (!i_rst_n) o_wb_cancel != '0);
  c_load_byte: cover property (disable iff (!i_rst_n) issue_size_seen[0]);
  c_load_half: cover property (disable iff (!i_rst_n) issue_size_seen[1]);
  c_load_word: cover property (disable iff (!i_rst_n) issue_size_seen[2]);
  c_load_double: cover property (disable iff (!i_rst_n) issue_size_seen[3]);
  c_load_unaligned_in_dw: cover property (disable iff (!i_rst_n) issue_unaligned_in_dw);
  c_load_signed: cover property (disable iff (!i_rst_n) disp_signed_narrow);
  c_load_unsigned: cover property (disable iff (!i_rst_n) disp_unsigned_narrow);
  c_flush_load_in_pipe: cover property (disable iff (!i_rst_n) issue_fire != '0 ##1 i_flush_valid);
  c_backpressure_ld_dispatch: cover property (disable iff (!i_rst_n) $fell(o_disp_ld_ready));
  c_backpressure_st_dispatch: cover property (disable iff (!i_rst_n) $fell(o_disp_st_ready));
  c_backpressure_issue: cover property (disable iff (!i_rst_n) (i_ld_issue_valid & ~o_ld_issue_ready) != '0);
  c_backpressure_commit: cover property (disable iff (!i_rst_n) $fell(o_commit_st_ready));
  c_store_addr_data_same_cycle: cover property (disable iff (!i_rst_n)
      i_st_issue_valid && o_st_issue_ready && i_st_data_valid && o_st_data_ready &&
      i_st_issue_stq_idx == i_st_data_stq_idx);

  // Link protocol
  c_grant_s: cover property (disable iff (!i_rst_n)
      i_l2_rsp_valid && (i_l2_rsp_op == RSP_GRANT || i_l2_rsp_op == RSP_GRANT_DATA) && i_l2_rsp_state == LINE_S);
  c_grant_e: cover property (disable iff (!i_rst_n)
      i_l2_rsp_valid && (i_l2_rsp_op == RSP_GRANT || i_l2_rsp_op == RSP_GRANT_DATA) && i_l2_rsp_state == LINE_E);
  c_grant_m: cover property (disable iff (!i_rst_n)
      i_l2_rsp_valid && (i_l2_rsp_op == RSP_GRANT || i_l2_rsp_op == RSP_GRANT_DATA) && i_l2_rsp_state == LINE_M);
  c_grant_data_beat_gap: cover property (disable iff (!i_rst_n)
      i_l2_rsp_valid && i_l2_rsp_op == RSP_GRANT_DATA && !i_l2_rsp_beat ##1 !i_l2_rsp_valid);
  c_protocol_error: cover property (disable iff (!i_rst_n) protocol_err);

  // Errors
  c_cause_load_misaligned: cover property (disable iff (!i_rst_n) load_cause(CAUSE_LD_MISALIGNED));
  c_cause_store_misaligned: cover property (disable iff (!i_rst_n) store_cause(CAUSE_ST_MISALIGNED));
  c_cause_load_access: cover property (disable iff (!i_rst_n) load_cause(CAUSE_LD_ACCESS));
  c_cause_store_access: cover property (disable iff (!i_rst_n) store_cause(CAUSE_ST_ACCESS));
  c_cause_load_page: cover property (disable iff (!i_rst_n) load_cause(CAUSE_LD_PAGE));
  c_cause_store_page: cover property (disable iff (!i_rst_n) store_cause(CAUSE_ST_PAGE));
  c_error_ownership: cover property (disable iff (!i_rst_n) sbuf_err_valid);
  c_error_writeback: cover property (disable iff (!i_rst_n) mshr_err_valid && mshr_err_op == REQ_WRITEBACK);
  c_error_write_nc: cover property (disable iff (!i_rst_n) mshr_err_valid && mshr_err_op == REQ_WRITE_NC);
  c_error_read_nc: cover property (disable iff (!i_rst_n) nc_rsp_valid && nc_rsp_error && !nc_rsp_write);
  c_error_interrupt: cover property (disable iff (!i_rst_n) o_err_irq);

  // Reset
  c_transfer_offered_in_reset: cover property (!i_rst_n && (i_ld_issue_valid != '0 || i_l2_rsp_valid ||
      i_l2_snp_valid || i_reg_valid));
  c_reset_mid_traffic: cover property (!i_rst_n && $past(i_rst_n) && $past(!ldq_empty || !stq_empty || !sbuf_empty));
  c_register_access_after_reset: cover property (i_rst_n && $past(!i_rst_n) && i_reg_valid);
  c_register_write_after_reset: cover property (i_rst_n && $past(!i_rst_n) && i_reg_valid && i_reg_write);
  c_register_read_in_reset: cover property (!i_rst_n && $past(i_rst_n) && o_reg_rvalid);
  c_register_held_in_reset: cover property (!i_rst_n && i_reg_valid && !o_reg_ready);
  c_credits_after_reset: cover property (i_rst_n && since_reset_r < 4'd8 && o_l2_rsp_credit && o_l2_snp_credit);

  // Ordering
  c_store_load_violation: cover property (disable iff (!i_rst_n) violation_valid);
  c_exposed_load_flush: cover property (disable iff (!i_rst_n) exposed_flush);
  c_flush_request: cover property (disable iff (!i_rst_n) o_flush_req_valid);

  // Atomics and I/O
  c_amo_swap: cover property (disable iff (!i_rst_n) disp_amo && i_disp_st_amo_op == 4'd0);
  c_amo_add: cover property (disable iff (!i_rst_n) disp_amo && i_disp_st_amo_op == 4'd1);
  c_amo_xor: cover property (disable iff (!i_rst_n) disp_amo && i_disp_st_amo_op == 4'd2);
  c_amo_and: cover property (disable iff (!i_rst_n) disp_amo && i_disp_st_amo_op == 4'd3);
  c_amo_or: cover property (disable iff (!i_rst_n) disp_amo && i_disp_st_amo_op == 4'd4);
  c_amo_min: cover property (disable iff (!i_rst_n) disp_amo && i_disp_st_amo_op == 4'd5);
  c_amo_max: cover property (disable iff (!i_rst_n) disp_amo && i_disp_st_amo_op == 4'd6);
  c_amo_minu: cover property (disable iff (!i_rst_n) disp_amo && i_disp_st_amo_op == 4'd7);
  c_amo_maxu: cover property (disable iff (!i_rst_n) disp_amo && i_disp_st_amo_op == 4'd8);
  c_amo_word: cover property (disable iff (!i_rst_n) disp_amo && i_disp_st_size == 2'd2);
  c_amo_double: cover property (disable iff (!i_rst_n) disp_amo && i_disp_st_size == 2'd3);
  c_amo_aq: cover property (disable iff (!i_rst_n) disp_amo && i_disp_st_aq);
  c_amo_rl: cover property (disable iff (!i_rst_n) disp_amo && i_disp_st_rl);
  c_flush_at_head_start: cover property (disable iff (!i_rst_n) o_head_started && i_flush_valid);
  c_flush_after_head_start: cover property (disable iff (!i_rst_n) o_head_started ##1 i_flush_valid);
  c_io_load: cover property (disable iff (!i_rst_n) nc_valid && !nc_write);
  c_io_store: cover property (disable iff (!i_rst_n) nc_valid && nc_write);

  // Predictor at the ports
  for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_lane
    c_prediction_three_cycles: cover property (disable iff (!i_rst_n) i_dec_ld_valid[lane] ##3 o_pred_valid[lane]);
  end
  c_flush_with_prefetches: cover property (disable iff (!i_rst_n) i_flush_valid && prefetches_r != '0);
  c_prediction_used: cover property (disable iff (!i_rst_n) (disp_ld_fire & i_disp_ld_pred_used) != '0);
  c_prediction_used_in_d3: cover property (disable iff (!i_rst_n) pred_used_d3);
  c_prediction_used_later: cover property (disable iff (!i_rst_n) pred_used_later);

endmodule

bind gl_lsu gl_lsu_cover #(
    .LD_PIPES(LD_PIPES),
    .DEC_LOADS(DEC_LOADS),
    .CAUSE_WIDTH(EXC_CAUSE_WIDTH),
    .STQ_IDX_WIDTH(STQ_IDX_WIDTH),
    .IMM_WIDTH(IMM_WIDTH),
    .DROP_WIDTH(gl_vt_pkg::VPF_DROP_WIDTH),
    .FILL_WIDTH(gl_vt_pkg::VPF_FILL_WIDTH),
    .DEC_TAG_WIDTH(DEC_TAG_WIDTH)
) u_cover (
    .*,
    .protocol_err(mshr_protocol_err || l2if_protocol_err),
    .nc_rsp_write(u_mshr.nc_write_r)
);
