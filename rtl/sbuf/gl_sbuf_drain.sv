// Doubleword writes of owned store-buffer lines into the data banks. Each
// cycle presents one bank operation chosen in the cycle before: a full
// doubleword is written directly, a partial one is read into the merge buffer
// and written back two or more cycles later with the buffer's bytes filling the
// gaps. Write data and the bytes to clear are taken from the line at the write
// cycle, so bytes that coalesce in the meantime are written too.
module gl_sbuf_drain
  import gl_pkg::*;
  import gl_sbuf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lines owned in E or M and pinned
    input sbuf_vec_t i_ready,
    input sbuf_vec_t i_first,
    input sbuf_vec_t i_older[SBUF_LINES],
    input line_mask_t i_line_mask[SBUF_LINES],
    input line_data_t i_line_data[SBUF_LINES],
    input dc_set_t i_pin_set[SBUF_LINES],
    input dc_way_t i_pin_way[SBUF_LINES],

    // Bank port
    output logic o_drain_bank_valid,
    output logic o_drain_bank_write,
    output dc_set_t o_drain_bank_set,
    output dc_way_t o_drain_bank_way,
    output dc_bank_t o_drain_bank_bank,
    output xlen_t o_drain_bank_wdata,
    input logic i_drain_bank_grant,
    input logic i_drain_bank_wr_ok,
    input logic i_drain_rdata_valid,
    input xlen_t i_drain_rdata,

    // Write outcome
    output logic o_written_valid,
    output sbuf_id_t o_written_line,
    output dc_bank_t o_written_dw,
    output byte_mask_t o_written_mask,
    output logic o_refused_valid,
    output sbuf_id_t o_refused_line
);

  localparam int BYTE_BITS = 8;

  typedef enum logic [1:0] {
    MERGE_FREE = 2'd0,
    MERGE_READING = 2'd1,
    MERGE_FULL = 2'd2
  } merge_state_e;

  // Operation presented this cycle
  logic op_valid_r;
  logic op_write_r;
  logic op_merge_r;
  sbuf_id_t op_line_r;
  dc_bank_t op_dw_r;

  // Merge buffer
  merge_state_e merge_state_r;
  sbuf_id_t merge_line_r;
  dc_bank_t merge_dw_r;
  xlen_t merge_data_r;

  // Presentation
  byte_mask_t cur_mask;
  xlen_t cur_data;
  logic present;
  logic granted;
  logic written;
  logic refused;
  logic read_started;

  assign cur_mask = i_line_mask[op_line_r][op_dw_r*DW_BYTES+:DW_BYTES];
  assign cur_data = i_line_data[op_line_r][op_dw_r*XLEN+:XLEN];
  assign present = op_valid_r && i_ready[op_line_r];
  assign granted = present && i_drain_bank_grant;
  assign written = granted && op_write_r && i_drain_bank_wr_ok;
  assign refused = granted && op_write_r && !i_drain_bank_wr_ok;
  assign read_started = granted && !op_write_r;

  always_comb begin
    for (int b = 0; b < DW_BYTES; b++) begin
      o_drain_bank_wdata[b*BYTE_BITS+:BYTE_BITS] = cur_mask[b] ? cur_data[b*BYTE_BITS+:BYTE_BITS] :
          merge_data_r[b*BYTE_BITS+:BYTE_BITS];
    end
  end

  assign o_drain_bank_valid = present;
  assign o_drain_bank_write = op_write_r;
  assign o_drain_bank_set = i_pin_set[op_line_r];
  assign o_drain_bank_way = i_pin_way[op_line_r];
  assign o_drain_bank_bank = op_dw_r;

  assign o_written_valid = written;
  assign o_written_line = op_line_r;
  assign o_written_dw = op_dw_r;
  assign o_written_mask = cur_mask;
  assign o_refused_valid = refused;
  assign o_refused_line = op_line_r;

  // Merge buffer. It is dropped as soon as its line stops being owned.
  merge_state_e merge_state_nxt;

  always_comb begin
    merge_state_nxt = merge_state_r;
    if (merge_state_r != MERGE_FREE && !i_ready[merge_line_r]) begin
      merge_state_nxt = MERGE_FREE;
    end else begin
      case (merge_state_r)
        MERGE_FREE: begin
          if (read_started) merge_state_nxt = MERGE_READING;
        end
        MERGE_READING: merge_state_nxt = MERGE_FULL;
        MERGE_FULL: begin
          if (granted && op_merge_r) merge_state_nxt = MERGE_FREE;
        end
        default: merge_state_nxt = MERGE_FREE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_state_r <= MERGE_FREE;
    end else begin
      merge_state_r <= merge_state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_started) begin
      merge_line_r <= op_line_r;
      merge_dw_r   <= op_dw_r;
    end
    if (i_drain_rdata_valid) begin
      merge_data_r <= i_drain_rdata;
    end
  end

  // Doublewords that can go next, and each line's first candidate
  dw_vec_t dw_full[SBUF_LINES];
  dw_vec_t dw_partial[SBUF_LINES];
  sbuf_vec_t has_full;
  sbuf_vec_t has_partial;
  dc_bank_t first_full[SBUF_LINES];
  dc_bank_t first_partial[SBUF_LINES];
  logic read_allowed;

  assign read_allowed = (merge_state_nxt == MERGE_FREE);

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      for (int dw = 0; dw < LINE_DWS; dw++) begin
        logic excluded;
        excluded = present && (op_line_r == SBUF_ID_WIDTH'(line)) &&
            (op_dw_r == DC_BANK_WIDTH'(dw));
        dw_full[line][dw] = !excluded && (&i_line_mask[line][dw*DW_BYTES+:DW_BYTES]);
        dw_partial[line][dw] = !excluded && (|i_line_mask[line][dw*DW_BYTES+:DW_BYTES]) &&
            !(&i_line_mask[line][dw*DW_BYTES+:DW_BYTES]);
      end
      has_full[line] = i_ready[line] && (dw_full[line] != '0);
      has_partial[line] = i_ready[line] && (dw_partial[line] != '0);
      first_full[line] = dw_encode(dw_lowest(dw_full[line]));
      first_partial[line] = dw_encode(dw_lowest(dw_partial[line]));
    end
  end

  // Oldest line with work, full doublewords before reads, and a held line
  // before any other. Whether a read may start depends on this cycle's grant,
  // so both picks are formed and the grant only selects between them.
  sbuf_vec_t pick_req[2];
  sbuf_vec_t pick_line[2];
  sbuf_id_t pick_idx[2];
  logic pick_valid[2];
  logic pick_write[2];
  dc_bank_t pick_dw[2];

  always_comb begin
    for (int with_reads = 0; with_reads < 2; with_reads++) begin
      pick_req[with_reads] = has_full | (with_reads != 0 ? has_partial : '0);
      if ((pick_req[with_reads] & i_first) != '0) begin
        pick_req[with_reads] = pick_req[with_reads] & i_first;
      end
      pick_line[with_reads]  = sbuf_oldest(pick_req[with_reads], i_older);
      pick_idx[with_reads]   = sbuf_encode(pick_line[with_reads]);
      pick_valid[with_reads] = (pick_line[with_reads] != '0);
      pick_write[with_reads] = ((pick_line[with_reads] & has_full) != '0);
      for (int bit_pos = 0; bit_pos < DC_BANK_WIDTH; bit_pos++) begin
        sbuf_vec_t column;
        for (int line = 0; line < SBUF_LINES; line++) begin
          column[line] = has_full[line] ? first_full[line][bit_pos] : first_partial[line][bit_pos];
        end
        pick_dw[with_reads][bit_pos] = |(pick_line[with_reads] & column);
      end
    end
  end

  // Next operation: keep one that was not granted, then finish a merge, then pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else if (present && !i_drain_bank_grant) begin
      op_valid_r <= 1'b1;
    end else if (merge_state_nxt == MERGE_FULL) begin
      op_valid_r <= 1'b1;
    end else begin
      op_valid_r <= pick_valid[read_allowed];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!(present && !i_drain_bank_grant)) begin
      if (merge_state_nxt == MERGE_FULL) begin
        op_write_r <= 1'b1;
        op_merge_r <= 1'b1;
        op_line_r <= merge_line_r;
        op_dw_r <= merge_dw_r;
      end else begin
        op_write_r <= pick_write[read_allowed];
        op_merge_r <= 1'b0;
        op_line_r <= pick_idx[read_allowed];
        op_dw_r <= pick_dw[read_allowed];
      end
    end
  end

`ifndef SYNTHESIS
  a_rdata_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_rdata_valid == (merge_state_r == MERGE_READING));
  a_direct_write_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      present && op_write_r && !op_merge_r |-> &cur_mask);
  a_merge_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      present && op_merge_r |-> merge_state_r == MERGE_FULL && merge_line_r == op_line_r &&
          merge_dw_r == op_dw_r);
  a_read_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      present && !op_write_r |-> merge_state_r == MERGE_FREE);
  a_no_grant_without_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_bank_grant |-> present);
`endif

endmodule
