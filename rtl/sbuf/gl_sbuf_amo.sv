// Accesses that run at the ROB head: AMOs, LR, SC and I/O loads, plus the
// WriteNC of queued I/O stores. An access starts once it is at the ROB head and
// the store buffer is empty, so it borrows the drain's lookup, ownership and
// bank ports while they are idle. A cacheable access gets its line in E or M,
// pins it, reads the doubleword and, for an AMO or an SC that holds the
// reservation, writes the result before it completes on the head port.
module gl_sbuf_amo
  import gl_pkg::*;
  import gl_sbuf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Head entries and the core
    input head_ld_t i_head_ld,
    input head_st_t i_head_st,
    input rob_id_t i_rob_head,
    input logic i_flush_valid,
    input rob_id_t i_flush_rob_id,
    input logic i_flush_inclusive,
    input logic i_translate,
    input logic i_lines_empty,

    // Line lookup on the write-side tag copy
    output logic o_lookup_valid,
    output line_addr_t o_lookup_line,
    output colour_t o_lookup_colour,
    input logic i_lookup_grant,
    input logic i_lookup_rsp_valid,
    input logic i_lookup_rsp_hit,
    input dc_way_t i_lookup_rsp_way,
    input line_state_e i_lookup_rsp_state,

    // Ownership request
    output logic o_own_valid,
    output line_addr_t o_own_line,
    output colour_t o_own_colour,
    output logic o_own_upgrade,
    output dc_way_t o_own_way,
    input logic i_own_ready,
    input mshr_id_t i_own_mshr_id,
    input logic i_own_waits,
    input logic i_own_claimed,
    output logic o_own_claim_live,
    input fill_done_t i_fill_done,
    output logic o_own_error_taken,

    // Doubleword read or write
    output logic o_bank_valid,
    output logic o_bank_write,
    output dc_set_t o_bank_set,
    output dc_way_t o_bank_way,
    output dc_bank_t o_bank_bank,
    output xlen_t o_bank_wdata,
    input logic i_bank_grant,
    input logic i_bank_wr_ok,
    input xlen_t i_rdata,
    output logic o_rdata_expected,

    // Pin of the line in use
    output logic o_pin_valid,
    output dc_set_t o_pin_set,
    output dc_way_t o_pin_way,

    // Cache events
    input line_left_t i_line_left,
    input logic i_tag_write_valid,
    input line_addr_t i_tag_write_line,

    // I/O stores in commit order
    input logic i_io_st_valid,
    input io_store_t i_io_st,
    output logic o_io_st_pop,

    // Uncached port
    output logic o_nc_valid,
    output logic o_nc_write,
    output paddr_t o_nc_addr,
    output mem_size_e o_nc_size,
    output xlen_t o_nc_wdata,
    output byte_mask_t o_nc_wmask,
    input logic i_nc_ready,
    input logic i_nc_rsp_valid,
    input logic i_nc_rsp_error,
    input xlen_t i_nc_rsp_data,

    // Snoop hold-off and head hold
    input logic i_snoop_check_valid,
    input line_addr_t i_snoop_check_line,
    output logic o_resv_hold,
    output line_addr_t o_resv_line,
    output dc_set_t o_resv_set,
    output dc_way_t o_resv_way,
    output logic o_head_hold,
    output line_addr_t o_head_line,

    // Start, completion and writeback
    output logic o_taken,
    output logic o_started,
    output rob_id_t o_started_rob_id,
    output logic o_cmpl_valid,
    output rob_id_t o_cmpl_rob_id,
    output logic o_cmpl_exc,
    output exc_cause_e o_cmpl_cause,
    output xlen_t o_cmpl_tval,
    output logic o_wb_valid,
    output ptag_t o_wb_ptag,
    output rob_id_t o_wb_rob_id,
    output xlen_t o_wb_data,
    input logic i_wb_taken,
    output logic o_done_valid,
    output logic o_done_atomic,
    output logic [LDQ_IDX_WIDTH-1:0] o_done_ldq_idx,

    // Value-table update of an AMO or SC write
    output vt_update_t o_vt_update,

    // Nothing uncached in flight or queued
    output logic o_nc_empty
);

  localparam int HOLD_CYCLES = 64;
  localparam int HOLD_WIDTH = $clog2(HOLD_CYCLES + 1);
  localparam int WORD_BITS = 32;
  localparam int SET_LINE_BITS = DC_SET_WIDTH - COLOUR_WIDTH;
  localparam int VA_HIGH_WIDTH = XLEN - VA_WIDTH;

  typedef enum logic [1:0] {
    KIND_AMO = 2'd0,
    KIND_LR  = 2'd1,
    KIND_SC  = 2'd2,
    KIND_IO  = 2'd3
  } kind_e;

  typedef enum logic [3:0] {
    HEAD_IDLE = 4'd0,
    HEAD_LOOKUP = 4'd1,
    HEAD_LOOKUP_WAIT = 4'd2,
    HEAD_OWN = 4'd3,
    HEAD_OWN_WAIT = 4'd4,
    HEAD_START = 4'd5,
    HEAD_READ = 4'd6,
    HEAD_RDATA = 4'd7,
    HEAD_ALU = 4'd8,
    HEAD_MERGE = 4'd9,
    HEAD_WRITE = 4'd10,
    HEAD_NC = 4'd11,
    HEAD_NC_WAIT = 4'd12,
    HEAD_DONE = 4'd13,
    HEAD_RETIRE = 4'd14
  } head_state_e;

  head_state_e state_r;
  head_state_e state_nxt;

  // Candidate, registered from the head entries
  logic cand_valid;
  logic cand_valid_r;
  kind_e cand_kind;

  // Access
  kind_e kind_r;
  rob_id_t rob_id_r;
  logic [LDQ_IDX_WIDTH-1:0] ldq_idx_r;
  logic has_dest_r;
  ptag_t ptag_r;
  mem_size_e size_r;
  logic signed_r;
  amo_op_e op_r;
  paddr_t pa_r;
  colour_t colour_r;
  xlen_t st_data_r;
  xlen_t tval_r;

  // Exception value: an I/O load's address comes from its LDQ entry and an
  // atomic's from the STQ, both as the whole effective address
  logic [VA_HIGH_WIDTH-1:0] io_va_high;

  assign io_va_high = {VA_HIGH_WIDTH{i_translate && i_head_ld.va[VA_WIDTH-1]}};

  function automatic logic flush_hits(input rob_id_t rob_id);
    return i_flush_valid && (rob_older(i_flush_rob_id, rob_id, i_rob_head) ||
                             (i_flush_inclusive && (rob_id == i_flush_rob_id)));
  endfunction

  // Candidate at the ROB head
  always_comb begin
    cand_kind = KIND_IO;
    case (i_head_ld.atomic)
      ATOMIC_LR: cand_kind = KIND_LR;
      ATOMIC_SC: cand_kind = KIND_SC;
      ATOMIC_AMO: cand_kind = KIND_AMO;
      default: cand_kind = KIND_IO;
    endcase
    cand_valid = i_head_ld.waiting && (i_head_ld.rob_id == i_rob_head) && !flush_hits(
        i_head_ld.rob_id) && ((i_head_ld.atomic == ATOMIC_NONE) ||
                              (i_head_st.ready && (i_head_st.rob_id == i_head_ld.rob_id)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= cand_valid && (state_r == HEAD_IDLE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == HEAD_IDLE) begin
      kind_r <= cand_kind;
      rob_id_r <= i_head_ld.rob_id;
      ldq_idx_r <= i_head_ld.idx;
      has_dest_r <= i_head_ld.has_dest;
      ptag_r <= i_head_ld.ptag;
      size_r <= i_head_ld.size;
      signed_r <= i_head_ld.is_signed || (i_head_ld.atomic != ATOMIC_NONE);
      op_r <= (i_head_ld.atomic == ATOMIC_SC) ? AMO_SWAP : i_head_st.amo_op;
      pa_r <= (i_head_ld.atomic == ATOMIC_NONE) ? {i_head_ld.dw, i_head_ld.va[DW_OFFSET_WIDTH-1:0]} :
          i_head_st.pa;
      colour_r <= i_head_st.colour;
      st_data_r <= i_head_st.data;
      tval_r <= (i_head_ld.atomic == ATOMIC_NONE) ? {io_va_high, i_head_ld.va} : i_head_st.va;
    end
  end

  line_addr_t line;
  dc_set_t set;
  logic [DW_OFFSET_WIDTH-1:0] offset;
  logic word;

  assign line = pa_r[PA_WIDTH-1:LINE_OFFSET_WIDTH];
  assign set = {colour_r, line[SET_LINE_BITS-1:0]};
  assign offset = pa_r[DW_OFFSET_WIDTH-1:0];
  assign word = (size_r == SIZE_W);

  // A flush before the start cancels the access. A lookup already granted is
  // still answered, so its state waits for the answer before going idle.
  logic started_r;
  logic cancelled_r;
  logic cancel;

  assign cancel = (flush_hits(rob_id_r) && !started_r) || cancelled_r;

  // Reservation
  logic resv_valid_r;
  line_addr_t resv_line_r;
  logic resv_hit;

  assign resv_hit = resv_valid_r && (resv_line_r == line);

  // Lookup in flight and its staleness
  logic [1:0] lookup_pipe_r;
  logic lookup_rsp;
  logic lookup_stale_r;
  logic line_event;
  logic pin_event;
  logic rsp_owned;

  assign lookup_rsp = i_lookup_rsp_valid && lookup_pipe_r[1];
  assign line_event = (i_line_left.valid && (i_line_left.line == line)) ||
      (i_tag_write_valid && (i_tag_write_line == line));
  assign rsp_owned = i_lookup_rsp_hit &&
      ((i_lookup_rsp_state == LINE_E) || (i_lookup_rsp_state == LINE_M));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_pipe_r <= '0;
    end else begin
      lookup_pipe_r <= {lookup_pipe_r[0], o_lookup_valid && i_lookup_grant};
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_lookup_valid && i_lookup_grant) begin
      lookup_stale_r <= line_event;
    end else begin
      lookup_stale_r <= lookup_stale_r || line_event;
    end
  end

  // Pinned way
  logic pin_r;
  dc_way_t way_r;
  logic upgrade_r;
  mshr_id_t mshr_r;
  logic waits_r;
  logic own_error;

  assign pin_event = i_line_left.valid && (i_line_left.set == set) && (i_line_left.way == way_r);

  // Bank read in flight
  logic read_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= o_bank_valid && !o_bank_write && i_bank_grant;
    end
  end

  assign o_rdata_expected = read_pending_r;

  // ALU operands and results. A 64-bit add or compare takes most of a cycle,
  // so both have registered inputs and outputs and the result is chosen a
  // cycle later.
  xlen_t old_dw_r;
  xlen_t a_r;
  xlen_t b_r;
  xlen_t sum_r;
  logic less_r;
  xlen_t logic_r;
  xlen_t wdata_r;
  xlen_t result_r;
  logic exc_r;
  exc_cause_e cause_r;

  logic op_signed;
  xlen_t b_operand;
  xlen_t a_operand;

  assign op_signed = (op_r == AMO_MIN) || (op_r == AMO_MAX);

  always_comb begin
    logic [WORD_BITS-1:0] b_word;
    logic [WORD_BITS-1:0] a_word;
    b_word = offset[2] ? st_data_r[XLEN-1:WORD_BITS] : st_data_r[WORD_BITS-1:0];
    a_word = offset[2] ? i_rdata[XLEN-1:WORD_BITS] : i_rdata[WORD_BITS-1:0];
    b_operand = word ? {{WORD_BITS{op_signed && b_word[WORD_BITS-1]}}, b_word} : st_data_r;
    a_operand = word ? {{WORD_BITS{op_signed && a_word[WORD_BITS-1]}}, a_word} : i_rdata;
  end

  xlen_t alu_result;

  always_comb begin
    case (op_r)
      AMO_ADD: alu_result = sum_r;
      AMO_MIN, AMO_MINU: alu_result = less_r ? a_r : b_r;
      AMO_MAX, AMO_MAXU: alu_result = less_r ? b_r : a_r;
      default: alu_result = logic_r;
    endcase
  end

  // Sequencing
  // A fill error is ours unless we wait on a load's or prefetch's read of the line, or our request
  // was stale and the fill is that of the real MSHR 0. Then we look the line up again and ask for
  // ownership ourselves.
  assign own_error = i_fill_done.error && !waits_r;

  logic lookup_done;
  logic write_done;
  logic write_refused;
  logic cmpl_fire;

  assign lookup_done = lookup_rsp && (state_r == HEAD_LOOKUP_WAIT);
  assign write_done = (state_r == HEAD_WRITE) && i_bank_grant && i_bank_wr_ok;
  assign write_refused = (state_r == HEAD_WRITE) && i_bank_grant && !i_bank_wr_ok;
  assign cmpl_fire = (state_r == HEAD_DONE) && (exc_r || !has_dest_r || i_wb_taken);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      HEAD_IDLE: begin
        if (cand_valid_r && !flush_hits(rob_id_r) && i_lines_empty && o_nc_empty) begin
          if ((kind_r == KIND_IO) || ((kind_r == KIND_SC) && !resv_hit)) begin
            state_nxt = HEAD_START;
          end else begin
            state_nxt = HEAD_LOOKUP;
          end
        end
      end
      HEAD_LOOKUP: begin
        if (cancel) begin
          state_nxt = HEAD_IDLE;
        end else if (i_lookup_grant) begin
          state_nxt = HEAD_LOOKUP_WAIT;
        end
      end
      HEAD_LOOKUP_WAIT: begin
        if (lookup_rsp) begin
          if (cancel) begin
            state_nxt = HEAD_IDLE;
          end else if (lookup_stale_r || line_event) begin
            state_nxt = HEAD_LOOKUP;
          end else if (rsp_owned) begin
            state_nxt = started_r ? HEAD_READ : HEAD_START;
          end else begin
            state_nxt = HEAD_OWN;
          end
        end
      end
      HEAD_OWN: begin
        if (cancel) begin
          state_nxt = HEAD_IDLE;
        end else if (i_own_ready) begin
          state_nxt = HEAD_OWN_WAIT;
        end else if (upgrade_r ? pin_event : line_event) begin
          state_nxt = HEAD_LOOKUP;
        end
      end
      HEAD_OWN_WAIT: begin
        if (cancel) begin
          state_nxt = HEAD_IDLE;
        end else if (i_fill_done.valid && (i_fill_done.mshr_id == mshr_r)) begin
          state_nxt = own_error ? HEAD_DONE : HEAD_LOOKUP;
        end
      end
      HEAD_START: begin
        if (cancel) begin
          state_nxt = HEAD_IDLE;
        end else if (kind_r == KIND_IO) begin
          state_nxt = HEAD_NC;
        end else if (kind_r == KIND_SC && !pin_r) begin
          state_nxt = HEAD_DONE;
        end else begin
          state_nxt = HEAD_READ;
        end
      end
      HEAD_READ: begin
        if (pin_event) begin
          state_nxt = HEAD_LOOKUP;
        end else if (i_bank_grant) begin
          state_nxt = HEAD_RDATA;
        end
      end
      HEAD_RDATA: begin
        if (pin_event) begin
          state_nxt = HEAD_LOOKUP;
        end else if (kind_r == KIND_LR) begin
          state_nxt = HEAD_DONE;
        end else begin
          state_nxt = HEAD_ALU;
        end
      end
      HEAD_ALU: state_nxt = HEAD_MERGE;
      HEAD_MERGE: begin
        if ((kind_r == KIND_SC) && !resv_hit) begin
          state_nxt = HEAD_DONE;
        end else begin
          state_nxt = HEAD_WRITE;
        end
      end
      HEAD_WRITE: begin
        if (write_done) begin
          state_nxt = HEAD_DONE;
        end else if (write_refused || pin_event) begin
          state_nxt = HEAD_LOOKUP;
        end
      end
      HEAD_NC: begin
        if (i_nc_ready) begin
          state_nxt = HEAD_NC_WAIT;
        end
      end
      HEAD_NC_WAIT: begin
        if (i_nc_rsp_valid) begin
          state_nxt = HEAD_DONE;
        end
      end
      HEAD_DONE: begin
        if (cmpl_fire) begin
          state_nxt = HEAD_RETIRE;
        end
      end
      // The LDQ marks the entry done a cycle after completion, and the candidate
      // register lags it by one more, so one idle cycle keeps the access from
      // starting twice.
      HEAD_RETIRE: state_nxt = HEAD_IDLE;
      default: state_nxt = HEAD_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= HEAD_IDLE;
      started_r <= 1'b0;
      cancelled_r <= 1'b0;
      pin_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      cancelled_r <= cancel && (state_nxt != HEAD_IDLE);
      if (state_nxt == HEAD_IDLE) begin
        started_r <= 1'b0;
      end else if (state_r == HEAD_START) begin
        started_r <= 1'b1;
      end
      if (lookup_done && rsp_owned && !lookup_stale_r && !line_event) begin
        pin_r <= 1'b1;
      end else if ((state_nxt == HEAD_IDLE) || (state_nxt == HEAD_LOOKUP) ||
                   (state_nxt == HEAD_DONE)) begin
        pin_r <= 1'b0;
      end
    end
  end

  // Ownership error taken as the access fault, told a cycle after fill_done
  logic own_error_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_error_taken_r <= 1'b0;
    end else begin
      own_error_taken_r <= (state_r == HEAD_OWN_WAIT) && (state_nxt == HEAD_DONE);
    end
  end

  assign o_own_error_taken = own_error_taken_r;

  // Ownership claim, kept from the answer that gives it until the access
  // completes or is cancelled
  logic claim_r;
  logic claim_keep;

  assign claim_keep = !cancel && (state_nxt inside {HEAD_LOOKUP, HEAD_LOOKUP_WAIT, HEAD_OWN,
      HEAD_OWN_WAIT, HEAD_START, HEAD_READ, HEAD_RDATA, HEAD_ALU, HEAD_MERGE, HEAD_WRITE});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_r <= 1'b0;
    end else if ((state_r == HEAD_OWN) && i_own_ready) begin
      claim_r <= claim_keep && i_own_claimed;
    end else begin
      claim_r <= claim_keep && claim_r;
    end
  end

  assign o_own_claim_live = claim_r;

  always_ff @(posedge i_clk) begin
    if (lookup_done) begin
      way_r <= i_lookup_rsp_way;
      upgrade_r <= i_lookup_rsp_hit && (i_lookup_rsp_state == LINE_S);
    end
    if ((state_r == HEAD_OWN) && i_own_ready) begin
      mshr_r  <= i_own_mshr_id;
      waits_r <= i_own_waits;
    end
  end

  // Data path
  always_ff @(posedge i_clk) begin
    if (state_r == HEAD_IDLE) begin
      exc_r <= 1'b0;
      cause_r <= EXC_NONE;
      result_r <= '0;
    end
    if ((state_r == HEAD_OWN_WAIT) && i_fill_done.valid && (i_fill_done.mshr_id == mshr_r) &&
        own_error) begin
      exc_r   <= 1'b1;
      cause_r <= (kind_r == KIND_LR) ? EXC_LD_ACCESS : EXC_ST_ACCESS;
    end
    if ((state_r == HEAD_START) && (kind_r == KIND_SC) && !pin_r) begin
      result_r <= XLEN'(1);
    end
    if (state_r == HEAD_RDATA) begin
      old_dw_r <= i_rdata;
      a_r <= a_operand;
      b_r <= b_operand;
      result_r <= dw_extract(i_rdata, offset, size_r, 1'b1);
    end
    if (state_r == HEAD_ALU) begin
      sum_r  <= a_r + b_r;
      less_r <= op_signed ? ($signed(a_r) < $signed(b_r)) : (a_r < b_r);
      case (op_r)
        AMO_XOR: logic_r <= a_r ^ b_r;
        AMO_AND: logic_r <= a_r & b_r;
        AMO_OR:  logic_r <= a_r | b_r;
        default: logic_r <= b_r;
      endcase
    end
    if (state_r == HEAD_MERGE) begin
      if (word) begin
        wdata_r <= offset[2] ? {alu_result[WORD_BITS-1:0], old_dw_r[WORD_BITS-1:0]} :
            {old_dw_r[XLEN-1:WORD_BITS], alu_result[WORD_BITS-1:0]};
      end else begin
        wdata_r <= alu_result;
      end
      if (kind_r == KIND_SC) begin
        result_r <= XLEN'(!resv_hit);
      end
    end
    if ((state_r == HEAD_NC_WAIT) && i_nc_rsp_valid) begin
      exc_r <= i_nc_rsp_error;
      cause_r <= i_nc_rsp_error ? EXC_LD_ACCESS : EXC_NONE;
      result_r <= dw_extract(i_nc_rsp_data, offset, size_r, signed_r);
    end
  end

  // Reservation and hold-off. An LR sets both. While a snoop to the line
  // waits, an LR neither starts nor restarts the hold-off, and one already
  // running on that line keeps counting down. A spin loop on LR therefore
  // keeps another hart's snoop out for one hold-off at most.
  logic [HOLD_WIDTH-1:0] hold_r;
  logic [HOLD_WIDTH-1:0] hold_left;
  logic resv_set;
  logic resv_clear;
  logic snoop_waits;

  assign snoop_waits = i_snoop_check_valid && (i_snoop_check_line == line);
  assign resv_set = (state_r == HEAD_RDATA) && (kind_r == KIND_LR) && !pin_event;
  assign resv_clear = (cmpl_fire && (kind_r == KIND_SC)) ||
      (i_line_left.valid && (i_line_left.line == resv_line_r));
  assign hold_left = (resv_hit && (hold_r != '0)) ? hold_r - 1'b1 : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_valid_r <= 1'b0;
      hold_r <= '0;
    end else if (resv_set) begin
      resv_valid_r <= 1'b1;
      hold_r <= snoop_waits ? hold_left : HOLD_WIDTH'(HOLD_CYCLES);
    end else if (resv_clear) begin
      resv_valid_r <= 1'b0;
      hold_r <= '0;
    end else if (hold_r != '0) begin
      hold_r <= hold_r - 1'b1;
    end
  end

  // Reserved way, kept out of victim choice while the hold-off runs. The LR's
  // own pin covers the cycle before the hold-off starts, so the cache can mask
  // the way in LS3 alone and needs no extra check in LS4.
  dc_set_t resv_dc_set_r;
  dc_way_t resv_way_r;

  always_ff @(posedge i_clk) begin
    if (resv_set) begin
      resv_line_r <= line;
      resv_dc_set_r <= set;
      resv_way_r <= way_r;
    end
  end

  assign o_resv_hold = (hold_r != '0);
  assign o_resv_line = resv_line_r;
  assign o_resv_set  = resv_dc_set_r;
  assign o_resv_way  = resv_way_r;

  // Head hold. Snoops to the line wait from the ownership fill, or from the
  // lookup that finds the line owned, until the access has read (LR) or
  // written (AMO, SC) it. Without the hold, a contending hart's snoop that the
  // L2 sends right after our GrantAck takes the line before the lookup after
  // the fill pins it, and the access can lose the line for ever.
  logic head_hold_r;
  logic head_hold_set;

  assign head_hold_set = ((state_r == HEAD_OWN_WAIT) && i_fill_done.valid &&
                          (i_fill_done.mshr_id == mshr_r) && !i_fill_done.error && !cancel) ||
      (lookup_done && rsp_owned && !lookup_stale_r && !line_event && !cancel);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_hold_r <= 1'b0;
    end else if ((state_nxt == HEAD_IDLE) || (state_nxt == HEAD_DONE) ||
                 (state_nxt == HEAD_OWN)) begin
      head_hold_r <= 1'b0;
    end else if (head_hold_set) begin
      head_hold_r <= 1'b1;
    end
  end

  assign o_head_hold = head_hold_r;
  assign o_head_line = line;

  // Ports
  assign o_lookup_valid = (state_r == HEAD_LOOKUP) && !cancel;
  assign o_lookup_line = line;
  assign o_lookup_colour = colour_r;

  // The request leaves straight from the state register. A flush in the
  // request cycle does not withdraw it, because the flush compare does not fit
  // in front of the allocator, and a grant taken then fetches the line as a
  // plain fill for a squashed access.
  assign o_own_valid = (state_r == HEAD_OWN);
  assign o_own_line = line;
  assign o_own_colour = colour_r;
  assign o_own_upgrade = upgrade_r;
  assign o_own_way = way_r;

  assign o_bank_valid = (state_r == HEAD_READ) || (state_r == HEAD_WRITE);
  assign o_bank_write = (state_r == HEAD_WRITE);
  assign o_bank_set = set;
  assign o_bank_way = way_r;
  assign o_bank_bank = pa_r[LINE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH];
  assign o_bank_wdata = wdata_r;

  assign o_pin_valid = pin_r || ((state_r == HEAD_OWN) && upgrade_r);
  assign o_pin_set = set;
  assign o_pin_way = way_r;

  assign o_started = (state_r == HEAD_START);
  assign o_taken = (state_r == HEAD_IDLE) && (state_nxt != HEAD_IDLE) && (kind_r != KIND_IO);
  assign o_started_rob_id = rob_id_r;

  assign o_cmpl_valid = cmpl_fire;
  assign o_cmpl_rob_id = rob_id_r;
  assign o_cmpl_exc = exc_r;
  assign o_cmpl_cause = exc_r ? cause_r : EXC_NONE;
  assign o_cmpl_tval = exc_r ? tval_r : '0;

  assign o_wb_valid = (state_r == HEAD_DONE) && !exc_r && has_dest_r;
  assign o_wb_ptag = ptag_r;
  assign o_wb_rob_id = rob_id_r;
  assign o_wb_data = result_r;

  assign o_done_valid = cmpl_fire;
  assign o_done_atomic = cmpl_fire && (kind_r != KIND_IO);
  assign o_done_ldq_idx = ldq_idx_r;

  // The value-table update leaves a cycle after the write, to keep the bank grant off
  // the table's entries. Predictions are withheld while an atomic is in the STQ, and
  // it stays there until after its completion, so no lookup sees the old bytes.
  logic vt_update_valid_r;
  dw_addr_t vt_update_dw_r;
  byte_mask_t vt_update_mask_r;
  xlen_t vt_update_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vt_update_valid_r <= 1'b0;
    end else begin
      vt_update_valid_r <= write_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_done) begin
      vt_update_dw_r   <= pa_r[PA_WIDTH-1:DW_OFFSET_WIDTH];
      vt_update_mask_r <= size_mask(size_r, offset);
      vt_update_data_r <= wdata_r;
    end
  end

  always_comb begin
    o_vt_update.valid = vt_update_valid_r;
    o_vt_update.dw = vt_update_dw_r;
    o_vt_update.mask = vt_update_mask_r;
    o_vt_update.data = vt_update_data_r;
  end

  // Uncached port: the head's ReadNC, else the oldest queued I/O store
  logic nc_write_busy_r;
  logic nc_write_take;

  assign nc_write_take = (state_r != HEAD_NC) && i_io_st_valid && !nc_write_busy_r && i_nc_ready;
  assign o_io_st_pop   = nc_write_take;

  always_comb begin
    if (state_r == HEAD_NC) begin
      o_nc_valid = 1'b1;
      o_nc_write = 1'b0;
      o_nc_addr  = pa_r;
      o_nc_size  = size_r;
      o_nc_wdata = '0;
      o_nc_wmask = '0;
    end else begin
      o_nc_valid = i_io_st_valid && !nc_write_busy_r;
      o_nc_write = 1'b1;
      o_nc_addr  = i_io_st.pa;
      o_nc_size  = i_io_st.size;
      o_nc_wdata = i_io_st.data;
      o_nc_wmask = i_io_st.mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nc_write_busy_r <= 1'b0;
    end else if (nc_write_take) begin
      nc_write_busy_r <= 1'b1;
    end else if (i_nc_rsp_valid && (state_r != HEAD_NC_WAIT)) begin
      nc_write_busy_r <= 1'b0;
    end
  end

  assign o_nc_empty = !i_io_st_valid && !nc_write_busy_r;

  // The LDQ entry gives the size of the access
  logic unused_inputs;
  assign unused_inputs = ^{i_head_st.size};

`ifndef SYNTHESIS
  // The late value-table update lands before the atomic can complete and leave the STQ
  a_vt_update_before_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vt_update_valid_r |-> state_r == HEAD_DONE);
  a_started_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_started |-> !started_r);
  a_no_flush_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r && (state_r != HEAD_IDLE) && (state_r != HEAD_RETIRE) |-> !flush_hits(
      rob_id_r
  ));
  // An ungranted lookup stays up unless a flush cancels the access in the next cycle
  a_lookup_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lookup_valid && !i_lookup_grant |=> o_lookup_valid || flush_hits(
      rob_id_r
  ));
  a_own_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_own_valid && !i_own_ready |=> $stable(
      o_own_line
  ));
  a_write_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bank_valid |-> started_r && pin_r);
  a_one_nc_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == HEAD_NC) |-> !nc_write_busy_r && !i_io_st_valid);
  a_lines_empty_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != HEAD_IDLE) && (state_r != HEAD_RETIRE) |-> i_lines_empty);
  a_wb_only_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_taken |-> o_wb_valid);
  a_head_hold_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_hold |-> (kind_r != KIND_IO) && (state_r inside {HEAD_LOOKUP, HEAD_LOOKUP_WAIT,
      HEAD_START, HEAD_READ, HEAD_RDATA, HEAD_ALU, HEAD_MERGE, HEAD_WRITE}));
  a_head_hold_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == HEAD_DONE) || (state_r == HEAD_IDLE) |-> !o_head_hold);
  a_nc_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_nc_rsp_valid |-> nc_write_busy_r || (state_r == HEAD_NC_WAIT));

  // A claim belongs to a cacheable access that has not completed
  a_claim_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_r |-> (kind_r != KIND_IO) && !cancelled_r && (state_r inside {HEAD_LOOKUP,
      HEAD_LOOKUP_WAIT, HEAD_OWN, HEAD_OWN_WAIT, HEAD_START, HEAD_READ, HEAD_RDATA, HEAD_ALU,
      HEAD_MERGE, HEAD_WRITE}));
  // The hold-off takes over the reserved way from the LR's pin
  a_resv_pinned_at_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resv_set |-> o_pin_valid && (o_pin_set == set) && (o_pin_way == way_r));

  c_claim_started :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) claim_r && (state_r == HEAD_START));
`endif

endmodule
