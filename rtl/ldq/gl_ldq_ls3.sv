// LS3 of one load pipe. The forwarded bytes are merged over the cache data
// (STQ first, then the store buffer), aligned and extended, and the load then
// writes back, completes with an exception or parks with one wait reason. A
// miss goes on to LS4, where the allocator's outcome decides how it parks.
module gl_ldq_ls3
  import gl_pkg::*;
  import gl_ldq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Op leaving LS2
    input logic i_ls2_valid,
    input logic i_ls2_killed,
    input logic i_ls2_woke,
    input logic i_ls2_fault,
    input logic i_ls2_stale,
    input ldq_idx_t i_ls2_idx,
    input ls2_t i_ls2,
    input logic [XLEN-VA_WIDTH-1:0] i_ls2_va_high,
    input ldq_info_t i_ls2_info,
    input logic i_ls2_demand_fill,

    // Store-set dependence of the entry, read in LS2
    input logic i_ls2_st_wait,
    input logic [STQ_IDX_WIDTH-1:0] i_ls2_st_wait_idx,

    // Unit results in LS3
    input dc_ls3_t i_dc,
    input stq_fwd_t i_stq_fwd,
    input fwd_t i_sbuf_fwd,
    output miss_req_t o_miss,
    input logic i_line_prev_valid,
    input line_addr_t i_line_prev_line,

    // Flush
    input logic i_flush_valid,
    input rob_id_t i_flush_rob_id,
    input logic i_flush_inclusive,
    input rob_id_t i_rob_head,

    // Writeback and completion
    output logic o_wb_valid,
    output logic o_wb_cancel,
    output ptag_t o_wb_ptag,
    output rob_id_t o_wb_rob_id,
    output xlen_t o_wb_data,
    output logic o_cmpl_valid,
    output rob_id_t o_cmpl_rob_id,
    output logic o_cmpl_exc,
    output exc_cause_e o_cmpl_cause,
    output xlen_t o_cmpl_tval,
    output logic o_cmpl_flush_younger,

    // Predictor training and value-table fill
    output logic o_from_stq,
    output logic o_vt_fill_offered,
    output vt_fill_t o_vt_fill,

    // Entry update
    output logic o_live,
    output ldq_idx_t o_idx,
    output vaddr_t o_va,
    output dw_addr_t o_dw,
    output logic o_done,
    output logic o_exec,
    output logic o_park,
    output wait_reason_e o_park_reason,
    output wait_id_t o_park_id,
    output logic o_miss_live
);

  localparam int BYTE_BITS = 8;
  localparam int HALF_BITS = 16;
  localparam int WORD_BITS = 32;
  localparam int BYTE_SHIFT = $clog2(BYTE_BITS);
  localparam int BIT_OFFSET_WIDTH = DW_OFFSET_WIDTH + BYTE_SHIFT;
  localparam int DW_LINE_SHIFT = LINE_OFFSET_WIDTH - DW_OFFSET_WIDTH;

  logic valid_r;
  logic killed_r;
  logic woke_r;
  logic fault_r;
  logic stale_r;
  ldq_idx_t idx_r;
  vaddr_t va_r;
  logic [XLEN-VA_WIDTH-1:0] va_high_r;
  dw_addr_t dw_r;
  logic tlb_miss_r;
  logic exc_r;
  exc_cause_e exc_cause_r;
  logic io_r;
  ldq_info_t info_r;
  logic st_wait_r;
  logic [STQ_IDX_WIDTH-1:0] st_wait_idx_r;
  logic demand_fill_r;

  logic kill_now;
  logic present;
  logic live;
  byte_mask_t need_mask;
  logic all_forwarded;
  logic granted;
  logic hit;
  logic line_exposed;
  logic take_data;
  logic take_exc;
  logic want_miss;
  exc_cause_e cause;
  logic park;
  wait_reason_e park_reason;
  wait_id_t park_id;
  xlen_t merged;
  xlen_t aligned;
  xlen_t value;
  logic sign_fill;

  // Stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= 1'b0;
      killed_r <= 1'b0;
      woke_r   <= 1'b0;
    end else begin
      valid_r  <= i_ls2_valid;
      killed_r <= i_ls2_killed;
      woke_r   <= i_ls2_valid && i_ls2_woke;
    end
  end

  always_ff @(posedge i_clk) begin
    fault_r <= i_ls2_fault;
    stale_r <= i_ls2_stale;
    idx_r <= i_ls2_idx;
    va_r <= i_ls2.va;
    va_high_r <= i_ls2_va_high;
    dw_r <= i_ls2.pa[PA_WIDTH-1:DW_OFFSET_WIDTH];
    tlb_miss_r <= i_ls2.tlb_miss;
    exc_r <= i_ls2.exc;
    exc_cause_r <= i_ls2.exc_cause;
    io_r <= i_ls2.io;
    info_r <= i_ls2_info;
    st_wait_r <= i_ls2_st_wait;
    st_wait_idx_r <= i_ls2_st_wait_idx;
    demand_fill_r <= i_ls2_demand_fill;
  end

  // Squash in this cycle
  assign kill_now = flush_hits(
      i_flush_valid, i_flush_rob_id, i_flush_inclusive, i_rob_head, info_r.rob_id
  );
  assign present = valid_r && !killed_r;
  assign live = present && !kill_now;

  // Byte sources
  assign need_mask = size_mask(info_r.size, va_r[DW_OFFSET_WIDTH-1:0]);
  assign all_forwarded = (need_mask & ~(i_stq_fwd.mask | i_sbuf_fwd.mask)) == '0;
  assign granted = i_dc.valid && i_dc.granted;
  assign hit = granted && i_dc.hit;

  // A line that left in the previous cycle was still read as a hit in our LS2
  assign line_exposed = i_line_prev_valid &&
      (i_line_prev_line == dw_r[DW_ADDR_WIDTH-1:DW_LINE_SHIFT]);

  // Outcome, highest priority first
  always_comb begin
    take_data = 1'b0;
    take_exc = 1'b0;
    want_miss = 1'b0;
    cause = EXC_NONE;
    park = 1'b0;
    park_reason = WAIT_NONE;
    park_id = '0;
    if (exc_r) begin
      take_exc = 1'b1;
      cause = exc_cause_r;
    end else if (fault_r) begin
      take_exc = 1'b1;
      cause = EXC_LD_ACCESS;
    end else if (tlb_miss_r) begin
      park = 1'b1;
      park_reason = WAIT_TLB;
    end else if (io_r || (info_r.atomic != ATOMIC_NONE)) begin
      park = 1'b1;
      park_reason = WAIT_HEAD;
    end else if (stale_r || line_exposed || i_dc.fill_race) begin
      park = 1'b1;
      park_reason = WAIT_REPLAY;
    end else if (st_wait_r) begin
      park = 1'b1;
      park_reason = WAIT_ST_ADDR;
      park_id = wait_id_t'(st_wait_idx_r);
    end else if (i_stq_fwd.data_pending) begin
      park = 1'b1;
      park_reason = WAIT_ST_DATA;
      park_id = wait_id_t'(i_stq_fwd.pending_idx);
    end else if (!granted) begin
      park = 1'b1;
      park_reason = WAIT_BANK;
    end else if (all_forwarded || hit) begin
      take_data = 1'b1;
    end else begin
      want_miss = 1'b1;
    end
  end

  // Miss request, sent even when a flush squashes the load now
  assign o_miss.valid = valid_r && !killed_r && want_miss;
  assign o_miss.prefetch = 1'b0;
  assign o_miss.line = dw_r[DW_ADDR_WIDTH-1:DW_LINE_SHIFT];
  assign o_miss.colour = va_r[DC_SET_WIDTH+LINE_OFFSET_WIDTH-1:PAGE_OFFSET_WIDTH];
  assign o_miss.set = va_r[DC_SET_WIDTH+LINE_OFFSET_WIDTH-1:LINE_OFFSET_WIDTH];

  // Merge, align, extend
  always_comb begin
    for (int b = 0; b < DW_BYTES; b++) begin
      if (i_stq_fwd.mask[b]) begin
        merged[b*BYTE_BITS+:BYTE_BITS] = i_stq_fwd.data[b*BYTE_BITS+:BYTE_BITS];
      end else if (i_sbuf_fwd.mask[b]) begin
        merged[b*BYTE_BITS+:BYTE_BITS] = i_sbuf_fwd.data[b*BYTE_BITS+:BYTE_BITS];
      end else begin
        merged[b*BYTE_BITS+:BYTE_BITS] = i_dc.data[b*BYTE_BITS+:BYTE_BITS];
      end
    end
  end

  assign aligned = merged >> (BIT_OFFSET_WIDTH'(va_r[DW_OFFSET_WIDTH-1:0]) << BYTE_SHIFT);

  always_comb begin
    value = aligned;
    case (info_r.size)
      SIZE_B: begin
        sign_fill = info_r.is_signed && aligned[BYTE_BITS-1];
        value[XLEN-1:BYTE_BITS] = {(XLEN - BYTE_BITS) {sign_fill}};
      end
      SIZE_H: begin
        sign_fill = info_r.is_signed && aligned[HALF_BITS-1];
        value[XLEN-1:HALF_BITS] = {(XLEN - HALF_BITS) {sign_fill}};
      end
      SIZE_W: begin
        sign_fill = info_r.is_signed && aligned[WORD_BITS-1];
        value[XLEN-1:WORD_BITS] = {(XLEN - WORD_BITS) {sign_fill}};
      end
      default: sign_fill = 1'b0;
    endcase
  end

  // Writeback and completion. A flush in this cycle is left off these outputs,
  // which the core ignores for squashed loads in the flush cycle, because the
  // ROB id compare from i_flush_rob_id does not fit in front of the output budget.
  assign o_wb_valid = present && take_data && info_r.has_dest;
  assign o_wb_cancel = woke_r && !o_wb_valid;
  assign o_wb_ptag = info_r.ptag;
  assign o_wb_rob_id = info_r.rob_id;
  assign o_wb_data = value;

  assign o_cmpl_valid = present && (take_data || take_exc);
  assign o_cmpl_rob_id = info_r.rob_id;
  assign o_cmpl_exc = take_exc;
  assign o_cmpl_cause = cause;
  assign o_cmpl_tval = {va_high_r, va_r};
  assign o_cmpl_flush_younger = present && take_data && info_r.pred_used &&
      (value != info_r.pred_value);

  // The value table takes the cache doubleword as it was before any store
  // byte. A load squashed in this cycle still fills, like a prefetch return,
  // because the flush compare does not fit in front of the table's allocation.
  assign o_from_stq = i_stq_fwd.any_from_stq;
  assign o_vt_fill.valid = present && take_data && hit && demand_fill_r && (i_sbuf_fwd.mask == '0);
  assign o_vt_fill.va = va_r;
  assign o_vt_fill.dw = dw_r;
  assign o_vt_fill.data = i_dc.data;

  // The offer uses registered fields only. The table steers its write bus by it, because the
  // forwarding and cache results behind the valid come too late for the data macros' write mask.
  assign o_vt_fill_offered = present && demand_fill_r && !exc_r && !fault_r && !tlb_miss_r &&
      !io_r && (info_r.atomic == ATOMIC_NONE) && !stale_r && !st_wait_r;

  // Entry update
  assign o_live = live;
  assign o_idx = idx_r;
  assign o_va = va_r;
  assign o_dw = dw_r;
  assign o_done = live && (take_data || take_exc);
  assign o_exec = live && take_data;
  assign o_park = live && park;
  assign o_park_reason = park_reason;
  assign o_park_id = park_id;
  assign o_miss_live = live && want_miss;

  // The pipe fields of i_ls2 are tracked in the queue itself, and way and
  // state serve the cache
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_ls2.valid, i_ls2.prefetch, i_ls2.ldq_idx, i_ls2.size};
  logic unused_results;
  assign unused_results = ^{i_dc.way, i_dc.state};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_wb_or_cancel_after_wakeup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) woke_r |-> (o_wb_valid ^ o_wb_cancel));
  a_no_cancel_without_wakeup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !woke_r |-> !o_wb_cancel);
  a_wb_has_wakeup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_valid |-> woke_r);
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_done, o_park, o_miss_live}));
  a_park_has_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_park |-> (o_park_reason != WAIT_NONE));
  a_vt_fill_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vt_fill.valid |-> o_vt_fill_offered);
  a_dc_result_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r && !killed_r |-> i_dc.valid);
`endif

endmodule
