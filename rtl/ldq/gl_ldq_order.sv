// Store-load and load-load ordering checks. A store address is compared with
// the younger loads that already took their data, and a line that leaves the
// cache with the loads that read it while an older load was not yet performed.
// We ask the core to flush from the oldest such load, one request at a time,
// and report each store-load violation with its store and load for training.
module gl_ldq_order
  import gl_pkg::*;
  import gl_ldq_pkg::*;
#(
    parameter int ENTRIES = LDQ_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ordering events
    input st_search_t i_st_search,
    input line_left_t i_line_left,
    input logic i_line_leave_pending,
    output logic o_line_prev_valid,
    output line_addr_t o_line_prev_line,

    // Translated ops in LS2, and LS3
    input logic [LD_PIPES-1:0] i_ls2_live,
    input logic [LD_PIPES-1:0] i_ls2_st_wait,
    input dw_addr_t i_ls2_dw[LD_PIPES],
    input byte_mask_t i_ls2_mask[LD_PIPES],
    input stq_ptr_t i_ls2_stq_ptr[LD_PIPES],
    output logic [LD_PIPES-1:0] o_ls2_stale,
    input ldq_idx_t i_ls3_idx[LD_PIPES],

    // Entries
    input ldq_idx_t i_head,
    input logic [LDQ_DEPTH-1:0] i_valid,
    input logic [LDQ_DEPTH-1:0] i_performed,
    input logic [LDQ_DEPTH-1:0] i_exec,
    input logic [LDQ_DEPTH-1:0] i_free,
    input dw_addr_t i_dw[LDQ_DEPTH],
    input byte_mask_t i_mask[LDQ_DEPTH],
    input stq_ptr_t i_stq_ptr[LDQ_DEPTH],
    input rob_id_t i_rob_id[LDQ_DEPTH],

    // Flush request to the core
    output logic o_flush_req_valid,
    output rob_id_t o_flush_req_rob_id,

    // Events for store-set training and the counters
    output logic o_violation_valid,
    output ldq_idx_t o_violation_ldq_idx,
    output logic [STQ_IDX_WIDTH-1:0] o_violation_stq_idx,
    output logic o_exposed_flush
);

  localparam int DW_LINE_SHIFT = LINE_OFFSET_WIDTH - DW_OFFSET_WIDTH;
  localparam logic [LDQ_DEPTH-1:0] HELD = held_entries(ENTRIES);

  logic [LDQ_DEPTH-1:0] valid;
  logic [LDQ_DEPTH-1:0] exec;

  st_search_t search_prev_r;
  logic line_prev_valid_r;
  line_addr_t line_prev_line_r;
  logic [LD_PIPES-1:0] ls3_live_r;
  logic [LD_PIPES-1:0] ls3_st_wait_r;
  dw_addr_t ls3_dw_r[LD_PIPES];
  byte_mask_t ls3_mask_r[LD_PIPES];
  stq_ptr_t ls3_stq_ptr_r[LD_PIPES];

  logic [LDQ_DEPTH-1:0] store_hits;
  logic [LDQ_DEPTH-1:0] line_hits;
  logic [LDQ_DEPTH-1:0] violations;
  ldq_pick_t oldest_unperformed;
  ldq_pick_t oldest_violation;
  ldq_idx_t boundary_age;
  logic [LDQ_DEPTH-1:0] behind_unperformed;
  logic [LDQ_DEPTH-1:0] behind_unperformed_r;
  ldq_idx_t violation_age;
  ldq_idx_t request_age;

  logic request_valid_r;
  rob_id_t request_rob_id_r;
  ldq_idx_t request_idx_r;
  logic request_keep;
  logic request_take;

  // A store older than the load overlaps bytes the load reads
  function automatic logic store_exposes(input st_search_t search, input dw_addr_t dw,
                                         input byte_mask_t mask, input stq_ptr_t load_stq_ptr);
    return search.valid && (search.dw == dw) && ((search.mask & mask) != '0) &&
        stq_older(search.stq_ptr, load_stq_ptr);
  endfunction

  // Slots from ENTRIES up are empty
  assign valid = i_valid & HELD;
  assign exec  = i_exec & HELD;

  // Event history and LS3 copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_prev_r.valid <= 1'b0;
      line_prev_valid_r <= 1'b0;
      ls3_live_r <= '0;
      ls3_st_wait_r <= '0;
    end else begin
      search_prev_r.valid <= i_st_search.valid;
      line_prev_valid_r <= i_line_left.valid;
      ls3_live_r <= i_ls2_live;
      ls3_st_wait_r <= i_ls2_st_wait;
    end
  end

  always_ff @(posedge i_clk) begin
    search_prev_r.stq_ptr <= i_st_search.stq_ptr;
    search_prev_r.dw <= i_st_search.dw;
    search_prev_r.mask <= i_st_search.mask;
    line_prev_line_r <= i_line_left.line;
    for (int p = 0; p < LD_PIPES; p++) begin
      ls3_dw_r[p] <= i_ls2_dw[p];
      ls3_mask_r[p] <= i_ls2_mask[p];
      ls3_stq_ptr_r[p] <= i_ls2_stq_ptr[p];
    end
  end

  assign o_line_prev_valid = line_prev_valid_r;
  assign o_line_prev_line  = line_prev_line_r;

  // An op in LS2 now, or in LS1 when the previous search came, did its
  // forwarding match before the store address was written. It is not flushed
  // but marked stale, and it replays from LS3.
  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      o_ls2_stale[p] = i_ls2_live[p] &&
          (store_exposes(i_st_search, i_ls2_dw[p], i_ls2_mask[p], i_ls2_stq_ptr[p]) ||
           store_exposes(search_prev_r, i_ls2_dw[p], i_ls2_mask[p], i_ls2_stq_ptr[p]));
    end
  end

  // Store-load hits, from loads that took data and from the op in LS3 whether
  // it finishes or not. We leave the op's outcome out to keep this path short,
  // so an op that parks gets a needless flush, which is rare and harmless. An
  // op that still had a store-set dependence in LS2 always parks and is left
  // out, because store sets make its LS3 meet the store's search often.
  always_comb begin
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      store_hits[i] = exec[i] && store_exposes(i_st_search, i_dw[i], i_mask[i], i_stq_ptr[i]);
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      logic exposed;
      exposed = store_exposes(i_st_search, ls3_dw_r[p], ls3_mask_r[p], ls3_stq_ptr_r[p]);
      if (ls3_live_r[p] && !ls3_st_wait_r[p] && exposed) begin
        store_hits[i_ls3_idx[p]] = 1'b1;
      end
    end
  end

  // Loads younger than the oldest load not yet performed. The line-left event
  // comes some cycles after the line became invalid, and an older load may
  // perform in between, so the set is accumulated for as long as the cache has
  // a leaving line in flight. For the loads it keeps, the set only shrinks over
  // time, so the accumulated set holds the one of the cycle the line left.
  always_comb begin
    oldest_unperformed = pick_oldest(valid & ~i_performed, i_head);
    boundary_age = oldest_unperformed.idx - i_head;
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      ldq_idx_t age;
      age = ldq_idx_t'(i) - i_head;
      behind_unperformed[i] = HELD[i] && oldest_unperformed.found && (age > boundary_age);
    end
  end

  logic [LDQ_DEPTH-1:0] behind_unperformed_nxt;
  assign behind_unperformed_nxt = behind_unperformed |
      (i_line_leave_pending ? (behind_unperformed_r & ~i_free) : '0);

  // Load-load against the line that left in the previous cycle. Ops in LS3 now
  // that read it replay on their own.
  always_comb begin
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      line_hits[i] = line_prev_valid_r && behind_unperformed_r[i] && exec[i] &&
          (i_dw[i][DW_ADDR_WIDTH-1:DW_LINE_SHIFT] == line_prev_line_r);
    end
  end

  // Oldest violation against the request already raised
  assign violations = (store_hits | line_hits) & valid & ~i_free;
  assign oldest_violation = pick_oldest(violations, i_head);
  assign violation_age = oldest_violation.idx - i_head;
  assign request_age = request_idx_r - i_head;
  assign request_keep = request_valid_r && !i_free[request_idx_r];
  assign request_take = oldest_violation.found && (!request_keep || (violation_age < request_age));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= 1'b0;
    end else begin
      request_valid_r <= request_keep || oldest_violation.found;
    end
  end

  always_ff @(posedge i_clk) begin
    if (request_take) begin
      request_rob_id_r <= i_rob_id[oldest_violation.idx];
      request_idx_r <= oldest_violation.idx;
    end
  end

  assign o_flush_req_valid  = request_valid_r;
  assign o_flush_req_rob_id = request_rob_id_r;

  // Training pair and counted events, a cycle later to stay off the request path
  logic [LDQ_DEPTH-1:0] store_violations_r;
  logic [STQ_IDX_WIDTH-1:0] violation_stq_idx_r;
  logic exposed_r;
  ldq_pick_t oldest_store_violation;

  logic [LDQ_DEPTH-1:0] store_violations_nxt;
  assign store_violations_nxt = store_hits & valid & ~i_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exposed_r <= 1'b0;
    end else begin
      exposed_r <= (line_hits & valid & ~i_free) != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    violation_stq_idx_r <= i_st_search.stq_ptr.idx;
  end

  // Per-entry flags, none for slots from ENTRIES up
  for (genvar i = 0; i < LDQ_DEPTH; i++) begin : g_entry
    if (i < ENTRIES) begin : g_held
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          behind_unperformed_r[i] <= 1'b0;
          store_violations_r[i]   <= 1'b0;
        end else begin
          behind_unperformed_r[i] <= behind_unperformed_nxt[i];
          store_violations_r[i]   <= store_violations_nxt[i];
        end
      end
    end else begin : g_empty
      assign behind_unperformed_r[i] = 1'b0;
      assign store_violations_r[i]   = 1'b0;

      // Next state of a slot without flops goes nowhere
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_next;
      assign unused_next = behind_unperformed_nxt[i] ^ store_violations_nxt[i];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  end

  assign oldest_store_violation = pick_oldest(store_violations_r, i_head);
  assign o_violation_valid = oldest_store_violation.found;
  assign o_violation_ldq_idx = oldest_store_violation.idx;
  assign o_violation_stq_idx = violation_stq_idx_r;
  assign o_exposed_flush = exposed_r;

  // Set and way of a leaving line matter to the store buffer only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_line_left.set, i_line_left.way};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Store order counted on the ring of both wrap halves. A store lies before
  // a load's boundary when the boundary is 1 to STQ_DEPTH slots after it, which
  // includes the store a whole queue back.
  localparam int RING_WIDTH = STQ_IDX_WIDTH + 2;

  function automatic logic check_store_before(input stq_ptr_t store, input stq_ptr_t boundary);
    logic [RING_WIDTH-1:0] store_pos;
    logic [RING_WIDTH-1:0] boundary_pos;
    logic [RING_WIDTH-1:0] distance;
    store_pos = RING_WIDTH'(store.idx) + (store.wrap ? RING_WIDTH'(STQ_DEPTH) : '0);
    boundary_pos = RING_WIDTH'(boundary.idx) + (boundary.wrap ? RING_WIDTH'(STQ_DEPTH) : '0);
    if (boundary_pos >= store_pos) begin
      distance = boundary_pos - store_pos;
    end else begin
      distance = boundary_pos + RING_WIDTH'(2 * STQ_DEPTH) - store_pos;
    end
    return (distance != '0) && (distance <= RING_WIDTH'(STQ_DEPTH));
  endfunction

  // Every younger overlapping load that took data, and the op in LS3, is flagged
  logic [LDQ_DEPTH-1:0] check_store_flags;
  logic store_flagged;

  always_comb begin
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      check_store_flags[i] = i_st_search.valid && exec[i] && (i_dw[i] == i_st_search.dw) &&
          ((i_mask[i] & i_st_search.mask) != '0) &&
          check_store_before(i_st_search.stq_ptr, i_stq_ptr[i]);
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      logic store_older;
      store_older = check_store_before(i_st_search.stq_ptr, ls3_stq_ptr_r[p]);
      if (i_st_search.valid && ls3_live_r[p] && !ls3_st_wait_r[p] && store_older &&
          (ls3_dw_r[p] == i_st_search.dw) && ((ls3_mask_r[p] & i_st_search.mask) != '0)) begin
        check_store_flags[i_ls3_idx[p]] = 1'b1;
      end
    end
    store_flagged = ((check_store_flags & valid & ~i_free & ~violations) == '0);
  end

  // The request of the next cycle is no younger than any load flagged now or
  // than the request it keeps, with ages counted from this cycle's head
  logic [LDQ_DEPTH-1:0] check_flagged_r;
  logic check_keep_r;
  ldq_idx_t check_keep_idx_r;
  ldq_idx_t check_head_r;
  logic flush_oldest;
  logic flush_moves_older;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_flagged_r <= '0;
      check_keep_r <= 1'b0;
    end else begin
      check_flagged_r <= violations;
      check_keep_r <= request_keep;
    end
  end

  always_ff @(posedge i_clk) begin
    check_keep_idx_r <= request_idx_r;
    check_head_r <= i_head;
  end

  always_comb begin
    flush_oldest = request_valid_r || (check_flagged_r == '0);
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      if (check_flagged_r[i] && ((request_idx_r - check_head_r) > (ldq_idx_t'(i) - check_head_r))) begin
        flush_oldest = 1'b0;
      end
    end
    flush_moves_older = !check_keep_r ||
        (request_valid_r && ((request_idx_r - check_head_r) <= (check_keep_idx_r - check_head_r)));
  end

  // Loads behind an older unperformed load, found by a running OR in age order
  logic [LDQ_DEPTH-1:0] unperformed_by_age;
  logic [LDQ_DEPTH-1:0] older_unperformed_by_age;
  logic [LDQ_DEPTH-1:0] check_behind;

  always_comb begin
    logic older;
    older = 1'b0;
    for (int age = 0; age < LDQ_DEPTH; age++) begin
      unperformed_by_age[age] = valid[ldq_idx_t'(age)+i_head] && !i_performed[ldq_idx_t'(age)+i_head];
      older_unperformed_by_age[age] = older;
      older |= unperformed_by_age[age];
    end
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      check_behind[i] = older_unperformed_by_age[ldq_idx_t'(i)-i_head];
    end
  end

  // Exposed loads. From a chosen cycle on, while the cache reports a leaving
  // line, we keep the loads that were behind an unperformed load in that
  // cycle. A line-left event in the window flags each of them that took data
  // from the line. Simulation opens a window whenever none is open, and the
  // formal environment picks the cycle.
  logic exposed_pick;  // driven by the formal environment in formal runs
  logic exposed_window_r;
  logic [LDQ_DEPTH-1:0] exposed_set_r;
  logic [LDQ_DEPTH-1:0] exposed_line;
  logic exposed_kept;
  logic exposed_flagged;

`ifndef FORMAL
  assign exposed_pick = !exposed_window_r;
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exposed_window_r <= 1'b0;
      exposed_set_r <= '0;
    end else if (exposed_pick) begin
      exposed_window_r <= 1'b1;
      exposed_set_r <= check_behind & valid & ~i_free;
    end else begin
      exposed_window_r <= exposed_window_r && i_line_leave_pending;
      exposed_set_r <= exposed_set_r & HELD & ~i_free;
    end
  end

  always_comb begin
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      exposed_line[i] = (i_dw[i][DW_ADDR_WIDTH-1:DW_LINE_SHIFT] == line_prev_line_r);
    end
    exposed_kept = !exposed_window_r || ((exposed_set_r & ~behind_unperformed_r) == '0);
    exposed_flagged = !(exposed_window_r && line_prev_valid_r) ||
        ((exposed_set_r & exposed_line & exec & valid & ~i_free & ~violations) == '0);
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      f_store_flagged : assert (store_flagged);
      f_flush_oldest : assert (flush_oldest);
      f_flush_moves_older : assert (flush_moves_older);
      f_exposed_kept : assert (exposed_kept);
      f_exposed_flagged : assert (exposed_flagged);
    end
  end
`else
  a_request_names_live_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flush_req_valid |-> i_valid[request_idx_r] &&
      (i_rob_id[request_idx_r] == o_flush_req_rob_id));
  a_request_moves_only_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    request_keep && !request_take |=> o_flush_req_valid && $stable(
      o_flush_req_rob_id
  ));
  a_store_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_flagged);
  a_flush_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_oldest);
  a_flush_moves_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_moves_older);
  a_exposed_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exposed_kept);
  a_exposed_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exposed_flagged);
`endif
`endif

endmodule
