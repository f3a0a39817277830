// Committed store buffer. A committed store waits one cycle in an input stage
// and then coalesces into the line that holds its physical line or takes a
// free one. Each line looks up the write-side tag copy, asks the MSHRs for
// ownership when the cache lacks it, and once owned in E or M stays pinned in
// its way while gl_sbuf_drain writes its doublewords. I/O stores skip the lines
// and queue for their WriteNC, and gl_sbuf_amo runs the accesses at the ROB
// head on the drain's ports while the lines are empty.
module gl_sbuf
  import gl_pkg::*;
  import gl_sbuf_pkg::*;
#(
    parameter int LINES = SBUF_LINES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Committed stores from the STQ head
    input logic i_write_valid,
    input sbuf_write_t i_write,
    output logic o_write_ready,

    // Forwarding to the load pipes
    input ls2_t i_ls2[LD_PIPES],
    output fwd_t o_ls3_fwd[LD_PIPES],

    // Drain: line lookup
    output logic o_drain_lookup_valid,
    output line_addr_t o_drain_lookup_line,
    output colour_t o_drain_lookup_colour,
    input logic i_drain_lookup_grant,
    input logic i_drain_lookup_rsp_valid,
    input logic i_drain_lookup_rsp_hit,
    input dc_way_t i_drain_lookup_rsp_way,
    input line_state_e i_drain_lookup_rsp_state,

    // Drain: doubleword read or write
    output logic o_drain_bank_valid,
    output logic o_drain_bank_write,
    output logic o_drain_bank_urgent,
    output dc_set_t o_drain_bank_set,
    output dc_way_t o_drain_bank_way,
    output dc_bank_t o_drain_bank_bank,
    output xlen_t o_drain_bank_wdata,
    input logic i_drain_bank_grant,
    input logic i_drain_bank_wr_ok,
    input logic i_drain_rdata_valid,
    input xlen_t i_drain_rdata,

    // Pinned lines
    output logic [SBUF_LINES-1:0] o_pin_valid,
    output dc_set_t o_pin_set[SBUF_LINES],
    output dc_way_t o_pin_way[SBUF_LINES],

    // Ownership requests
    output logic o_own_valid,
    output line_addr_t o_own_line,
    output colour_t o_own_colour,
    output logic o_own_upgrade,
    output dc_way_t o_own_way,
    output logic o_own_held,
    output logic o_own_atomic,
    output logic o_own_error_taken,
    input logic i_own_ready,
    input mshr_id_t i_own_mshr_id,
    input logic i_own_waits,
    input logic i_own_claimed,
    output logic o_own_claim_live,
    output logic o_own_next_valid,
    output line_addr_t o_own_next_line,
    output colour_t o_own_next_colour,
    output logic o_own_next_upgrade,
    output dc_way_t o_own_next_way,
    input fill_done_t i_fill_done,

    // Lines leaving the cache, tags written by fills
    input line_left_t i_line_left,
    input logic i_tag_write_valid,
    input line_addr_t i_tag_write_line,

    // Value-table updates, of stores entering the lines and of AMO and SC writes
    output vt_update_t o_vt_update,
    output vt_update_t o_vt_update_amo,

    // Accesses at the ROB head
    input head_ld_t i_head_ld,
    input head_st_t i_head_st,
    input rob_id_t i_rob_head,
    input logic i_flush_valid,
    input rob_id_t i_flush_rob_id,
    input logic i_flush_inclusive,
    input logic i_translate,
    output logic o_head_taken,
    output logic o_head_started,
    output rob_id_t o_head_started_rob_id,
    output logic o_head_cmpl_valid,
    output rob_id_t o_head_cmpl_rob_id,
    output logic o_head_cmpl_exc,
    output exc_cause_e o_head_cmpl_cause,
    output xlen_t o_head_cmpl_tval,
    output logic o_head_wb_valid,
    output ptag_t o_head_wb_ptag,
    output rob_id_t o_head_wb_rob_id,
    output xlen_t o_head_wb_data,
    input logic i_head_wb_taken,
    output logic o_head_done_valid,
    output logic o_head_done_atomic,
    output logic [LDQ_IDX_WIDTH-1:0] o_head_done_ldq_idx,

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

    // Snoop hold-off, and head or drain hold
    input logic i_snoop_check_valid,
    input line_addr_t i_snoop_check_line,
    output logic o_resv_hold,
    output line_addr_t o_resv_line,
    output dc_set_t o_resv_set,
    output dc_way_t o_resv_way,
    output logic o_head_hold,
    output line_addr_t o_head_line,

    // Imprecise error on an ownership request
    output logic   o_err_valid,
    output paddr_t o_err_addr,

    output logic o_empty
);

  // A reduced LINES keeps the package-wide vectors and ports. Lines at or
  // above it hold no flops and read as empty.
  localparam int MIN_LINES = 2;
  localparam sbuf_vec_t HELD_MASK = sbuf_vec_t'({LINES{1'b1}});

  // Urgent drain at three quarters full
  localparam int URGENT_LINES = LINES - LINES / 4;
  localparam int AGE_LIMIT = 64;
  localparam int AGE_WIDTH = $clog2(AGE_LIMIT + 2);
  localparam int COUNT_WIDTH = $clog2(SBUF_LINES + 1);
  localparam int SET_LINE_BITS = DC_SET_WIDTH - COLOUR_WIDTH;
  localparam int BYTE_BITS = 8;
  localparam int IO_STORES = 4;
  localparam int IO_COUNT_WIDTH = $clog2(IO_STORES + 1);

  // Lines
  sbuf_vec_t valid_r;
  line_addr_t line_addr_r[SBUF_LINES];
  colour_t colour_r[SBUF_LINES];
  line_mask_t mask_r[SBUF_LINES];
  line_data_t data_r[SBUF_LINES];
  drain_state_e state_r[SBUF_LINES];
  sbuf_vec_t upgrade_r;
  sbuf_vec_t stale_r;
  dc_way_t way_r[SBUF_LINES];
  mshr_id_t mshr_r[SBUF_LINES];
  logic [SBUF_LINES-1:0] waits_r;
  sbuf_vec_t claim_r;
  sbuf_vec_t older_r[SBUF_LINES];
  logic [AGE_WIDTH-1:0] age_r[SBUF_LINES];
  logic ready_r;

  dc_set_t line_set[SBUF_LINES];
  sbuf_vec_t mask_any;

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      line_set[line] = {colour_r[line], line_addr_r[line][SET_LINE_BITS-1:0]};
      mask_any[line] = (mask_r[line] != '0);
    end
  end

  // Input stage
  logic stage_valid_r;
  sbuf_write_t stage_r;
  sbuf_vec_t free_lines;
  logic free_one;
  logic free_two;

  logic [IO_COUNT_WIDTH-1:0] io_count;
  logic io_room_one;
  logic io_room_two;

  // A store is taken while a line and an I/O slot are free for it and for a
  // store still in the stage, whatever kind either one is
  assign free_lines = ~valid_r & HELD_MASK;
  assign free_one = (free_lines != '0);
  assign free_two = ((free_lines & (free_lines - 1'b1)) != '0);
  assign io_room_one = io_count < IO_COUNT_WIDTH'(IO_STORES);
  assign io_room_two = io_count < IO_COUNT_WIDTH'(IO_STORES - 1);
  assign o_write_ready = i_rst_n && ready_r &&
      (stage_valid_r ? (free_two && io_room_two) : (free_one && io_room_one));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      ready_r <= 1'b0;
    end else begin
      stage_valid_r <= i_write_valid && o_write_ready;
      ready_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write_valid && o_write_ready) begin
      stage_r <= i_write;
    end
  end

  // Coalesce or allocate
  line_addr_t stage_line;
  dc_bank_t   stage_dw;
  sbuf_vec_t  stage_match;
  sbuf_vec_t  alloc_onehot;
  sbuf_vec_t  target;
  line_mask_t stage_bytes;
  line_data_t stage_data;

  assign stage_line = stage_r.pa[PA_WIDTH-1:LINE_OFFSET_WIDTH];
  assign stage_dw = stage_r.pa[LINE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH];
  assign stage_bytes = LINE_BYTES'(stage_r.mask) << (stage_dw * DW_BYTES);
  assign stage_data = {LINE_DWS{stage_r.data}};

  logic stage_line_valid;

  assign stage_line_valid = stage_valid_r && !stage_r.io;

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      stage_match[line] = stage_line_valid && valid_r[line] && (line_addr_r[line] == stage_line);
    end
    alloc_onehot = (stage_line_valid && (stage_match == '0)) ? sbuf_lowest(free_lines) : '0;
    target = stage_match | alloc_onehot;
  end

  // Drain bank operations
  logic line_bank_valid;
  logic line_bank_write;
  dc_set_t line_bank_set;
  dc_way_t line_bank_way;
  dc_bank_t line_bank_bank;
  xlen_t line_bank_wdata;
  logic head_bank_valid;
  logic head_rdata_expected;
  logic amo_head_hold;
  line_addr_t amo_head_line;
  logic written_valid;
  sbuf_id_t written_line;
  dc_bank_t written_dw;
  byte_mask_t written_mask;
  logic refused_valid;
  sbuf_id_t refused_line;
  sbuf_vec_t line_ready;
  logic drain_hold;
  sbuf_vec_t drain_hold_onehot;
  line_addr_t drain_hold_line;
  logic hold_snooped_r;
  sbuf_vec_t hold_first;

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      line_ready[line] = valid_r[line] && (state_r[line] == DRAIN_READY);
    end
  end

  gl_sbuf_drain u_drain (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ready(line_ready),
      .i_first(hold_first),
      .i_older(older_r),
      .i_line_mask(mask_r),
      .i_line_data(data_r),
      .i_pin_set(line_set),
      .i_pin_way(way_r),
      .o_drain_bank_valid(line_bank_valid),
      .o_drain_bank_write(line_bank_write),
      .o_drain_bank_set(line_bank_set),
      .o_drain_bank_way(line_bank_way),
      .o_drain_bank_bank(line_bank_bank),
      .o_drain_bank_wdata(line_bank_wdata),
      .i_drain_bank_grant(i_drain_bank_grant && !head_bank_valid),
      .i_drain_bank_wr_ok(i_drain_bank_wr_ok),
      .i_drain_rdata_valid(i_drain_rdata_valid && !head_rdata_expected),
      .i_drain_rdata(i_drain_rdata),
      .o_written_valid(written_valid),
      .o_written_line(written_line),
      .o_written_dw(written_dw),
      .o_written_mask(written_mask),
      .o_refused_valid(refused_valid),
      .o_refused_line(refused_line)
  );

  // Lookup request, held until granted
  sbuf_id_t lookup_line_r;
  logic lookup_present;
  logic lookup_granted;
  sbuf_vec_t lookup_in_state;
  sbuf_vec_t lookup_want;

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      lookup_in_state[line] = valid_r[line] && (state_r[line] == DRAIN_IDLE);
    end
  end

  // The held line looks up ahead of the others
  sbuf_vec_t lookup_held;

  assign lookup_held = lookup_in_state & mask_any & hold_first;
  assign lookup_want = (lookup_held != '0) ? lookup_held : (lookup_in_state & mask_any);
  assign lookup_granted = lookup_present && i_drain_lookup_grant;

  logic lookup_next_valid;
  sbuf_id_t lookup_next_line;

  gl_sbuf_pick u_lookup_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_state(lookup_in_state),
      .i_want(lookup_want),
      .i_older(older_r),
      .i_taken(i_drain_lookup_grant),
      .o_present(lookup_present),
      .o_line(lookup_line_r),
      .o_next_valid(lookup_next_valid),
      .o_next_line(lookup_next_line)
  );

  // Only the ownership port shows its next request
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lookup_next;
  assign unused_lookup_next = ^{lookup_next_valid, lookup_next_line};
  /* verilator lint_on UNUSEDSIGNAL */

  logic head_lookup_valid;
  line_addr_t head_lookup_line;
  colour_t head_lookup_colour;

  assign o_drain_lookup_valid  = lookup_present || head_lookup_valid;
  assign o_drain_lookup_line   = lookup_present ? line_addr_r[lookup_line_r] : head_lookup_line;
  assign o_drain_lookup_colour = lookup_present ? colour_r[lookup_line_r] : head_lookup_colour;

  // Lookups in flight; the response comes two cycles after the grant
  logic [1:0] lookup_pipe_valid_r;
  sbuf_id_t lookup_pipe_line_r[2];
  sbuf_id_t rsp_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_pipe_valid_r <= '0;
    end else begin
      lookup_pipe_valid_r <= {lookup_pipe_valid_r[0], lookup_granted};
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_pipe_line_r[0] <= lookup_line_r;
    lookup_pipe_line_r[1] <= lookup_pipe_line_r[0];
  end

  assign rsp_line = lookup_pipe_line_r[1];

  // Answers to the head engine's lookups are not ours
  logic line_rsp_valid;

  assign line_rsp_valid = i_drain_lookup_rsp_valid && lookup_pipe_valid_r[1];

  // Ownership request, held until accepted or until its line stops waiting
  sbuf_id_t own_line_r;
  logic own_present;
  logic own_next_valid;
  sbuf_id_t own_next_line;
  logic own_accept;
  sbuf_vec_t own_in_state;

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      own_in_state[line] = valid_r[line] && (state_r[line] == DRAIN_OWN);
    end
  end

  assign own_accept = own_present && i_own_ready;

  gl_sbuf_pick u_own_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_state(own_in_state),
      .i_want(own_in_state),
      .i_older(older_r),
      .i_taken(i_own_ready),
      .o_present(own_present),
      .o_line(own_line_r),
      .o_next_valid(own_next_valid),
      .o_next_line(own_next_line)
  );

  assign o_own_next_valid = own_next_valid;
  assign o_own_next_line = line_addr_r[own_next_line];
  assign o_own_next_colour = colour_r[own_next_line];
  assign o_own_next_upgrade = upgrade_r[own_next_line];
  assign o_own_next_way = way_r[own_next_line];

  logic head_own_valid;
  line_addr_t head_own_line;
  colour_t head_own_colour;
  logic head_own_upgrade;
  dc_way_t head_own_way;

  assign o_own_valid = own_present || head_own_valid;
  assign o_own_line = own_present ? line_addr_r[own_line_r] : head_own_line;
  assign o_own_colour = own_present ? colour_r[own_line_r] : head_own_colour;
  assign o_own_upgrade = own_present ? upgrade_r[own_line_r] : head_own_upgrade;
  assign o_own_way = own_present ? way_r[own_line_r] : head_own_way;
  assign o_own_atomic = head_own_valid && !own_present;

  logic head_claim_live;

  assign o_own_claim_live = (claim_r != '0) || head_claim_live;

  // The MSHRs decide a request from a copy they registered in the previous
  // cycle: the request on the port if it was not taken, else the line the pick
  // shows next. We tell them when the port shows that copy. The pick and the
  // head engine both keep an untaken request unchanged, and the line picked
  // next is the one the port shows after a taken request. The head engine
  // announces nothing, so its request is decided from its second cycle.
  logic own_kept_r;
  logic own_line_kept_r;
  logic own_head_kept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_kept_r <= 1'b0;
      own_line_kept_r <= 1'b0;
      own_head_kept_r <= 1'b0;
    end else begin
      own_kept_r <= o_own_valid && !i_own_ready;
      own_line_kept_r <= own_present && !i_own_ready;
      own_head_kept_r <= head_own_valid && !own_present && !i_own_ready;
    end
  end

  assign o_own_held = (own_present && (own_line_kept_r || !own_kept_r)) ||
      (head_own_valid && own_head_kept_r);

  // Cache events per line
  sbuf_vec_t left_line;
  sbuf_vec_t left_pin;
  sbuf_vec_t tag_written;
  sbuf_vec_t fill_hit;

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      left_line[line] = i_line_left.valid && (i_line_left.line == line_addr_r[line]);
      left_pin[line] = i_line_left.valid && (i_line_left.set == line_set[line]) &&
          (i_line_left.way == way_r[line]);
      tag_written[line] = i_tag_write_valid && (i_tag_write_line == line_addr_r[line]);
      fill_hit[line] = i_fill_done.valid && valid_r[line] && (state_r[line] == DRAIN_WAIT) &&
          (mshr_r[line] == i_fill_done.mshr_id);
    end
  end

  // A refused write sends its line back to the lookup a cycle later. The
  // refusal comes late from the cache's line state, and a line state or hold
  // decided from it in the same cycle misses timing. A write that the line
  // tries in the cycle between is checked by the cache like any other.
  sbuf_vec_t refused_r;

  // Bits of the empty lines are left unread at a reduced LINES
  /* verilator lint_off UNUSEDSIGNAL */
  sbuf_vec_t refused_nxt;
  /* verilator lint_on UNUSEDSIGNAL */

  assign refused_nxt = refused_valid ? (SBUF_LINES'(1) << refused_line) : '0;

  // Drain state per line. At a reduced LINES the next state of the empty lines
  // is computed but never stored.
  /* verilator lint_off UNUSEDSIGNAL */
  drain_state_e state_nxt[SBUF_LINES];
  sbuf_vec_t upgrade_nxt;
  sbuf_vec_t stale_nxt;
  sbuf_vec_t valid_nxt;
  sbuf_vec_t claim_nxt;
  /* verilator lint_on UNUSEDSIGNAL */
  sbuf_vec_t discard;
  sbuf_vec_t written_onehot;
  logic rsp_stale;
  logic rsp_owned;

  assign rsp_stale = stale_r[rsp_line] || left_line[rsp_line] || tag_written[rsp_line];
  assign rsp_owned = i_drain_lookup_rsp_hit &&
      ((i_drain_lookup_rsp_state == LINE_E) || (i_drain_lookup_rsp_state == LINE_M));

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      state_nxt[line] = state_r[line];
      upgrade_nxt[line] = upgrade_r[line];
      stale_nxt[line] = stale_r[line] || left_line[line] || tag_written[line];
      discard[line] = 1'b0;
      written_onehot[line] = written_valid && (written_line == SBUF_ID_WIDTH'(line));

      case (state_r[line])
        DRAIN_IDLE: begin
          if (lookup_granted && (lookup_line_r == SBUF_ID_WIDTH'(line))) begin
            state_nxt[line] = DRAIN_LOOKUP;
            stale_nxt[line] = left_line[line] || tag_written[line];
          end
        end
        DRAIN_LOOKUP: begin
          if (line_rsp_valid && (rsp_line == SBUF_ID_WIDTH'(line))) begin
            if (rsp_stale) begin
              state_nxt[line] = DRAIN_IDLE;
            end else if (rsp_owned) begin
              state_nxt[line] = DRAIN_READY;
            end else begin
              state_nxt[line]   = DRAIN_OWN;
              upgrade_nxt[line] = i_drain_lookup_rsp_hit && (i_drain_lookup_rsp_state == LINE_S);
            end
          end
        end
        // A pinned S copy that leaves, or a fill that brings in a line believed
        // absent, makes the lookup stale before the request goes out.
        DRAIN_OWN: begin
          if (own_accept && (own_line_r == SBUF_ID_WIDTH'(line))) begin
            state_nxt[line] = DRAIN_WAIT;
          end else if (upgrade_r[line] ? left_pin[line] : tag_written[line]) begin
            state_nxt[line] = DRAIN_IDLE;
          end
        end
        // An error on a fill that another request allocated is not an ownership error, so the
        // line asks again
        DRAIN_WAIT: begin
          if (fill_hit[line]) begin
            state_nxt[line] = DRAIN_IDLE;
            discard[line]   = i_fill_done.error && !waits_r[line];
          end
        end
        DRAIN_READY: begin
          if (left_pin[line] || refused_r[line]) begin
            state_nxt[line] = DRAIN_IDLE;
          end
        end
        default: state_nxt[line] = DRAIN_IDLE;
      endcase

      // A line with no bytes left leaves unless a store joins it now. That is
      // one cycle after its last write, so a load that read the bank just
      // before the write still finds the bytes here.
      valid_nxt[line] = target[line] || (valid_r[line] && mask_any[line]);
      if (!valid_nxt[line]) begin
        state_nxt[line] = DRAIN_IDLE;
      end
      if (alloc_onehot[line]) begin
        state_nxt[line] = DRAIN_IDLE;
      end

      // A claim on the line lasts until the line is freed
      claim_nxt[line] = claim_r[line];
      if (own_accept && (own_line_r == SBUF_ID_WIDTH'(line))) begin
        claim_nxt[line] = i_own_claimed;
      end
      if (!valid_nxt[line] || alloc_onehot[line]) begin
        claim_nxt[line] = 1'b0;
      end
    end
  end

  // Byte masks: a store joining now wins over a byte cleared now
  line_mask_t mask_nxt[SBUF_LINES];
  line_mask_t cleared [SBUF_LINES];

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      cleared[line] = written_onehot[line] ?
          (LINE_BYTES'(written_mask) << (written_dw * DW_BYTES)) : '0;
      if (discard[line]) begin
        cleared[line] = '1;
      end
      mask_nxt[line] = (mask_r[line] & ~cleared[line]) | (target[line] ? stage_bytes : '0);
      if (alloc_onehot[line]) begin
        mask_nxt[line] = stage_bytes;
      end
    end
  end

  // Allocation order. older_r[i][j] is set when line i came before line j.
  sbuf_vec_t older_nxt[SBUF_LINES];

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      older_nxt[line] = alloc_onehot[line] ? '0 : older_r[line];
      for (int other = 0; other < SBUF_LINES; other++) begin
        if (alloc_onehot[other] && (line != other)) begin
          older_nxt[line][other] = 1'b1;
        end
      end
      older_nxt[line] = older_nxt[line] & HELD_MASK;
    end
  end

  // Age since allocation or the last write
  logic [AGE_WIDTH-1:0] age_nxt[SBUF_LINES];

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      age_nxt[line] = age_r[line];
      if (alloc_onehot[line] || written_onehot[line]) begin
        age_nxt[line] = '0;
      end else if (valid_r[line] && (age_r[line] <= AGE_WIDTH'(AGE_LIMIT))) begin
        age_nxt[line] = age_r[line] + 1'b1;
      end
    end
  end

  // Line flops, held lines only
  for (genvar line = 0; line < SBUF_LINES; line++) begin : g_line
    if (line < LINES) begin : g_held
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          valid_r[line] <= 1'b0;
          upgrade_r[line] <= 1'b0;
          stale_r[line] <= 1'b0;
          refused_r[line] <= 1'b0;
          claim_r[line] <= 1'b0;
          state_r[line] <= DRAIN_IDLE;
          mask_r[line] <= '0;
          older_r[line] <= '0;
          age_r[line] <= '0;
        end else begin
          valid_r[line] <= valid_nxt[line];
          upgrade_r[line] <= upgrade_nxt[line];
          stale_r[line] <= stale_nxt[line];
          refused_r[line] <= refused_nxt[line];
          claim_r[line] <= claim_nxt[line];
          state_r[line] <= state_nxt[line];
          mask_r[line] <= mask_nxt[line];
          older_r[line] <= older_nxt[line];
          age_r[line] <= age_nxt[line];
        end
      end

      // Payload
      always_ff @(posedge i_clk) begin
        if (line_rsp_valid && (rsp_line == SBUF_ID_WIDTH'(line))) begin
          way_r[line] <= i_drain_lookup_rsp_way;
        end
        if (own_accept && (own_line_r == SBUF_ID_WIDTH'(line))) begin
          mshr_r[line]  <= i_own_mshr_id;
          waits_r[line] <= i_own_waits;
        end
        if (alloc_onehot[line]) begin
          line_addr_r[line] <= stage_line;
          colour_r[line] <= stage_r.colour;
        end
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (target[line] && stage_bytes[b]) begin
            data_r[line][b*BYTE_BITS+:BYTE_BITS] <= stage_data[b*BYTE_BITS+:BYTE_BITS];
          end
        end
      end
    end else begin : g_empty
      assign valid_r[line] = 1'b0;
      assign upgrade_r[line] = 1'b0;
      assign stale_r[line] = 1'b0;
      assign refused_r[line] = 1'b0;
      assign claim_r[line] = 1'b0;
      assign state_r[line] = DRAIN_IDLE;
      assign mask_r[line] = '0;
      assign older_r[line] = '0;
      assign age_r[line] = '0;
      assign way_r[line] = '0;
      assign mshr_r[line] = '0;
      assign waits_r[line] = 1'b0;
      assign line_addr_r[line] = '0;
      assign colour_r[line] = '0;
      assign data_r[line] = '0;
    end
  end

  // Drain priority: occupancy or a line without progress for too long
  logic [COUNT_WIDTH-1:0] occupancy;
  sbuf_vec_t overdue;
  logic urgent_r;

  always_comb begin
    occupancy = '0;
    for (int line = 0; line < SBUF_LINES; line++) begin
      occupancy = occupancy + COUNT_WIDTH'(valid_r[line]);
      overdue[line] = valid_r[line] && (age_r[line] > AGE_WIDTH'(AGE_LIMIT));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      urgent_r <= 1'b0;
    end else begin
      urgent_r <= (occupancy >= COUNT_WIDTH'(URGENT_LINES)) || (overdue != '0);
    end
  end

  assign o_drain_bank_urgent = urgent_r || head_bank_valid || (drain_hold && hold_snooped_r);
  assign hold_first = hold_snooped_r ? drain_hold_onehot : '0;

  // Drain hold. It starts with a clean ownership fill or a lookup that finds
  // the line owned, and lasts while the line is on its way to the banks. We
  // look at the bytes left before this cycle's write, which is known too late,
  // so a hold outlasts the last write of its line by one cycle.
  sbuf_vec_t hold_start;
  sbuf_vec_t hold_keep;

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      hold_start[line] = HELD_MASK[line] && ((fill_hit[line] && !i_fill_done.error) ||
          (line_rsp_valid && (rsp_line == SBUF_ID_WIDTH'(line)) && !rsp_stale && rsp_owned));
      hold_keep[line] = HELD_MASK[line] && valid_nxt[line] && !alloc_onehot[line] &&
          !left_line[line] && (state_nxt[line] inside {DRAIN_IDLE, DRAIN_LOOKUP, DRAIN_READY}) &&
          !((state_r[line] != DRAIN_IDLE) && (state_nxt[line] == DRAIN_IDLE));
    end
  end

  gl_sbuf_hold u_hold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(hold_start),
      .i_keep(hold_keep),
      .i_line_addr(line_addr_r),
      .i_snoop_check_valid(i_snoop_check_valid),
      .i_snoop_check_line(i_snoop_check_line),
      .o_hold(drain_hold),
      .o_hold_onehot(drain_hold_onehot),
      .o_hold_line(drain_hold_line)
  );

  // A held line goes ahead of other lines and of loads only once a snoop waits
  // for it, so that a store stream without snoops drains as before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_snooped_r <= 1'b0;
    end else begin
      hold_snooped_r <= drain_hold && i_snoop_check_valid && (i_snoop_check_line == drain_hold_line);
    end
  end

  // Bytes written last cycle, still forwarded this cycle
  logic recent_valid_r;
  sbuf_id_t recent_line_r;
  dc_bank_t recent_dw_r;
  byte_mask_t recent_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_valid_r <= 1'b0;
    end else begin
      recent_valid_r <= written_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    recent_line_r <= written_line;
    recent_dw_r   <= written_dw;
    recent_mask_r <= written_mask;
  end

  // Forwarding
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_fwd
    gl_sbuf_fwd u_fwd (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_line_valid(valid_r),
        .i_line_addr(line_addr_r),
        .i_line_mask(mask_r),
        .i_line_data(data_r),
        .i_recent_valid(recent_valid_r),
        .i_recent_line(recent_line_r),
        .i_recent_dw(recent_dw_r),
        .i_recent_mask(recent_mask_r),
        .i_ls2_valid(i_ls2[p].valid && !i_ls2[p].tlb_miss),
        .i_ls2_line(i_ls2[p].pa[PA_WIDTH-1:LINE_OFFSET_WIDTH]),
        .i_ls2_dw(i_ls2[p].pa[LINE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH]),
        .o_ls3_fwd(o_ls3_fwd[p])
    );
  end

  // Pins. The head engine runs only while every line is empty, so it borrows
  // the pin of line 0.
  logic head_pin_valid;
  dc_set_t head_pin_set;
  dc_way_t head_pin_way;

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      o_pin_valid[line] = valid_r[line] &&
          ((state_r[line] == DRAIN_READY) || ((state_r[line] == DRAIN_OWN) && upgrade_r[line]));
      o_pin_set[line] = line_set[line];
      o_pin_way[line] = way_r[line];
    end
    if (head_pin_valid) begin
      o_pin_valid[0] = 1'b1;
      o_pin_set[0]   = head_pin_set;
      o_pin_way[0]   = head_pin_way;
    end
  end

  // Ownership error
  logic   err_valid_r;
  paddr_t err_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= (discard != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      if (discard[line]) begin
        err_addr_r <= {line_addr_r[line], LINE_OFFSET_WIDTH'(0)};
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err_addr  = err_addr_r;

  // Value table sees every store as it enters the lines
  always_comb begin
    o_vt_update.valid = stage_line_valid;
    o_vt_update.dw = stage_r.pa[PA_WIDTH-1:DW_OFFSET_WIDTH];
    o_vt_update.mask = stage_r.mask;
    o_vt_update.data = stage_r.data;
  end

  // I/O stores, in commit order
  io_store_t io_push;
  io_store_t io_head;
  logic io_head_valid;
  logic io_pop;
  logic io_push_ready;
  logic head_nc_empty;

  assign io_push = '{
          pa: stage_r.pa,
          size: stage_r.size,
          mask: stage_r.mask,
          data: stage_r.data
      };

  gl_fifo #(
      .WIDTH($bits(io_store_t)),
      .DEPTH(IO_STORES)
  ) u_io_stores (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(stage_valid_r && stage_r.io),
      .o_push_ready(io_push_ready),
      .i_push_data(io_push),
      .o_pop_valid(io_head_valid),
      .i_pop_ready(io_pop),
      .o_pop_data(io_head),
      .o_count(io_count)
  );

  // Accesses at the ROB head
  logic lines_empty;
  logic head_bank_write;
  dc_set_t head_bank_set;
  dc_way_t head_bank_way;
  dc_bank_t head_bank_bank;
  xlen_t head_bank_wdata;

  assign lines_empty = !stage_valid_r && (valid_r == '0);

  gl_sbuf_amo u_amo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_head_ld(i_head_ld),
      .i_head_st(i_head_st),
      .i_rob_head(i_rob_head),
      .i_flush_valid(i_flush_valid),
      .i_flush_rob_id(i_flush_rob_id),
      .i_flush_inclusive(i_flush_inclusive),
      .i_translate(i_translate),
      .i_lines_empty(lines_empty),
      .o_lookup_valid(head_lookup_valid),
      .o_lookup_line(head_lookup_line),
      .o_lookup_colour(head_lookup_colour),
      .i_lookup_grant(i_drain_lookup_grant && !lookup_present),
      .i_lookup_rsp_valid(i_drain_lookup_rsp_valid),
      .i_lookup_rsp_hit(i_drain_lookup_rsp_hit),
      .i_lookup_rsp_way(i_drain_lookup_rsp_way),
      .i_lookup_rsp_state(i_drain_lookup_rsp_state),
      .o_own_valid(head_own_valid),
      .o_own_line(head_own_line),
      .o_own_colour(head_own_colour),
      .o_own_upgrade(head_own_upgrade),
      .o_own_way(head_own_way),
      .i_own_ready(i_own_ready && !own_present),
      .i_own_mshr_id(i_own_mshr_id),
      .i_own_waits(i_own_waits),
      .i_own_claimed(i_own_claimed),
      .o_own_claim_live(head_claim_live),
      .i_fill_done(i_fill_done),
      .o_own_error_taken(o_own_error_taken),
      .o_bank_valid(head_bank_valid),
      .o_bank_write(head_bank_write),
      .o_bank_set(head_bank_set),
      .o_bank_way(head_bank_way),
      .o_bank_bank(head_bank_bank),
      .o_bank_wdata(head_bank_wdata),
      .i_bank_grant(i_drain_bank_grant && head_bank_valid),
      .i_bank_wr_ok(i_drain_bank_wr_ok),
      .i_rdata(i_drain_rdata),
      .o_rdata_expected(head_rdata_expected),
      .o_pin_valid(head_pin_valid),
      .o_pin_set(head_pin_set),
      .o_pin_way(head_pin_way),
      .i_line_left(i_line_left),
      .i_tag_write_valid(i_tag_write_valid),
      .i_tag_write_line(i_tag_write_line),
      .i_io_st_valid(io_head_valid),
      .i_io_st(io_head),
      .o_io_st_pop(io_pop),
      .o_nc_valid(o_nc_valid),
      .o_nc_write(o_nc_write),
      .o_nc_addr(o_nc_addr),
      .o_nc_size(o_nc_size),
      .o_nc_wdata(o_nc_wdata),
      .o_nc_wmask(o_nc_wmask),
      .i_nc_ready(i_nc_ready),
      .i_nc_rsp_valid(i_nc_rsp_valid),
      .i_nc_rsp_error(i_nc_rsp_error),
      .i_nc_rsp_data(i_nc_rsp_data),
      .i_snoop_check_valid(i_snoop_check_valid),
      .i_snoop_check_line(i_snoop_check_line),
      .o_resv_hold(o_resv_hold),
      .o_resv_line(o_resv_line),
      .o_resv_set(o_resv_set),
      .o_resv_way(o_resv_way),
      .o_head_hold(amo_head_hold),
      .o_head_line(amo_head_line),
      .o_taken(o_head_taken),
      .o_started(o_head_started),
      .o_started_rob_id(o_head_started_rob_id),
      .o_cmpl_valid(o_head_cmpl_valid),
      .o_cmpl_rob_id(o_head_cmpl_rob_id),
      .o_cmpl_exc(o_head_cmpl_exc),
      .o_cmpl_cause(o_head_cmpl_cause),
      .o_cmpl_tval(o_head_cmpl_tval),
      .o_wb_valid(o_head_wb_valid),
      .o_wb_ptag(o_head_wb_ptag),
      .o_wb_rob_id(o_head_wb_rob_id),
      .o_wb_data(o_head_wb_data),
      .i_wb_taken(i_head_wb_taken),
      .o_done_valid(o_head_done_valid),
      .o_done_atomic(o_head_done_atomic),
      .o_done_ldq_idx(o_head_done_ldq_idx),
      .o_vt_update(o_vt_update_amo),
      .o_nc_empty(head_nc_empty)
  );

  // The drain's bank port carries the head engine's operation while it has one,
  // and the engine goes ahead of loads, because loads can spin behind it
  assign o_drain_bank_valid = head_bank_valid || line_bank_valid;
  assign o_drain_bank_write = head_bank_valid ? head_bank_write : line_bank_write;
  assign o_drain_bank_set = head_bank_valid ? head_bank_set : line_bank_set;
  assign o_drain_bank_way = head_bank_valid ? head_bank_way : line_bank_way;
  assign o_drain_bank_bank = head_bank_valid ? head_bank_bank : line_bank_bank;
  assign o_drain_bank_wdata = head_bank_valid ? head_bank_wdata : line_bank_wdata;

  // The head engine runs only while the lines are empty, so its hold and the
  // drain hold share gl_mshr's head hold port
  assign o_head_hold = amo_head_hold || drain_hold;
  assign o_head_line = drain_hold ? drain_hold_line : amo_head_line;

  assign o_empty = lines_empty && head_nc_empty;

  // Atomics leave the STQ without entering the store buffer
  logic unused_inputs;
  assign unused_inputs = ^{stage_r.atomic, stage_r.amo_op, io_push_ready};

`ifndef SYNTHESIS
  sbuf_id_t drain_hold_idx;
  assign drain_hold_idx = sbuf_encode(drain_hold_onehot);

  a_write_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_valid |-> o_write_ready);
  a_stage_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_line_valid |-> $onehot(target));
  a_io_stage_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r && stage_r.io |-> io_push_ready && (target == '0));
  a_no_atomic_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r |-> stage_r.atomic == ATOMIC_NONE);
  a_lookup_rsp_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(lookup_pipe_valid_r[1] && u_amo.lookup_pipe_r[1]));
  a_lookup_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_lookup_rsp_valid == (lookup_pipe_valid_r[1] || u_amo.lookup_pipe_r[1]));
  a_head_ports_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(head_lookup_valid && lookup_present) && !(head_own_valid && own_present) &&
          !(head_bank_valid && line_bank_valid));
  a_written_needs_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      written_valid |-> i_drain_bank_grant && i_drain_bank_wr_ok && o_drain_bank_write);
  a_pins_on_valid_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pin_valid & ~valid_r & ~SBUF_LINES'(head_pin_valid)) == '0);
  a_holds_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(amo_head_hold && drain_hold));
  a_drain_hold_on_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_hold |-> valid_r[drain_hold_idx] && (line_addr_r[drain_hold_idx] == drain_hold_line) &&
          (state_r[drain_hold_idx] inside {DRAIN_IDLE, DRAIN_LOOKUP, DRAIN_READY}));
  // A held request is the copy the MSHRs registered: the request on the port
  // if it was not taken, else the line shown next
  logic [$bits(line_addr_t)+$bits(colour_t)+$bits(dc_way_t):0] own_copy_r;

  always_ff @(posedge i_clk) begin
    own_copy_r <= (o_own_valid && !i_own_ready) ?
        {o_own_line, o_own_colour, o_own_upgrade, o_own_way} :
        {o_own_next_line, o_own_next_colour, o_own_next_upgrade, o_own_next_way};
  end

  a_own_held_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_own_held |-> own_copy_r == {o_own_line, o_own_colour, o_own_upgrade, o_own_way});
  a_own_line_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_present |-> o_own_held);
  a_head_pin_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_pin_valid |-> valid_r == '0);

  // One claimant at a time, and a claimed line stays valid
  a_claim_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({claim_r, head_claim_live}));
  a_claim_valid_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (claim_r & ~valid_r) == '0);

  // A claimed line gets ownership within the cover bound, which a test with
  // loads under other colours should reach
  localparam int CLAIM_COVER_CYCLES = 256;

  sbuf_vec_t claim_owned;

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      claim_owned[line] = claim_r[line] && (state_r[line] == DRAIN_READY);
    end
  end

  c_claim_owned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      claim_r != '0
  ) ##[1:CLAIM_COVER_CYCLES] (claim_owned != '0));
  for (genvar line = 0; line < SBUF_LINES; line++) begin : g_line_checks
    // Bytes disappear only when written under E or M or discarded on an error
    a_clear_only_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (mask_r[line] & ~mask_nxt[line] & ~cleared[line]) == '0);
    // A refused line goes back to the lookup, and out of the hold, one cycle late
    a_refused_line_leaves :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        refused_valid && (refused_line == SBUF_ID_WIDTH'(line)) |-> ##2
            (state_r[line] != DRAIN_READY) && !drain_hold_onehot[line]);
    a_busy_line_has_bytes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[line] && (state_r[line] inside {DRAIN_LOOKUP, DRAIN_OWN, DRAIN_WAIT}) |->
            mask_any[line]);
    for (genvar other = line + 1; other < SBUF_LINES; other++) begin : g_pair
      a_one_line_per_address :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(valid_r[line] && valid_r[other] && (line_addr_r[line] == line_addr_r[other])));
      a_one_pin_per_way :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(o_pin_valid[line] && o_pin_valid[other] && (o_pin_set[line] == o_pin_set[other]) &&
            (o_pin_way[line] == o_pin_way[other])));
    end
  end
`endif

  if (LINES < MIN_LINES || LINES > SBUF_LINES) begin : g_lines_check
    $fatal(1, "gl_sbuf: LINES must lie between %0d and SBUF_LINES", MIN_LINES);
  end

endmodule
