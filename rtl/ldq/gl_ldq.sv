// Load queue: loads in program order between a head and a tail pointer. Each
// entry follows its load from dispatch through the load pipe, parks with one
// wait reason when LS3 cannot finish it, and is replayed by the queue until it
// completes. LS3 checks a used prediction against the data, and the ordering
// checks ask the core for a flush when a load took its data too early.
module gl_ldq
  import gl_pkg::*;
  import gl_ldq_pkg::*;
  import gl_at_pkg::*;
#(
    parameter int ENTRIES = LDQ_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch, two per cycle in program order
    output logic o_disp_ready,
    output logic [LDQ_IDX_WIDTH-1:0] o_disp_idx[DEC_LOADS],
    input logic [DEC_LOADS-1:0] i_disp_valid,
    input ld_disp_t i_disp[DEC_LOADS],
    input stq_ptr_t i_disp_stq_ptr[DEC_LOADS],

    // Store-set dependence of each dispatched load
    input logic [DEC_LOADS-1:0] i_disp_st_wait,
    input logic [STQ_IDX_WIDTH-1:0] i_disp_st_wait_idx[DEC_LOADS],

    // Load pipes
    input logic [LD_PIPES-1:0] i_ls0_valid,
    input logic [LD_PIPES-1:0] i_ls0_prefetch,
    input logic [LDQ_IDX_WIDTH-1:0] i_ls0_ldq_idx[LD_PIPES],
    output stq_ptr_t o_ls1_stq_ptr[LD_PIPES],
    input ls2_t i_ls2[LD_PIPES],
    input logic [XLEN-VA_WIDTH-1:0] i_ls2_va_high[LD_PIPES],
    input dc_ls3_t i_dc_ls3[LD_PIPES],
    input stq_fwd_t i_stq_fwd[LD_PIPES],
    input fwd_t i_sbuf_fwd[LD_PIPES],
    output miss_req_t o_ls3_miss[LD_PIPES],
    input logic [LD_PIPES-1:0] i_miss_rsp_valid,
    input miss_rsp_t i_miss_rsp[LD_PIPES],

    // Replays
    output logic [LD_PIPES-1:0] o_replay_valid,
    input logic [LD_PIPES-1:0] i_replay_ready,
    output logic [LDQ_IDX_WIDTH-1:0] o_replay_ldq_idx[LD_PIPES],
    output vaddr_t o_replay_va[LD_PIPES],
    output mem_size_e o_replay_size[LD_PIPES],
    output logic [LD_PIPES-1:0] o_replay_from_fill,

    // Fill beat of the next cycle, from the MSHRs
    input logic i_fill_next_valid,
    input mshr_id_t i_fill_next_mshr_id,
    input logic i_fill_next_beat,
    input logic i_fill_next_last,
    input logic i_fill_next_no_data,

    // Wake events
    input fill_done_t i_fill_done,
    input logic i_miss_wake,
    input logic i_tlb_wake,
    input logic i_st_data_wake_valid,
    input logic [STQ_IDX_WIDTH-1:0] i_st_data_wake_idx,
    input gl_mdp_pkg::set_resolve_t i_st_set,

    // Writeback and completion
    output logic [LD_PIPES-1:0] o_wakeup_valid,
    output ptag_t o_wakeup_ptag[LD_PIPES],
    output logic [LD_PIPES-1:0] o_wb_valid,
    output logic [LD_PIPES-1:0] o_wb_cancel,
    output ptag_t o_wb_ptag[LD_PIPES],
    output rob_id_t o_wb_rob_id[LD_PIPES],
    output xlen_t o_wb_data[LD_PIPES],
    output logic [LD_PIPES-1:0] o_cmpl_valid,
    output rob_id_t o_cmpl_rob_id[LD_PIPES],
    output logic [LD_PIPES-1:0] o_cmpl_exc,
    output exc_cause_e o_cmpl_cause[LD_PIPES],
    output xlen_t o_cmpl_tval[LD_PIPES],
    output logic [LD_PIPES-1:0] o_cmpl_flush_younger,

    // Ordering
    input st_search_t i_st_search,
    input line_left_t i_line_left,
    output logic o_flush_req_valid,
    output rob_id_t o_flush_req_rob_id,

    // Ordering events for store-set training and the counters
    input logic i_line_leave_pending,
    output logic o_violation_valid,
    output logic [LDQ_IDX_WIDTH-1:0] o_violation_ldq_idx,
    output logic [STQ_IDX_WIDTH-1:0] o_violation_stq_idx,
    output logic o_exposed_flush,

    // Flush and commit
    input logic i_flush_valid,
    input rob_id_t i_flush_rob_id,
    input logic i_flush_inclusive,
    input rob_id_t i_rob_head,
    input logic [LD_PIPES-1:0] i_commit_valid,

    // Accesses at the ROB head
    output gl_sbuf_pkg::head_ld_t o_head,
    input logic i_head_done_valid,
    input logic [LDQ_IDX_WIDTH-1:0] i_head_done_idx,
    output logic [LD_PIPES-1:0] o_wb_slot_busy,

    // Predictor keys, training and value-table fill
    input at_lookup_info_t i_disp_at[DEC_LOADS],
    output logic [LDQ_DEPTH-1:0] o_at_key_valid,
    output pc_key_t o_at_key[LDQ_DEPTH],
    output logic [LDQ_DEPTH-1:0] o_at_key_hold,
    output at_train_t o_at_train[LD_PIPES],
    output logic o_vt_fill_offered,
    output vt_fill_t o_vt_fill,

    output logic o_empty
);

  localparam int ENTRY_IDX_WIDTH = $clog2(ENTRIES);
  localparam int PTR_WIDTH = ENTRY_IDX_WIDTH + 1;
  localparam logic [LDQ_DEPTH-1:0] HELD = held_entries(ENTRIES);

  // Smallest size, two dispatch groups
  localparam int MIN_ENTRIES = 2 * DEC_LOADS;

  // Queue pointers, with the wrap bit above the slot
  logic [PTR_WIDTH-1:0] head_r;
  logic [PTR_WIDTH-1:0] tail_r;
  logic [PTR_WIDTH-1:0] head_nxt;
  logic [PTR_WIDTH-1:0] tail_nxt;
  logic [PTR_WIDTH-1:0] count_nxt;
  ldq_idx_t head_idx;
  logic disp_ready_r;
  logic [DEC_LOADS-1:0] disp_fire;
  ldq_idx_t disp_slot[DEC_LOADS];
  ldq_idx_t commit_slot[LD_PIPES];
  logic [PTR_WIDTH-1:0] disp_count;
  logic [PTR_WIDTH-1:0] commit_count;

  // Entries
  logic [LDQ_DEPTH-1:0] valid_r;
  logic [LDQ_DEPTH-1:0] valid_nxt;
  logic [LDQ_DEPTH-1:0] exec_r;
  logic [LDQ_DEPTH-1:0] exec_nxt;
  stq_ptr_t stq_ptr_r[LDQ_DEPTH];
  stq_ptr_t stq_ptr_nxt[LDQ_DEPTH];
  vaddr_t va_r[LDQ_DEPTH];
  vaddr_t va_nxt[LDQ_DEPTH];
  dw_addr_t dw_r[LDQ_DEPTH];
  dw_addr_t dw_nxt[LDQ_DEPTH];

  logic [LDQ_DEPTH-1:0] squash;
  logic [LDQ_DEPTH-1:0] commit_free;
  logic [LDQ_DEPTH-1:0] performed;
  logic [LDQ_DEPTH-1:0] leave;
  ldq_pick_t first_squashed;
  byte_mask_t entry_mask[LDQ_DEPTH];
  mem_size_e entry_size[LDQ_DEPTH];
  rob_id_t entry_rob_id[LDQ_DEPTH];
  wait_reason_e wait_reason[LDQ_DEPTH];
  logic [LDQ_DEPTH-1:0] wait_fault;

  // Store-set dependences
  logic [LDQ_DEPTH-1:0] st_wait_r;
  logic [LDQ_DEPTH-1:0] st_wait_nxt;
  logic [LDQ_DEPTH-1:0] st_resolved;

  // Pipe ops
  logic [LD_PIPES-1:0] ls0_take;
  ldq_op_t ls1_nxt[LD_PIPES];
  ldq_op_t ls1_r[LD_PIPES];
  ldq_op_t ls2_r[LD_PIPES];
  ptag_t ls1_ptag_r[LD_PIPES];
  logic [LD_PIPES-1:0] ls2_killed;
  logic [LD_PIPES-1:0] ls2_live;
  logic [LD_PIPES-1:0] ls2_translated;
  logic [LD_PIPES-1:0] ls2_stale;
  logic [LD_PIPES-1:0] ls2_st_wait;
  dw_addr_t ls2_dw[LD_PIPES];
  byte_mask_t ls2_mask[LD_PIPES];
  stq_ptr_t ls2_stq_ptr[LD_PIPES];

  // LS3 results
  logic [LD_PIPES-1:0] ls3_live;
  ldq_idx_t ls3_idx[LD_PIPES];
  vaddr_t ls3_va[LD_PIPES];
  dw_addr_t ls3_dw[LD_PIPES];
  logic [LD_PIPES-1:0] ls3_done;
  logic [LD_PIPES-1:0] ls3_exec;
  logic [LD_PIPES-1:0] ls3_park;
  wait_reason_e ls3_park_reason[LD_PIPES];
  wait_id_t ls3_park_id[LD_PIPES];
  logic [LD_PIPES-1:0] ls3_miss_live;
  logic line_prev_valid;
  line_addr_t line_prev_line;

  // LS4 results
  logic [LD_PIPES-1:0] ls4_park;
  ldq_idx_t ls4_idx[LD_PIPES];
  wait_reason_e ls4_park_reason[LD_PIPES];
  wait_id_t ls4_park_id[LD_PIPES];

  // Predictor fields
  logic [LDQ_DEPTH-1:0] pred_wrong_r;
  logic [LDQ_DEPTH-1:0] pred_wrong_nxt;
  logic [LDQ_DEPTH-1:0] from_stq_r;
  logic [LDQ_DEPTH-1:0] from_stq_nxt;
  logic [LD_PIPES-1:0] ls2_demand_fill;
  logic [LD_PIPES-1:0] ls3_from_stq;
  logic [LD_PIPES-1:0] ls3_vt_fill_offered;
  vt_fill_t ls3_vt_fill[LD_PIPES];

  // Entry fields written only by index, which synthesis maps as memories with
  // binary read trees. They have one word per held slot and are read by slot
  // or through the views below.
  entry_state_e state_r[ENTRIES];
  ldq_info_t info_r[ENTRIES];
  logic [STQ_IDX_WIDTH-1:0] st_wait_idx_r[ENTRIES];
  at_index_t at_index_r[ENTRIES];
  at_tag_t at_tag_r[ENTRIES];
  at_lookup_info_t at_info_r[ENTRIES];
  entry_state_e entry_state[LDQ_DEPTH];
  logic head_done;

  // Array slot of an index. The bits above it are zero for every held slot.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ENTRY_IDX_WIDTH-1:0] held_slot(input ldq_idx_t idx);
    return idx[ENTRY_IDX_WIDTH-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Flush squash of younger entries
  always_comb begin
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      squash[i] = valid_r[i] &&
          flush_hits(i_flush_valid, i_flush_rob_id, i_flush_inclusive, i_rob_head, entry_rob_id[i]);
    end
  end

  assign head_idx = ldq_idx_t'(head_r[ENTRY_IDX_WIDTH-1:0]);
  assign first_squashed = pick_oldest(squash, head_idx);

  // Dispatch and commit slots, counted on the ring of held entries
  always_comb begin
    for (int k = 0; k < DEC_LOADS; k++) begin
      logic [ENTRY_IDX_WIDTH-1:0] slot;
      slot = tail_r[ENTRY_IDX_WIDTH-1:0] + ENTRY_IDX_WIDTH'(k);
      disp_fire[k] = i_disp_valid[k] && disp_ready_r && !i_flush_valid;
      disp_slot[k] = ldq_idx_t'(slot);
    end
    for (int k = 0; k < LD_PIPES; k++) begin
      logic [ENTRY_IDX_WIDTH-1:0] slot;
      slot = head_r[ENTRY_IDX_WIDTH-1:0] + ENTRY_IDX_WIDTH'(k);
      commit_slot[k] = ldq_idx_t'(slot);
    end
  end

  // Gated with the reset so that no dispatch is taken in the first reset cycle
  assign o_disp_ready = disp_ready_r && i_rst_n;
  assign o_disp_idx   = disp_slot;

  always_comb begin
    commit_free = '0;
    for (int k = 0; k < LD_PIPES; k++) begin
      if (i_commit_valid[k]) begin
        commit_free[commit_slot[k]] = 1'b1;
      end
    end
  end

  // Pointers, the tail moved back by a flush
  always_comb begin
    disp_count   = '0;
    commit_count = '0;
    for (int k = 0; k < DEC_LOADS; k++) begin
      disp_count = disp_count + PTR_WIDTH'(disp_fire[k]);
    end
    for (int k = 0; k < LD_PIPES; k++) begin
      commit_count = commit_count + PTR_WIDTH'(i_commit_valid[k]);
    end
    head_nxt = head_r + commit_count;
    if (first_squashed.found) begin
      tail_nxt[ENTRY_IDX_WIDTH-1:0] = first_squashed.idx[ENTRY_IDX_WIDTH-1:0];
      tail_nxt[ENTRY_IDX_WIDTH] = (first_squashed.idx >= head_idx) ?
          head_r[ENTRY_IDX_WIDTH] : !head_r[ENTRY_IDX_WIDTH];
    end else begin
      tail_nxt = tail_r + disp_count;
    end
    count_nxt = tail_nxt - head_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      disp_ready_r <= 1'b0;
    end else begin
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      disp_ready_r <= count_nxt <= PTR_WIDTH'(ENTRIES - DEC_LOADS);
    end
  end

  assign o_empty = (head_r == tail_r);

  // LS0: an op starts for a waiting or parked entry
  always_comb begin
    leave = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      ldq_idx_t idx;
      idx = i_ls0_ldq_idx[p];
      ls0_take[p] = i_ls0_valid[p] && !i_ls0_prefetch[p] && valid_r[idx] && !squash[idx] &&
          ((state_r[held_slot(idx)] == ENTRY_ISSUE) || (state_r[held_slot(idx)] == ENTRY_PARKED));
      ls1_nxt[p].valid = ls0_take[p];
      ls1_nxt[p].killed = 1'b0;
      ls1_nxt[p].woke = ls0_take[p] && info_r[held_slot(idx)].has_dest && !wait_fault[idx] &&
          (info_r[held_slot(idx)].atomic == ATOMIC_NONE);
      ls1_nxt[p].fault = wait_fault[idx];
      ls1_nxt[p].idx = idx;
      ls1_nxt[p].stq_ptr = stq_ptr_r[idx];
      if (ls0_take[p]) begin
        leave[idx] = 1'b1;
      end
    end
    if (head_done) begin
      leave[i_head_done_idx] = 1'b1;
    end
  end

  // LS1 and LS2 stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < LD_PIPES; p++) begin
        ls1_r[p] <= '0;
        ls2_r[p] <= '0;
      end
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        ls1_r[p] <= ls1_nxt[p];
        ls2_r[p] <= ls1_r[p];
        ls2_r[p].killed <= ls1_r[p].killed || squash[ls1_r[p].idx];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ls1_ptag_r[p] <= info_r[held_slot(i_ls0_ldq_idx[p])].ptag;
    end
  end

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      o_ls1_stq_ptr[p] = ls1_r[p].stq_ptr;
      o_wakeup_valid[p] = ls1_r[p].valid && ls1_r[p].woke;
      o_wakeup_ptag[p] = ls1_ptag_r[p];
      ls2_killed[p] = ls2_r[p].killed || squash[ls2_r[p].idx];
      ls2_live[p] = ls2_r[p].valid && !ls2_killed[p];
      ls2_translated[p] = ls2_live[p] && !i_ls2[p].tlb_miss && !i_ls2[p].exc;
      ls2_dw[p] = i_ls2[p].pa[PA_WIDTH-1:DW_OFFSET_WIDTH];
      ls2_mask[p] = size_mask(i_ls2[p].size, i_ls2[p].va[DW_OFFSET_WIDTH-1:0]);
      ls2_stq_ptr[p] = ls2_r[p].stq_ptr;
      ls2_st_wait[p] = st_wait_r[ls2_r[p].idx];
    end
  end

  // LS3 per pipe
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_ls3
    gl_ldq_ls3 u_ls3 (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_ls2_valid(ls2_r[p].valid),
        .i_ls2_killed(ls2_killed[p]),
        .i_ls2_woke(ls2_r[p].woke),
        .i_ls2_fault(ls2_r[p].fault),
        .i_ls2_stale(ls2_stale[p]),
        .i_ls2_idx(ls2_r[p].idx),
        .i_ls2(i_ls2[p]),
        .i_ls2_va_high(i_ls2_va_high[p]),
        .i_ls2_info(info_r[held_slot(ls2_r[p].idx)]),
        .i_ls2_st_wait(ls2_st_wait[p]),
        .i_ls2_st_wait_idx(st_wait_idx_r[held_slot(ls2_r[p].idx)]),
        .i_ls2_demand_fill(ls2_demand_fill[p]),
        .i_dc(i_dc_ls3[p]),
        .i_stq_fwd(i_stq_fwd[p]),
        .i_sbuf_fwd(i_sbuf_fwd[p]),
        .o_miss(o_ls3_miss[p]),
        .i_line_prev_valid(line_prev_valid),
        .i_line_prev_line(line_prev_line),
        .i_flush_valid(i_flush_valid),
        .i_flush_rob_id(i_flush_rob_id),
        .i_flush_inclusive(i_flush_inclusive),
        .i_rob_head(i_rob_head),
        .o_wb_valid(o_wb_valid[p]),
        .o_wb_cancel(o_wb_cancel[p]),
        .o_wb_ptag(o_wb_ptag[p]),
        .o_wb_rob_id(o_wb_rob_id[p]),
        .o_wb_data(o_wb_data[p]),
        .o_cmpl_valid(o_cmpl_valid[p]),
        .o_cmpl_rob_id(o_cmpl_rob_id[p]),
        .o_cmpl_exc(o_cmpl_exc[p]),
        .o_cmpl_cause(o_cmpl_cause[p]),
        .o_cmpl_tval(o_cmpl_tval[p]),
        .o_cmpl_flush_younger(o_cmpl_flush_younger[p]),
        .o_from_stq(ls3_from_stq[p]),
        .o_vt_fill_offered(ls3_vt_fill_offered[p]),
        .o_vt_fill(ls3_vt_fill[p]),
        .o_live(ls3_live[p]),
        .o_idx(ls3_idx[p]),
        .o_va(ls3_va[p]),
        .o_dw(ls3_dw[p]),
        .o_done(ls3_done[p]),
        .o_exec(ls3_exec[p]),
        .o_park(ls3_park[p]),
        .o_park_reason(ls3_park_reason[p]),
        .o_park_id(ls3_park_id[p]),
        .o_miss_live(ls3_miss_live[p])
    );
  end

  // LS4: misses park with the allocator's outcome
  gl_ldq_ls4 u_ls4 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ls3_miss_live(ls3_miss_live),
      .i_ls3_idx(ls3_idx),
      .i_miss_rsp_valid(i_miss_rsp_valid),
      .i_miss_rsp(i_miss_rsp),
      .i_squash(squash),
      .o_park(ls4_park),
      .o_park_idx(ls4_idx),
      .o_park_reason(ls4_park_reason),
      .o_park_id(ls4_park_id)
  );

  // Parks of both stages into the replay state
  logic [PARK_PORTS-1:0] park_valid;
  ldq_idx_t park_idx[PARK_PORTS];
  wait_reason_e park_reason[PARK_PORTS];
  wait_id_t park_id[PARK_PORTS];

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      park_valid[p] = ls3_park[p];
      park_idx[p] = ls3_idx[p];
      park_reason[p] = ls3_park_reason[p];
      park_id[p] = ls3_park_id[p];
      park_valid[LD_PIPES+p] = ls4_park[p];
      park_idx[LD_PIPES+p] = ls4_idx[p];
      park_reason[LD_PIPES+p] = ls4_park_reason[p];
      park_id[LD_PIPES+p] = ls4_park_id[p];
    end
  end

  // Entry state. The head port names the head slot, and a slot from ENTRIES up
  // is ignored so that it cannot alias a held one.
  assign head_done = i_head_done_valid && HELD[i_head_done_idx];

  always_comb begin
    valid_nxt = valid_r;
    exec_nxt  = exec_r;
    for (int k = 0; k < DEC_LOADS; k++) begin
      if (disp_fire[k]) begin
        valid_nxt[disp_slot[k]] = 1'b1;
        exec_nxt[disp_slot[k]]  = 1'b0;
      end
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ls3_done[p]) begin
        exec_nxt[ls3_idx[p]] = ls3_exec[p];
      end
    end
    if (head_done) begin
      exec_nxt[i_head_done_idx] = 1'b0;
    end
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      if (squash[i] || commit_free[i]) begin
        valid_nxt[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        state_r[i] <= ENTRY_ISSUE;
      end
    end else begin
      for (int k = 0; k < DEC_LOADS; k++) begin
        if (disp_fire[k]) begin
          state_r[held_slot(disp_slot[k])] <= ENTRY_ISSUE;
        end
      end
      for (int p = 0; p < LD_PIPES; p++) begin
        if (ls0_take[p]) begin
          state_r[held_slot(i_ls0_ldq_idx[p])] <= ENTRY_PIPE;
        end
        if (ls3_done[p]) begin
          state_r[held_slot(ls3_idx[p])] <= ENTRY_DONE;
        end
        if (ls3_park[p]) begin
          state_r[held_slot(ls3_idx[p])] <= ENTRY_PARKED;
        end
        if (ls4_park[p]) begin
          state_r[held_slot(ls4_idx[p])] <= ENTRY_PARKED;
        end
      end
      if (head_done) begin
        state_r[held_slot(i_head_done_idx)] <= ENTRY_DONE;
      end
    end
  end

  // Store-set dependences, set at dispatch and cleared when the named store is
  // set-resolved. Atomics wait at the ROB head instead.
  always_comb begin
    st_wait_nxt = st_wait_r;
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      if (st_resolved[i]) begin
        st_wait_nxt[i] = 1'b0;
      end
    end
    for (int k = 0; k < DEC_LOADS; k++) begin
      if (disp_fire[k]) begin
        st_wait_nxt[disp_slot[k]] = i_disp_st_wait[k] && (i_disp[k].atomic == ATOMIC_NONE);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DEC_LOADS; k++) begin
      if (disp_fire[k]) begin
        st_wait_idx_r[held_slot(disp_slot[k])] <= i_disp_st_wait_idx[k];
      end
    end
  end

  // Entry payload
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DEC_LOADS; k++) begin
      if (disp_fire[k]) begin
        info_r[held_slot(disp_slot[k])].rob_id <= i_disp[k].rob_id;
        info_r[held_slot(disp_slot[k])].has_dest <= i_disp[k].has_dest;
        info_r[held_slot(disp_slot[k])].ptag <= i_disp[k].ptag;
        info_r[held_slot(disp_slot[k])].size <= i_disp[k].size;
        info_r[held_slot(disp_slot[k])].is_signed <= i_disp[k].is_signed;
        info_r[held_slot(disp_slot[k])].atomic <= i_disp[k].atomic;
        info_r[held_slot(disp_slot[k])].pred_used <= i_disp[k].pred_used;
        info_r[held_slot(disp_slot[k])].pred_value <= i_disp[k].pred_value;
      end
    end
  end

  always_comb begin
    stq_ptr_nxt = stq_ptr_r;
    va_nxt = va_r;
    dw_nxt = dw_r;
    for (int k = 0; k < DEC_LOADS; k++) begin
      if (disp_fire[k]) begin
        stq_ptr_nxt[disp_slot[k]] = i_disp_stq_ptr[k];
      end
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ls3_live[p]) begin
        va_nxt[ls3_idx[p]] = ls3_va[p];
      end
      if (ls3_done[p] || (ls3_park[p] && (ls3_park_reason[p] == WAIT_HEAD))) begin
        dw_nxt[ls3_idx[p]] = ls3_dw[p];
      end
    end
  end

  // Predictor fields, taken at dispatch and from LS3
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DEC_LOADS; k++) begin
      if (disp_fire[k]) begin
        at_index_r[held_slot(disp_slot[k])] <= at_index(i_disp[k].pc);
        at_tag_r[held_slot(disp_slot[k])]   <= at_tag(i_disp[k].pc);
        at_info_r[held_slot(disp_slot[k])]  <= i_disp_at[k];
      end
    end
  end

  always_comb begin
    pred_wrong_nxt = pred_wrong_r;
    from_stq_nxt   = from_stq_r;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (ls3_done[p]) begin
        pred_wrong_nxt[ls3_idx[p]] = o_cmpl_flush_younger[p];
        from_stq_nxt[ls3_idx[p]]   = ls3_from_stq[p];
      end
    end
  end

  // Entry flops. Slots from ENTRIES up hold nothing and read as empty, so a
  // reduced size keeps the ports and the package types.
  for (genvar i = 0; i < LDQ_DEPTH; i++) begin : g_entry
    if (i < ENTRIES) begin : g_held
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          valid_r[i] <= 1'b0;
          exec_r[i] <= 1'b0;
          st_wait_r[i] <= 1'b0;
        end else begin
          valid_r[i] <= valid_nxt[i];
          exec_r[i] <= exec_nxt[i];
          st_wait_r[i] <= st_wait_nxt[i];
        end
      end

      always_ff @(posedge i_clk) begin
        stq_ptr_r[i] <= stq_ptr_nxt[i];
        va_r[i] <= va_nxt[i];
        dw_r[i] <= dw_nxt[i];
        pred_wrong_r[i] <= pred_wrong_nxt[i];
        from_stq_r[i] <= from_stq_nxt[i];
      end
    end else begin : g_empty
      assign valid_r[i] = 1'b0;
      assign exec_r[i] = 1'b0;
      assign st_wait_r[i] = 1'b0;
      assign stq_ptr_r[i] = '0;
      assign va_r[i] = '0;
      assign dw_r[i] = '0;
      assign pred_wrong_r[i] = 1'b0;
      assign from_stq_r[i] = 1'b0;

      // Next state of a slot without flops goes nowhere
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_next;
      assign unused_next = ^{valid_nxt[i], exec_nxt[i], st_wait_nxt[i], pred_wrong_nxt[i],
                             from_stq_nxt[i]};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  end

  // Entry views for the scheduler and the ordering checks. A predicted load
  // reaches ENTRY_DONE only in the LS3 cycle that checks its value, so it
  // counts as not performed until its prediction is verified.
  for (genvar i = 0; i < LDQ_DEPTH; i++) begin : g_view
    if (i < ENTRIES) begin : g_held
      assign entry_state[i] = state_r[i];
      assign entry_size[i] = info_r[i].size;
      assign entry_rob_id[i] = info_r[i].rob_id;
      assign st_resolved[i] = gl_mdp_pkg::set_resolved(i_st_set, st_wait_idx_r[i]);
      assign o_at_key[i] = pc_key(at_index_r[i], at_tag_r[i]);
    end else begin : g_empty
      assign entry_state[i] = ENTRY_ISSUE;
      assign entry_size[i] = SIZE_B;
      assign entry_rob_id[i] = '0;
      assign st_resolved[i] = 1'b0;
      assign o_at_key[i] = '0;
    end
  end

  always_comb begin
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      performed[i]  = entry_state[i] == ENTRY_DONE;
      entry_mask[i] = size_mask(entry_size[i], va_r[i][DW_OFFSET_WIDTH-1:0]);
    end
  end

  // Predictor keys and the demand fill
  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      logic [ENTRY_IDX_WIDTH-1:0] slot;
      slot = held_slot(ls2_r[p].idx);
      ls2_demand_fill[p] = at_info_r[slot].confident && at_info_r[slot].stride_zero &&
          !at_info_r[slot].vt_hit;
    end
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      o_at_key_valid[i] = AT_EN && valid_r[i];
      o_at_key_hold[i]  = o_at_key_valid[i] && exec_r[i] && (pred_wrong_r[i] || from_stq_r[i]);
    end
  end

  // One demand fill per cycle, pipe 0 first
  // The pipe is picked by its offer rather than its valid, which keeps the late valid off the
  // fill's address and data. A pipe 1 fill is lost when pipe 0 offers one and drops it.
  assign o_vt_fill_offered = ls3_vt_fill_offered != '0;
  assign o_vt_fill = ls3_vt_fill_offered[0] ? ls3_vt_fill[0] : ls3_vt_fill[1];

  // Training records of committed loads, none for atomics
  at_train_t commit_train[LD_PIPES];

  always_comb begin
    for (int k = 0; k < LD_PIPES; k++) begin
      ldq_idx_t slot;
      slot = commit_slot[k];
      commit_train[k].valid = AT_EN && i_commit_valid[k] && exec_r[slot] &&
          (info_r[held_slot(slot)].atomic == ATOMIC_NONE);
      commit_train[k].index = at_index_r[held_slot(slot)];
      commit_train[k].tag = at_tag_r[held_slot(slot)];
      commit_train[k].va = va_r[slot];
      commit_train[k].used_wrong = pred_wrong_r[slot];
      commit_train[k].from_stq = from_stq_r[slot];
      commit_train[k].confident = at_info_r[held_slot(slot)].confident;
      commit_train[k].vt_hit = at_info_r[held_slot(slot)].vt_hit;
      commit_train[k].pred_right = at_info_r[held_slot(slot)].pred_check == addr_check(va_r[slot]);
    end
  end

  // An atomic or an I/O load, which completes at the ROB head, leaves its lane
  // empty, and the younger record moves down into it
  always_comb begin
    if (commit_train[0].valid) begin
      o_at_train[0] = commit_train[0];
      o_at_train[1] = commit_train[1];
    end else begin
      o_at_train[0] = commit_train[1];
      o_at_train[1] = commit_train[1];
      o_at_train[1].valid = 1'b0;
    end
  end

  gl_ldq_replay #(
      .ENTRIES(ENTRIES)
  ) u_replay (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_park_valid(park_valid),
      .i_park_idx(park_idx),
      .i_park_reason(park_reason),
      .i_park_id(park_id),
      .i_leave(leave),
      .i_squash(squash),
      .i_fill_next_valid(i_fill_next_valid),
      .i_fill_next_mshr_id(i_fill_next_mshr_id),
      .i_fill_next_beat(i_fill_next_beat),
      .i_fill_next_last(i_fill_next_last),
      .i_fill_next_no_data(i_fill_next_no_data),
      .i_fill_done(i_fill_done),
      .i_miss_wake(i_miss_wake),
      .i_tlb_wake(i_tlb_wake),
      .i_st_data_wake_valid(i_st_data_wake_valid),
      .i_st_data_wake_idx(i_st_data_wake_idx),
      .i_st_addr_ready(~st_wait_r),
      .o_reason(wait_reason),
      .o_fault(wait_fault),
      .i_head(head_idx),
      .i_va(va_r),
      .i_size(entry_size),
      .o_replay_valid(o_replay_valid),
      .i_replay_ready(i_replay_ready),
      .o_replay_idx(o_replay_ldq_idx),
      .o_replay_va(o_replay_va),
      .o_replay_size(o_replay_size),
      .o_replay_from_fill(o_replay_from_fill)
  );

  gl_ldq_order #(
      .ENTRIES(ENTRIES)
  ) u_order (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_st_search(i_st_search),
      .i_line_left(i_line_left),
      .i_line_leave_pending(i_line_leave_pending),
      .o_line_prev_valid(line_prev_valid),
      .o_line_prev_line(line_prev_line),
      .i_ls2_live(ls2_translated),
      .i_ls2_st_wait(ls2_st_wait),
      .i_ls2_dw(ls2_dw),
      .i_ls2_mask(ls2_mask),
      .i_ls2_stq_ptr(ls2_stq_ptr),
      .o_ls2_stale(ls2_stale),
      .i_ls3_idx(ls3_idx),
      .i_head(head_idx),
      .i_valid(valid_r),
      .i_performed(performed),
      .i_exec(exec_r),
      .i_free(squash | commit_free),
      .i_dw(dw_r),
      .i_mask(entry_mask),
      .i_stq_ptr(stq_ptr_r),
      .i_rob_id(entry_rob_id),
      .o_flush_req_valid(o_flush_req_valid),
      .o_flush_req_rob_id(o_flush_req_rob_id),
      .o_violation_valid(o_violation_valid),
      .o_violation_ldq_idx(o_violation_ldq_idx),
      .o_violation_stq_idx(o_violation_stq_idx),
      .o_exposed_flush(o_exposed_flush)
  );

  // Accesses at the ROB head: an atomic that has not run, or an I/O load parked
  // for the head. They finish on the head port, which marks the entry done.
  always_comb begin
    logic [ENTRY_IDX_WIDTH-1:0] head_slot;
    head_slot = held_slot(head_idx);
    o_head.waiting = valid_r[head_idx] &&
        (((info_r[head_slot].atomic != ATOMIC_NONE) && (state_r[head_slot] == ENTRY_ISSUE)) ||
         ((state_r[head_slot] == ENTRY_PARKED) && (wait_reason[head_idx] == WAIT_HEAD)));
    o_head.idx = head_idx;
    o_head.rob_id = info_r[head_slot].rob_id;
    o_head.has_dest = info_r[head_slot].has_dest;
    o_head.ptag = info_r[head_slot].ptag;
    o_head.size = info_r[head_slot].size;
    o_head.is_signed = info_r[head_slot].is_signed;
    o_head.atomic = info_r[head_slot].atomic;
    o_head.va = va_r[head_idx];
    o_head.dw = dw_r[head_idx];
  end

  // A pipe whose LS3 has no wakeup to resolve can carry the head's writeback
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wb_slot_busy <= '0;
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        o_wb_slot_busy[p] <= ls2_r[p].valid && ls2_r[p].woke;
      end
    end
  end

  // Dispatch fields that other units keep
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  always_comb begin
    unused_inputs = 1'b0;
    for (int k = 0; k < DEC_LOADS; k++) begin
      unused_inputs = unused_inputs ^
          (^{i_disp[k].amo_op, i_disp[k].aq, i_disp[k].rl, i_disp[k].dec_tag});
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Size checks
  if (LDQ_DEPTH != (1 << LDQ_IDX_WIDTH)) begin : g_depth_check
    $error("gl_ldq: LDQ_DEPTH must be 2 ** LDQ_IDX_WIDTH");
  end
  if ((ENTRIES < MIN_ENTRIES) || (ENTRIES > LDQ_DEPTH) || (ENTRIES != (1 << ENTRY_IDX_WIDTH)))
  begin : g_entries_check
    $error("gl_ldq: ENTRIES must be a power of two from 2 * DEC_LOADS to LDQ_DEPTH");
  end

`ifndef SYNTHESIS
  logic [PTR_WIDTH-1:0] count;
  logic [LDQ_DEPTH-1:0] in_range;
  always_comb begin
    count = tail_r - head_r;
    in_range = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      logic [ENTRY_IDX_WIDTH-1:0] age;
      age = ENTRY_IDX_WIDTH'(i) - head_r[ENTRY_IDX_WIDTH-1:0];
      in_range[i] = {1'b0, age} < count;
    end
  end

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= PTR_WIDTH'(ENTRIES));
  a_valid_matches_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == in_range);
  a_disp_only_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_disp_valid) |-> o_disp_ready);
  a_disp_lanes_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_valid[1] |-> i_disp_valid[0]);
  a_head_done_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_head_done_valid |-> o_head.waiting && (o_head.idx == i_head_done_idx));
  a_commit_lanes_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_valid[1] |-> i_commit_valid[0]);
  a_commit_only_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (commit_free & ~(valid_r & performed & ~squash)) == '0);

  // Slots handed out name held entries only
  a_slots_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    HELD[o_disp_idx[0]] && HELD[o_disp_idx[1]] && HELD[o_head.idx] &&
      (!o_replay_valid[0] || HELD[o_replay_ldq_idx[0]]) &&
      (!o_replay_valid[1] || HELD[o_replay_ldq_idx[1]]) &&
      (!o_violation_valid || HELD[o_violation_ldq_idx]));

  // A load squashed in the search cycle is never reported, so gl_mdp's read of
  // the slot's SSIT index in the report cycle finds the load that violated
  a_violation_names_queued_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_violation_valid |-> valid_r[o_violation_ldq_idx]);
  a_ls0_pipes_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &(i_ls0_valid & ~i_ls0_prefetch) |-> (i_ls0_ldq_idx[0] != i_ls0_ldq_idx[1]));

  for (genvar i = 0; i < LDQ_DEPTH; i++) begin : g_entry_checks
    a_one_wait_reason :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[i] && (entry_state[i] == ENTRY_PARKED)) == (wait_reason[i] != WAIT_NONE));
  end

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_pipe_checks
    logic ls0_entry_waiting;
    logic ls1_entry_in_pipe;
    logic ls2_entry_in_pipe;
    logic ls3_entry_in_pipe;
    assign ls0_entry_waiting = valid_r[i_ls0_ldq_idx[p]] &&
        ((entry_state[i_ls0_ldq_idx[p]] == ENTRY_ISSUE) ||
         (entry_state[i_ls0_ldq_idx[p]] == ENTRY_PARKED));
    assign ls1_entry_in_pipe = valid_r[ls1_r[p].idx] && (entry_state[ls1_r[p].idx] == ENTRY_PIPE) &&
        (wait_reason[ls1_r[p].idx] == WAIT_NONE);
    assign ls2_entry_in_pipe = valid_r[ls2_r[p].idx] && (entry_state[ls2_r[p].idx] == ENTRY_PIPE) &&
        (wait_reason[ls2_r[p].idx] == WAIT_NONE);
    assign ls3_entry_in_pipe = valid_r[ls3_idx[p]] && (entry_state[ls3_idx[p]] == ENTRY_PIPE) &&
        (wait_reason[ls3_idx[p]] == WAIT_NONE);

    a_ls0_for_waiting_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ls0_valid[p] && !i_ls0_prefetch[p] |-> ls0_entry_waiting);
    a_replay_starts_pipe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_valid[p] && i_replay_ready[p] |-> i_ls0_valid[p] && !i_ls0_prefetch[p] &&
        (i_ls0_ldq_idx[p] == o_replay_ldq_idx[p]));
    a_ls1_in_pipe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ls1_r[p].valid && !ls1_r[p].killed |-> ls1_entry_in_pipe);
    a_ls2_in_pipe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ls2_live[p] |-> ls2_entry_in_pipe);
    a_ls3_in_pipe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ls3_live[p] |-> ls3_entry_in_pipe);
    a_ls2_matches_agu :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ls2_r[p].valid |-> i_ls2[p].valid && !i_ls2[p].prefetch &&
        (i_ls2[p].ldq_idx == ls2_r[p].idx));
    a_wb_for_valid_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_valid[p] |-> ls3_entry_in_pipe);
    a_cmpl_for_valid_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmpl_valid[p] |-> ls3_entry_in_pipe && (entry_rob_id[ls3_idx[p]] == o_cmpl_rob_id[p]));
  end
`endif

endmodule
