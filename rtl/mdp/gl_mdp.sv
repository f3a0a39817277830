// Store-set dependence predictor. The SSIT maps a PC hash to a store-set id at
// decode, and the LFST names the STQ slot of each set's last dispatched store,
// so the stores of a set in flight form a chain that its loads wait on. A
// violation from the LDQ puts its store and load into one set, and a flush
// hands a squashed chain's LFST entry back to its youngest survivor.
module gl_mdp
  import gl_pkg::*;
  import gl_mdp_pkg::*;
#(
    parameter int CLEAR_PERIOD = 1 << 20,
    parameter int SSIT_DEPTH = SSIT_ENTRIES,
    parameter int LFST_DEPTH = LFST_ENTRIES,
    parameter int STQ_SLOTS = STQ_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Decode lookup
    input logic [DEC_LOADS-1:0] i_dec_ld_valid,
    input vaddr_t i_dec_ld_pc[DEC_LOADS],
    input logic [DEC_TAG_WIDTH-1:0] i_dec_ld_tag[DEC_LOADS],
    input logic i_dec_st_valid,
    input vaddr_t i_dec_st_pc,
    input logic [DEC_TAG_WIDTH-1:0] i_dec_st_tag,

    // Value prediction gate, two cycles after the lookup
    output logic [DEC_LOADS-1:0] o_ld_block,

    // Dispatch, already qualified by the queues' ready outputs
    input logic [DEC_LOADS-1:0] i_disp_ld_valid,
    input vaddr_t i_disp_ld_pc[DEC_LOADS],
    input logic [DEC_TAG_WIDTH-1:0] i_disp_ld_tag[DEC_LOADS],
    input logic [LDQ_IDX_WIDTH-1:0] i_disp_ldq_idx[DEC_LOADS],
    input logic i_disp_st_valid,
    input logic [DEC_LOADS-1:0] i_disp_st_older,
    input vaddr_t i_disp_st_pc,
    input logic [DEC_TAG_WIDTH-1:0] i_disp_st_tag,
    input logic [STQ_IDX_WIDTH-1:0] i_disp_stq_idx,
    input rob_id_t i_disp_st_rob_id,
    output logic [DEC_LOADS-1:0] o_disp_ld_wait,
    output logic [STQ_IDX_WIDTH-1:0] o_disp_ld_wait_idx[DEC_LOADS],

    // Store address known (translated or faulted)
    input logic i_st_addr_wake_valid,
    input logic [STQ_IDX_WIDTH-1:0] i_st_addr_wake_idx,

    // Set-resolved stores, for the LDQ
    output set_resolve_t o_st_set,

    // Store-load violation found by the LDQ
    input logic i_violation_valid,
    input logic [LDQ_IDX_WIDTH-1:0] i_violation_ldq_idx,
    input logic [STQ_IDX_WIDTH-1:0] i_violation_stq_idx,

    // Flush
    input logic i_flush_valid,
    input rob_id_t i_flush_rob_id,
    input logic i_flush_inclusive,
    input rob_id_t i_rob_head
);

  localparam int CLEAR_WIDTH = $clog2(CLEAR_PERIOD);
  localparam int LOAD_BANKS = 2;
  localparam int LOAD_BANK_DEPTH = LDQ_DEPTH / LOAD_BANKS;
  localparam int LOAD_BANK_ADDR_WIDTH = LDQ_IDX_WIDTH - $clog2(LOAD_BANKS);
  localparam int SSIT_HELD_WIDTH = $clog2(SSIT_DEPTH);
  localparam int LFST_INDEX_WIDTH = $clog2(LFST_DEPTH);
  localparam int STQ_SLOT_WIDTH = $clog2(STQ_SLOTS);

  // SSIT valid bits and the periodic clear
  logic [SSIT_DEPTH-1:0] ssit_valid_r;
  logic [SSIT_DEPTH-1:0] ssit_valid_nxt;
  logic [CLEAR_WIDTH-1:0] clear_count_r;
  logic clear_now;

  // Id rows, a copy per lookup lane and one for training
  logic [SSIT_COPIES-1:0] row_re;
  ssit_row_addr_t row_raddr[SSIT_COPIES];
  ssit_row_t row_rdata[SSIT_COPIES];
  logic row_we;
  ssit_row_addr_t row_waddr;
  ssit_row_t row_wdata;

  // Decode lookups
  logic [LOOKUP_LANES-1:0] lookup_valid;
  vaddr_t lookup_pc[LOOKUP_LANES];
  logic [DEC_TAG_WIDTH-1:0] lookup_tag[LOOKUP_LANES];
  ssit_index_t lookup_index[LOOKUP_LANES];
  logic [LOOKUP_LANES-1:0] read_valid_r;
  logic [LOOKUP_LANES-1:0] read_set_valid_r;
  ssit_column_t read_column_r[LOOKUP_LANES];
  logic [DEC_TAG_WIDTH-1:0] read_tag_r[LOOKUP_LANES];
  store_set_t read_set[LOOKUP_LANES];
  logic [LOOKUP_LANES-1:0] read_row_written_r;
  logic store_row_written_r;
  ssit_row_t written_row_old;
  ssit_row_t read_row[LOOKUP_LANES];
  logic [DEC_LOADS-1:0] gate_valid_r;
  ssid_t gate_ssid_r[DEC_LOADS];

  // Decode-tag table
  store_set_t tag_set_r[DEC_TAGS];

  // LFST
  logic [LFST_DEPTH-1:0] lfst_valid_r;
  logic [STQ_IDX_WIDTH-1:0] lfst_idx_r[LFST_DEPTH];
  rob_id_t lfst_rob_id_r[LFST_DEPTH];
  logic [LFST_DEPTH-1:0] lfst_valid_nxt;
  logic [LFST_DEPTH-1:0] lfst_live;

  // Store chains by STQ slot
  logic [STQ_DEPTH-1:0] pred_valid_r;
  logic [STQ_IDX_WIDTH-1:0] pred_idx_r[STQ_DEPTH];
  logic [STQ_SLOTS-1:0] addressed_r;
  logic [STQ_DEPTH-1:0] resolved_r;
  set_resolve_t st_set;
  store_set_t store_set_r[STQ_DEPTH];
  rob_id_t store_rob_id_r[STQ_DEPTH];
  logic [SSIT_HELD_WIDTH-1:0] store_index_r[STQ_DEPTH];

  // Relink after a flush
  logic [STQ_DEPTH-1:0] slot_squashed;
  logic [STQ_DEPTH-1:0] successor_squashed;
  logic [STQ_DEPTH-1:0] relink_r;
  logic [STQ_DEPTH-1:0] relink_nxt;
  logic [STQ_DEPTH-1:0] relink_ready;
  logic relink_pick;
  logic [STQ_IDX_WIDTH-1:0] relink_idx;
  store_set_t relink_set;
  logic relink_write;
  logic [STQ_DEPTH-1:0] relink_live;

  // Dispatch
  logic disp_st_fire;
  logic [DEC_LOADS-1:0] disp_ld_fire;
  store_set_t disp_st_set;
  store_set_t disp_ld_set[DEC_LOADS];
  ssid_t disp_ssid[LOOKUP_LANES];
  logic [LOOKUP_LANES-1:0] disp_relink_hit;
  logic [STQ_IDX_WIDTH-1:0] disp_relink_idx[LOOKUP_LANES];
  logic [LFST_INDEX_WIDTH-1:0] disp_st_entry;
  logic disp_st_pred_valid;
  logic [STQ_IDX_WIDTH-1:0] disp_st_pred_idx;
  logic disp_st_lfst_write;

  // Training
  train_state_e train_state_r;
  logic train_accept;
  ssit_index_t store_index_read_r;
  ssit_index_t load_index_read_r;
  ssit_index_t train_store_index_r;
  ssit_index_t train_load_index_r;
  ssit_index_t train_store_index;
  logic train_store_valid_r;
  logic train_load_valid_r;
  store_set_t train_dispatch_set_r;
  ssit_row_t train_store_row_r;
  ssit_row_t train_load_row_r;
  ssid_t train_id_r;
  ssid_t train_store_id;
  ssid_t train_load_id;
  ssid_t train_id;
  logic [LFST_INDEX_WIDTH-1:0] alloc_ssid_r;
  logic train_same_row;
  logic set_store_valid;
  logic set_load_valid;
  ssit_index_t valid_read_index;
  logic valid_read;

  // Held entries
  // Below the package sizes we keep the low bits of the PC hash, of every id
  // read from the rows and of every STQ slot that the LFST records. The upper
  // bits are then constant zero, and synthesis drops the state behind them.
  function automatic ssit_index_t held_index(input vaddr_t pc);
    return ssit_index(pc) & ssit_index_t'(SSIT_DEPTH - 1);
  endfunction

  function automatic ssid_t held_id(input ssid_t ssid);
    return ssid & ssid_t'(LFST_DEPTH - 1);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SSIT_HELD_WIDTH-1:0] ssit_entry(input ssit_index_t index);
    return index[SSIT_HELD_WIDTH-1:0];
  endfunction

  function automatic logic [LFST_INDEX_WIDTH-1:0] lfst_entry(input ssid_t ssid);
    return ssid[LFST_INDEX_WIDTH-1:0];
  endfunction

  function automatic logic [STQ_IDX_WIDTH-1:0] held_slot(input logic [STQ_IDX_WIDTH-1:0] slot);
    return STQ_IDX_WIDTH'(slot[STQ_SLOT_WIDTH-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic slot_held(input logic [STQ_IDX_WIDTH-1:0] slot);
    return (STQ_SLOTS == STQ_DEPTH) || (slot < STQ_IDX_WIDTH'(STQ_SLOTS));
  endfunction

  // Answer for a decode tag, from a lookup still in its read stage or the table
  function automatic store_set_t set_for_tag(
      input logic [DEC_TAG_WIDTH-1:0] tag, input logic [LOOKUP_LANES-1:0] lane_valid,
      input logic [DEC_TAG_WIDTH-1:0] lane_tag[LOOKUP_LANES],
      input store_set_t lane_set[LOOKUP_LANES], input store_set_t table_set[DEC_TAGS]);
    store_set_t result;
    result = table_set[tag];
    for (int lane = 0; lane < LOOKUP_LANES; lane++) begin
      if (lane_valid[lane] && (lane_tag[lane] == tag)) begin
        result = lane_set[lane];
      end
    end
    return result;
  endfunction

  // Lookup lanes, the store last
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      lookup_valid[lane] = i_dec_ld_valid[lane];
      lookup_pc[lane] = i_dec_ld_pc[lane];
      lookup_tag[lane] = i_dec_ld_tag[lane];
    end
    lookup_valid[STORE_LANE] = i_dec_st_valid;
    lookup_pc[STORE_LANE] = i_dec_st_pc;
    lookup_tag[STORE_LANE] = i_dec_st_tag;

    for (int lane = 0; lane < LOOKUP_LANES; lane++) begin
      lookup_index[lane] = held_index(lookup_pc[lane]);
      row_re[lane] = lookup_valid[lane];
      row_raddr[lane] = ssit_row(lookup_index[lane]);
    end
  end

  // Id row copies, all written together
  for (genvar copy = 0; copy < SSIT_COPIES; copy++) begin : g_ssit_copy
    gl_ram_1r1w #(
        .DEPTH(SSIT_ROWS),
        .WIDTH(SSIT_ROW_WIDTH)
    ) u_rows (
        .i_clk  (i_clk),
        .i_re   (row_re[copy]),
        .i_raddr(row_raddr[copy]),
        .o_rdata(row_rdata[copy]),
        .i_we   (row_we),
        .i_waddr(row_waddr),
        .i_wdata(row_wdata),
        .i_wmask('1)
    );
  end

  // Read stage
  // The macro returns undefined data for a row written at the same edge, so a
  // lookup that meets a training write takes the row from training's registers,
  // which hold it as it stood before the write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
      gate_valid_r <= '0;
    end else begin
      read_valid_r <= lookup_valid;
      for (int lane = 0; lane < DEC_LOADS; lane++) begin
        gate_valid_r[lane] <= read_valid_r[lane] && read_set_valid_r[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LOOKUP_LANES; lane++) begin
      read_set_valid_r[lane] <= ssit_valid_r[ssit_entry(lookup_index[lane])];
      read_column_r[lane] <= ssit_column(lookup_index[lane]);
      read_tag_r[lane] <= lookup_tag[lane];
      read_row_written_r[lane] <= row_we && (row_waddr == row_raddr[lane]);
    end
    store_row_written_r <= train_state_r == TRAIN_WRITE_STORE;
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      gate_ssid_r[lane] <= read_set[lane].ssid;
    end
  end

  assign written_row_old = store_row_written_r ? train_store_row_r : train_load_row_r;

  always_comb begin
    for (int lane = 0; lane < LOOKUP_LANES; lane++) begin
      read_row[lane] = read_row_written_r[lane] ? written_row_old : row_rdata[lane];
      read_set[lane].valid = read_set_valid_r[lane];
      read_set[lane].ssid = held_id(row_id(read_row[lane], read_column_r[lane]));
    end
  end

  // Decode-tag table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int tag = 0; tag < DEC_TAGS; tag++) begin
        tag_set_r[tag] <= '0;
      end
    end else begin
      for (int lane = 0; lane < LOOKUP_LANES; lane++) begin
        if (read_valid_r[lane]) begin
          tag_set_r[read_tag_r[lane]] <= read_set[lane];
        end
      end
    end
  end

  // Prediction gate
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      o_ld_block[lane] = i_enable && gate_valid_r[lane] &&
          lfst_valid_r[lfst_entry(gate_ssid_r[lane])];
    end
  end

  // Set-resolved state
  // An address that arrives for a store with no predecessor left resolves it
  // in this cycle, and the LDQ sees that at once.
  always_comb begin
    st_set.resolved   = resolved_r;
    st_set.wake_valid = i_st_addr_wake_valid && !pred_valid_r[i_st_addr_wake_idx];
    st_set.wake_idx   = i_st_addr_wake_idx;
  end

  assign o_st_set = st_set;

  // An entry whose store resolves in this cycle is no longer live, because a
  // load told to wait on it could miss the flag once the slot is reused.
  always_comb begin
    for (int entry = 0; entry < LFST_DEPTH; entry++) begin
      lfst_live[entry] = lfst_valid_r[entry] && !set_resolved(st_set, lfst_idx_r[entry]);
    end
  end

  // Dispatch
  // The queues drop a dispatch in the cycle of a flush, and so do we.
  assign disp_st_fire = i_disp_st_valid && !i_flush_valid;
  assign disp_st_set  = set_for_tag(i_disp_st_tag, read_valid_r, read_tag_r, read_set, tag_set_r);

  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      disp_ld_fire[lane] = i_disp_ld_valid[lane] && !i_flush_valid;
      disp_ld_set[lane] =
          set_for_tag(i_disp_ld_tag[lane], read_valid_r, read_tag_r, read_set, tag_set_r);
      disp_ssid[lane] = disp_ld_set[lane].ssid;
    end
    disp_ssid[STORE_LANE] = disp_st_set.ssid;
  end

  // Survivors not yet put back
  // A dispatch whose set has no live entry takes the set's marked survivor,
  // lowest slot first as the relink does, so it still waits for that store.
  always_comb begin
    relink_live = '0;
    for (int slot = 0; slot < STQ_SLOTS; slot++) begin
      relink_live[slot] = relink_ready[slot] && !set_resolved(st_set, STQ_IDX_WIDTH'(slot));
    end

    for (int lane = 0; lane < LOOKUP_LANES; lane++) begin
      disp_relink_hit[lane] = 1'b0;
      disp_relink_idx[lane] = '0;
      for (int slot = STQ_SLOTS - 1; slot >= 0; slot--) begin
        if (relink_live[slot] && (store_set_r[slot].ssid == disp_ssid[lane])) begin
          disp_relink_hit[lane] = 1'b1;
          disp_relink_idx[lane] = STQ_IDX_WIDTH'(slot);
        end
      end
    end
  end

  // Load dependences
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      logic same_group;
      logic [LFST_INDEX_WIDTH-1:0] entry;
      entry = lfst_entry(disp_ssid[lane]);
      same_group = i_disp_st_valid && i_disp_st_older[lane] && disp_st_set.valid &&
          (disp_st_set.ssid == disp_ssid[lane]);
      o_disp_ld_wait[lane] = i_enable && disp_ld_set[lane].valid &&
          (same_group || lfst_live[entry] || disp_relink_hit[lane]);
      o_disp_ld_wait_idx[lane] = same_group ? i_disp_stq_idx :
          lfst_live[entry] ? lfst_idx_r[entry] : disp_relink_idx[lane];
    end
  end

  // Store predecessor
  assign disp_st_entry = lfst_entry(disp_st_set.ssid);
  assign disp_st_pred_valid = disp_st_set.valid &&
      (lfst_live[disp_st_entry] || disp_relink_hit[STORE_LANE]);
  assign disp_st_pred_idx = lfst_live[disp_st_entry] ? lfst_idx_r[disp_st_entry] :
      disp_relink_idx[STORE_LANE];

  // Store chains
  // A predecessor is dropped once it is seen resolved, because its slot may be
  // reused after that. A squashed slot is made resolved and loses its
  // predecessor, so that an idle slot never points into a reused one. Commit
  // needs no term, since a store commits in order and a cycle after its
  // address at the earliest, when it is already set-resolved.
  for (genvar slot = 0; slot < STQ_DEPTH; slot++) begin : g_chain
    if (slot < STQ_SLOTS) begin : g_held
      logic dispatched;
      logic address_known;
      logic pred_done;

      assign dispatched = disp_st_fire && (i_disp_stq_idx == STQ_IDX_WIDTH'(slot));
      assign address_known = addressed_r[slot] ||
          (i_st_addr_wake_valid && (i_st_addr_wake_idx == STQ_IDX_WIDTH'(slot)));
      assign pred_done = !pred_valid_r[slot] || resolved_r[pred_idx_r[slot]];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          pred_valid_r[slot] <= 1'b0;
          addressed_r[slot] <= 1'b0;
          resolved_r[slot] <= 1'b1;
          relink_r[slot] <= 1'b0;
          store_set_r[slot] <= '0;
        end else begin
          relink_r[slot] <= relink_nxt[slot];
          if (dispatched) begin
            pred_valid_r[slot] <= disp_st_pred_valid;
            addressed_r[slot]  <= 1'b0;
            resolved_r[slot]   <= 1'b0;
            store_set_r[slot]  <= disp_st_set;
          end else begin
            pred_valid_r[slot] <= !pred_done && !slot_squashed[slot];
            addressed_r[slot] <= address_known;
            resolved_r[slot] <= resolved_r[slot] || (address_known && pred_done) ||
                slot_squashed[slot];
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (dispatched) begin
          pred_idx_r[slot] <= disp_st_pred_idx;
          store_rob_id_r[slot] <= i_disp_st_rob_id;
          store_index_r[slot] <= ssit_entry(held_index(i_disp_st_pc));
        end
      end

    end else begin : g_empty
      // Slots past STQ_SLOTS keep no chain and read as resolved
      assign pred_valid_r[slot] = 1'b0;
      assign resolved_r[slot] = 1'b1;
      assign relink_r[slot] = 1'b0;
      assign store_set_r[slot] = '0;
      assign pred_idx_r[slot] = '0;
      assign store_rob_id_r[slot] = '0;
      assign store_index_r[slot] = '0;
    end
  end

  // Youngest survivors of squashed chains
  // Only the flush cycle is read, while every squashed slot still holds its
  // predecessor. The slots can be dispatched again from the next cycle.
  always_comb begin
    slot_squashed = '0;
    successor_squashed = '0;
    for (int slot = 0; slot < STQ_SLOTS; slot++) begin
      slot_squashed[slot] = squashed_by(i_flush_valid, i_flush_rob_id, i_flush_inclusive,
                                        i_rob_head, store_rob_id_r[slot]);
      if (slot_squashed[slot] && pred_valid_r[slot]) begin
        successor_squashed[pred_idx_r[slot]] = 1'b1;
      end
    end
  end

  // Relink pick, lowest slot first
  assign relink_ready = relink_r & ~resolved_r;

  always_comb begin
    relink_pick = 1'b0;
    relink_idx  = '0;
    for (int slot = STQ_SLOTS - 1; slot >= 0; slot--) begin
      if (relink_ready[slot]) begin
        relink_pick = 1'b1;
        relink_idx  = STQ_IDX_WIDTH'(slot);
      end
    end

    relink_set = store_set_r[relink_idx];
    relink_write = relink_pick && !i_flush_valid && !set_resolved(st_set, relink_idx) &&
        !lfst_valid_r[lfst_entry(relink_set.ssid)] &&
        !(disp_st_fire && disp_st_set.valid && (disp_st_set.ssid == relink_set.ssid));
  end

  always_comb begin
    relink_nxt = relink_r & ~resolved_r;
    if (i_flush_valid) begin
      relink_nxt = (relink_nxt & ~slot_squashed) |
          (successor_squashed & ~slot_squashed & ~resolved_r);
    end else if (relink_pick) begin
      relink_nxt[relink_idx] = 1'b0;
    end

    if (disp_st_fire) begin
      relink_nxt[i_disp_stq_idx] = 1'b0;
    end
  end

  // LFST clears, relink, then the dispatched store
  assign disp_st_lfst_write = disp_st_fire && disp_st_set.valid && slot_held(i_disp_stq_idx);

  always_comb begin
    for (int entry = 0; entry < LFST_DEPTH; entry++) begin
      lfst_valid_nxt[entry] = lfst_live[entry] && !squashed_by(
          i_flush_valid, i_flush_rob_id, i_flush_inclusive, i_rob_head, lfst_rob_id_r[entry]);
    end
    if (relink_write) begin
      lfst_valid_nxt[lfst_entry(relink_set.ssid)] = 1'b1;
    end
    if (disp_st_lfst_write) begin
      lfst_valid_nxt[disp_st_entry] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfst_valid_r <= '0;
    end else begin
      lfst_valid_r <= lfst_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (relink_write) begin
      lfst_idx_r[lfst_entry(relink_set.ssid)] <= relink_idx;
      lfst_rob_id_r[lfst_entry(relink_set.ssid)] <= store_rob_id_r[relink_idx];
    end
    if (disp_st_lfst_write) begin
      lfst_idx_r[disp_st_entry] <= held_slot(i_disp_stq_idx);
      lfst_rob_id_r[disp_st_entry] <= i_disp_st_rob_id;
    end
  end

  // SSIT index by slot
  // These are flops and not behind the RAM wrapper, because a report can arrive
  // in the cycle that dispatches a new instruction into its slot, and training
  // must read the index from before that write.
  logic [SSIT_HELD_WIDTH-1:0] load_index_r[LOAD_BANKS][LOAD_BANK_DEPTH];
  logic [LOAD_BANKS-1:0] load_bank_we;
  logic [LOAD_BANK_ADDR_WIDTH-1:0] load_bank_waddr[LOAD_BANKS];
  logic [SSIT_HELD_WIDTH-1:0] load_bank_wdata[LOAD_BANKS];

  always_ff @(posedge i_clk) begin
    if (train_accept) begin
      store_index_read_r <= ssit_index_t'(store_index_r[i_violation_stq_idx]);
    end
  end

  // The two load lanes take consecutive slots, so even and odd slots sit in
  // two banks that each see at most one write per cycle.
  always_comb begin
    for (int bank = 0; bank < LOAD_BANKS; bank++) begin
      load_bank_we[bank] = 1'b0;
      load_bank_waddr[bank] = '0;
      load_bank_wdata[bank] = '0;
      for (int lane = 0; lane < DEC_LOADS; lane++) begin
        if (disp_ld_fire[lane] && (i_disp_ldq_idx[lane][0] == 1'(bank))) begin
          load_bank_we[bank] = 1'b1;
          load_bank_waddr[bank] = i_disp_ldq_idx[lane][LDQ_IDX_WIDTH-1:1];
          load_bank_wdata[bank] = ssit_entry(held_index(i_disp_ld_pc[lane]));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < LOAD_BANKS; bank++) begin
      if (load_bank_we[bank]) begin
        load_index_r[bank][load_bank_waddr[bank]] <= load_bank_wdata[bank];
      end
    end
    if (train_accept) begin
      load_index_read_r <= ssit_index_t'(
          load_index_r[i_violation_ldq_idx[0]][i_violation_ldq_idx[LDQ_IDX_WIDTH-1:1]]);
    end
  end

  // Training sequence
  // A violation that arrives while training is in progress is dropped.
  assign train_accept = i_violation_valid && (train_state_r == TRAIN_IDLE) && slot_held(
      i_violation_stq_idx
  );
  assign train_store_index = (train_state_r == TRAIN_READ_STORE) ?
      store_index_read_r : train_store_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      train_state_r <= TRAIN_IDLE;
      alloc_ssid_r  <= '0;
    end else begin
      case (train_state_r)
        TRAIN_IDLE: begin
          if (train_accept) begin
            train_state_r <= TRAIN_READ_STORE;
          end
        end
        TRAIN_READ_STORE: train_state_r <= TRAIN_READ_LOAD;
        TRAIN_READ_LOAD: train_state_r <= TRAIN_WRITE_STORE;
        TRAIN_WRITE_STORE: begin
          train_state_r <= train_same_row ? TRAIN_IDLE : TRAIN_WRITE_LOAD;
          if (!train_store_valid_r && !train_load_valid_r && !train_dispatch_set_r.valid) begin
            alloc_ssid_r <= alloc_ssid_r + 1'b1;
          end
        end
        default: train_state_r <= TRAIN_IDLE;
      endcase
    end
  end

  // Valid-bit reads, store then load
  assign valid_read = (train_state_r == TRAIN_READ_STORE) || (train_state_r == TRAIN_READ_LOAD);
  assign valid_read_index = (train_state_r == TRAIN_READ_STORE) ?
      train_store_index : train_load_index_r;

  always_ff @(posedge i_clk) begin
    if (train_accept) begin
      train_dispatch_set_r <= store_set_r[i_violation_stq_idx];
    end
    if (train_state_r == TRAIN_READ_STORE) begin
      train_store_index_r <= store_index_read_r;
      train_load_index_r  <= load_index_read_r;
      train_store_valid_r <= ssit_valid_r[ssit_entry(valid_read_index)];
    end
    if (train_state_r == TRAIN_READ_LOAD) begin
      train_store_row_r  <= row_rdata[TRAIN_COPY];
      train_load_valid_r <= ssit_valid_r[ssit_entry(valid_read_index)];
    end
    if (train_state_r == TRAIN_WRITE_STORE) begin
      train_load_row_r <= row_rdata[TRAIN_COPY];
      train_id_r <= train_id;
    end
  end

  assign row_re[TRAIN_COPY] = valid_read;
  assign row_raddr[TRAIN_COPY] = ssit_row(valid_read_index);

  // New id
  // Without a set on either side the pair joins the store's dispatch set, which
  // keeps it with the stores already chained in flight across a periodic clear.
  always_comb begin
    train_store_id = held_id(row_id(train_store_row_r, ssit_column(train_store_index_r)));
    train_load_id  = held_id(row_id(row_rdata[TRAIN_COPY], ssit_column(train_load_index_r)));
    train_same_row = ssit_row(train_store_index_r) == ssit_row(train_load_index_r);
    case ({
      train_store_valid_r, train_load_valid_r
    })
      2'b11: train_id = (train_store_id < train_load_id) ? train_store_id : train_load_id;
      2'b10: train_id = train_store_id;
      2'b01: train_id = train_load_id;
      default:
      train_id = train_dispatch_set_r.valid ? train_dispatch_set_r.ssid : ssid_t'(alloc_ssid_r);
    endcase
  end

  // Row writes
  // With both entries in one row, the row read last holds both.
  always_comb begin
    row_we = 1'b0;
    row_waddr = ssit_row(train_store_index_r);
    row_wdata = row_with_id(train_load_row_r, ssit_column(train_load_index_r), train_id_r);
    set_store_valid = 1'b0;
    set_load_valid = 1'b0;
    if (train_state_r == TRAIN_WRITE_STORE) begin
      row_we = 1'b1;
      set_store_valid = 1'b1;
      if (train_same_row) begin
        row_wdata = row_with_id(
          row_with_id(
            row_rdata[TRAIN_COPY], ssit_column(train_load_index_r), train_id
          ),
          ssit_column(
            train_store_index_r
          ),
          train_id
        );
        set_load_valid = 1'b1;
      end else begin
        row_wdata = row_with_id(train_store_row_r, ssit_column(train_store_index_r), train_id);
      end
    end else if (train_state_r == TRAIN_WRITE_LOAD) begin
      row_we = 1'b1;
      row_waddr = ssit_row(train_load_index_r);
      set_load_valid = 1'b1;
    end
  end

  // Periodic clear, a training write in the same cycle stands
  assign clear_now = (clear_count_r == CLEAR_WIDTH'(CLEAR_PERIOD - 1));

  always_comb begin
    ssit_valid_nxt = clear_now ? '0 : ssit_valid_r;
    if (set_store_valid) begin
      ssit_valid_nxt[ssit_entry(train_store_index_r)] = 1'b1;
    end
    if (set_load_valid) begin
      ssit_valid_nxt[ssit_entry(train_load_index_r)] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ssit_valid_r  <= '0;
      clear_count_r <= '0;
    end else begin
      ssit_valid_r  <= ssit_valid_nxt;
      clear_count_r <= clear_now ? '0 : clear_count_r + 1'b1;
    end
  end

  // Size checks
  if (CLEAR_PERIOD < 2) begin : g_bad_period
    $error("gl_mdp: CLEAR_PERIOD must be at least 2");
  end
  if ((SSIT_DEPTH < SSIT_ROW_IDS) || (SSIT_DEPTH > SSIT_ENTRIES) ||
      ((SSIT_DEPTH & (SSIT_DEPTH - 1)) != 0)) begin : g_bad_ssit_depth
    $error("gl_mdp: SSIT_DEPTH must be a power of two from %0d to %0d", SSIT_ROW_IDS, SSIT_ENTRIES);
  end
  if ((STQ_SLOTS < 2) || (STQ_SLOTS > STQ_DEPTH)) begin : g_bad_stq_slots
    $error("gl_mdp: STQ_SLOTS must be from 2 to %0d", STQ_DEPTH);
  end
  if ((LFST_DEPTH < 2) || (LFST_DEPTH > LFST_ENTRIES) ||
      ((LFST_DEPTH & (LFST_DEPTH - 1)) != 0)) begin : g_bad_lfst_depth
    $error("gl_mdp: LFST_DEPTH must be a power of two from 2 to %0d", LFST_ENTRIES);
  end

`ifndef SYNTHESIS
  // Lookups that met a training write
  longint stat_lookups;
  longint stat_written_rows;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_lookups <= 0;
      stat_written_rows <= 0;
    end else begin
      stat_lookups <= stat_lookups + longint'($countones(read_valid_r));
      stat_written_rows <= stat_written_rows + longint'($countones(
          read_valid_r & read_row_written_r
      ));
    end
  end

  final begin
    $display("gl_mdp: lookups %0d that met a training write %0d", stat_lookups, stat_written_rows);
  end

  // Live LFST entries name distinct STQ slots
  logic lfst_slots_distinct;
  always_comb begin
    lfst_slots_distinct = 1'b1;
    for (int a = 0; a < LFST_DEPTH; a++) begin
      for (int b = a + 1; b < LFST_DEPTH; b++) begin
        if (lfst_valid_r[a] && lfst_valid_r[b] && (lfst_idx_r[a] == lfst_idx_r[b])) begin
          lfst_slots_distinct = 1'b0;
        end
      end
    end
  end

  a_lfst_slots_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lfst_slots_distinct);

  // Lookup tags differ
  // An atomic can be looked up on a load lane and the store lane under one tag.
  // Both lanes then read the same entry and write the same answer, so we allow
  // that pair when the PCs are equal.
  logic lookup_tags_clash;
  always_comb begin
    lookup_tags_clash = 1'b0;
    for (int a = 0; a < LOOKUP_LANES; a++) begin
      for (int b = a + 1; b < LOOKUP_LANES; b++) begin
        if (lookup_valid[a] && lookup_valid[b] && (lookup_tag[a] == lookup_tag[b]) &&
            !((b == STORE_LANE) && (lookup_pc[a] == lookup_pc[b]))) begin
          lookup_tags_clash = 1'b1;
        end
      end
    end
  end

  a_lookup_tags_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lookup_tags_clash);
  a_disp_lanes_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_ld_valid[1] |-> i_disp_ld_valid[0]);
  a_disp_load_slots_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &i_disp_ld_valid |-> i_disp_ldq_idx[0][0] != i_disp_ldq_idx[1][0]);
  a_slots_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_disp_st_valid || slot_held(
      i_disp_stq_idx
  )) && (!i_st_addr_wake_valid || slot_held(
      i_st_addr_wake_idx
  )) && (!i_violation_valid || slot_held(
      i_violation_stq_idx
  )));
  a_pred_not_self :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    disp_st_fire && disp_st_pred_valid |-> disp_st_pred_idx != i_disp_stq_idx);

  // At most one marked survivor per set
  logic relink_sets_clash;
  always_comb begin
    relink_sets_clash = 1'b0;
    for (int a = 0; a < STQ_DEPTH; a++) begin
      for (int b = a + 1; b < STQ_DEPTH; b++) begin
        if (relink_live[a] && relink_live[b] && (store_set_r[a].ssid == store_set_r[b].ssid)) begin
          relink_sets_clash = 1'b1;
        end
      end
    end
  end

  a_relink_one_per_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !relink_sets_clash);
  a_wait_only_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_disp_ld_wait != '0 |-> i_enable);
  a_relink_set_by_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (relink_nxt & ~relink_r) != '0 |-> i_flush_valid);
  a_relink_names_store_of_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) relink_write |-> relink_set.valid);
  a_one_write_per_training :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_we |-> (train_state_r == TRAIN_WRITE_STORE) || (train_state_r == TRAIN_WRITE_LOAD));
  a_train_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_re[TRAIN_COPY] |-> !row_we);

  // Shadow of the id rows
  // A lookup of a valid entry must read the id that stood at the start of its
  // cycle, whether or not training wrote its row.
  ssit_row_t shadow_rows_r[SSIT_ROWS];
  ssit_row_t shadow_read_r[LOOKUP_LANES];
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LOOKUP_LANES; lane++) begin
      shadow_read_r[lane] <= shadow_rows_r[row_raddr[lane]];
    end
    if (row_we) begin
      shadow_rows_r[row_waddr] <= row_wdata;
    end
  end

  for (genvar lane = 0; lane < LOOKUP_LANES; lane++) begin : g_lookup_checks
    a_lookup_reads_old_id :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid_r[lane] && read_set_valid_r[lane] |->
      read_set[lane].ssid == row_id(
        shadow_read_r[lane], read_column_r[lane]
    ));
  end

  a_training_runs_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    train_accept |=> (train_state_r == TRAIN_READ_STORE) ##1 (train_state_r == TRAIN_READ_LOAD)
    ##1 (train_state_r == TRAIN_WRITE_STORE));
`endif

endmodule
