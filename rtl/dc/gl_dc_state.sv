// Line state of the data cache: valid, exclusive and dirty bits for every line
// and a tree PLRU per set, all in flops. Every reader gets the flops of one set
// through its own read port. For each miss requester we propose a victim in LS3
// (an invalid way first, else the PLRU way, never a pinned or reserved way, nor
// the LR's way during its hold-off), register it, and check it again in LS4
// against what changed in between.
module gl_dc_state
  import gl_pkg::*;
  import gl_dc_pkg::*;
#(
    parameter int SETS = DC_SETS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read ports
    input dc_set_t i_load_set[LD_PIPES],
    output set_state_t o_load_state[LD_PIPES],
    input dc_set_t i_snoop_set,
    output set_state_t o_snoop_state,
    input dc_set_t i_lookup_set,
    output set_state_t o_lookup_state,
    input dc_set_t i_drain_set,
    input dc_way_t i_drain_way,
    output logic o_drain_owned,

    // Victim proposal in LS3, checked again and presented in LS4
    input dc_set_t i_victim_set[VICTIM_REQS],
    input logic [SBUF_LINES-1:0] i_pin_valid,
    input dc_set_t i_pin_set[SBUF_LINES],
    input dc_way_t i_pin_way[SBUF_LINES],
    input logic i_resv_hold,
    input dc_set_t i_resv_set,
    input dc_way_t i_resv_way,
    input line_ref_t i_lookup_hit,
    input logic [MSHR_NUM-1:0] i_mshr_way_valid,
    input dc_set_t i_mshr_way_set[MSHR_NUM],
    input dc_way_t i_mshr_way_way[MSHR_NUM],
    output logic [VICTIM_REQS-1:0] o_victim_valid,
    output dc_way_t o_victim_way[VICTIM_REQS],
    output line_state_e o_victim_state[VICTIM_REQS],

    // Eviction at allocation
    input  line_ref_t   i_evict,
    output line_state_e o_evict_state,

    // Snoop downgrade or invalidation
    input line_ref_t i_snoop_change,
    input logic i_snoop_invalidate,

    // Drain write under E or M
    input line_ref_t i_drain_dirty,

    // Last fill beat or data-less grant
    input line_ref_t i_fill,
    input line_state_e i_fill_state,
    input dc_tag_t i_fill_tag,
    input logic i_fill_no_data,

    // Load hits
    input line_ref_t i_touch[LD_PIPES]
);

  localparam int ROW_WIDTH = $clog2(SETS);

  function automatic logic [ROW_WIDTH-1:0] row_of(input dc_set_t set);
    return ROW_WIDTH'(set_row(set, ROW_WIDTH - COLOUR_WIDTH));
  endfunction

  set_state_t state_r[SETS];
  set_state_t state_nxt[SETS];
  plru_t plru_r[SETS];
  plru_t plru_nxt[SETS];

  // Read ports
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_load_read
    assign o_load_state[p] = state_r[row_of(i_load_set[p])];
  end

  assign o_snoop_state  = state_r[row_of(i_snoop_set)];
  assign o_lookup_state = state_r[row_of(i_lookup_set)];
  assign o_drain_owned  = state_r[row_of(i_drain_set)].excl[i_drain_way];
  assign o_evict_state  = way_state(state_r[row_of(i_evict.set)], i_evict.way);

  // Victim proposal in LS3
  way_mask_t propose_blocked[VICTIM_REQS];
  way_mask_t propose_free[VICTIM_REQS];
  logic [VICTIM_REQS-1:0] propose_valid;
  dc_way_t propose_way[VICTIM_REQS];

  always_comb begin
    for (int r = 0; r < VICTIM_REQS; r++) begin
      propose_blocked[r] = '0;
      for (int i = 0; i < SBUF_LINES; i++) begin
        if (i_pin_valid[i] && i_pin_set[i] == i_victim_set[r]) begin
          propose_blocked[r][i_pin_way[i]] = 1'b1;
        end
      end
      for (int i = 0; i < MSHR_NUM; i++) begin
        if (i_mshr_way_valid[i] && i_mshr_way_set[i] == i_victim_set[r]) begin
          propose_blocked[r][i_mshr_way_way[i]] = 1'b1;
        end
      end
      if (i_resv_hold && (i_resv_set == i_victim_set[r])) begin
        propose_blocked[r][i_resv_way] = 1'b1;
      end
      propose_free[r]  = ~state_r[row_of(i_victim_set[r])].valid & ~propose_blocked[r];
      propose_valid[r] = (propose_blocked[r] != '1);
      if (propose_free[r] != '0) begin
        propose_way[r] = way_first(propose_free[r]);
      end else begin
        propose_way[r] = plru_pick(plru_r[row_of(i_victim_set[r])], ~propose_blocked[r]);
      end
    end
  end

  // LS3 to LS4
  logic [VICTIM_REQS-1:0] victim_valid_r;
  dc_set_t victim_set_r[VICTIM_REQS];
  dc_way_t victim_way_r[VICTIM_REQS];
  line_ref_t lookup_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_valid_r <= '0;
      lookup_hit_r.valid <= 1'b0;
    end else begin
      victim_valid_r <= propose_valid;
      lookup_hit_r.valid <= i_lookup_hit.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    victim_set_r <= i_victim_set;
    victim_way_r <= propose_way;
    lookup_hit_r.set <= i_lookup_hit.set;
    lookup_hit_r.way <= i_lookup_hit.way;
  end

  // LS4 check. A drain lookup answered in the LS3 or LS4 cycle is treated as a
  // pin, because its pin shows only after the answer and the answer in LS4 still
  // reads the line as valid. A tag write into the proposed way also drops it.
  function automatic logic same_line(input line_ref_t ref_line, input dc_set_t set,
                                     input dc_way_t way);
    return ref_line.valid && (ref_line.set == set) && (ref_line.way == way);
  endfunction

  always_comb begin
    for (int r = 0; r < VICTIM_REQS; r++) begin
      logic pinned;
      pinned = 1'b0;
      for (int i = 0; i < SBUF_LINES; i++) begin
        pinned |= i_pin_valid[i] && (i_pin_set[i] == victim_set_r[r]) &&
            (i_pin_way[i] == victim_way_r[r]);
      end
      o_victim_valid[r] = victim_valid_r[r] && !pinned &&
          !same_line(i_lookup_hit, victim_set_r[r], victim_way_r[r]) &&
          !same_line(lookup_hit_r, victim_set_r[r], victim_way_r[r]) &&
          !same_line(i_fill, victim_set_r[r], victim_way_r[r]);
      o_victim_way[r] = victim_way_r[r];
      o_victim_state[r] = way_state(state_r[row_of(victim_set_r[r])], victim_way_r[r]);
    end
  end

  // Updates, later sources win: eviction, snoop, drain, fill
  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      state_nxt[s] = state_r[s];
      plru_nxt[s]  = plru_r[s];

      if (i_evict.valid && row_of(i_evict.set) == ROW_WIDTH'(s)) begin
        state_nxt[s].valid[i_evict.way] = 1'b0;
        state_nxt[s].excl[i_evict.way]  = 1'b0;
        state_nxt[s].dirty[i_evict.way] = 1'b0;
      end

      if (i_snoop_change.valid && row_of(i_snoop_change.set) == ROW_WIDTH'(s)) begin
        if (i_snoop_invalidate) begin
          state_nxt[s].valid[i_snoop_change.way] = 1'b0;
        end
        state_nxt[s].excl[i_snoop_change.way]  = 1'b0;
        state_nxt[s].dirty[i_snoop_change.way] = 1'b0;
      end

      if (i_drain_dirty.valid && row_of(i_drain_dirty.set) == ROW_WIDTH'(s)) begin
        state_nxt[s].dirty[i_drain_dirty.way] = 1'b1;
      end

      if (i_fill.valid && row_of(i_fill.set) == ROW_WIDTH'(s)) begin
        state_nxt[s].valid[i_fill.way] = 1'b1;
        state_nxt[s].excl[i_fill.way] = (i_fill_state == LINE_E) || (i_fill_state == LINE_M);
        state_nxt[s].dirty[i_fill.way] = (i_fill_state == LINE_M);
        plru_nxt[s] = plru_touch(plru_nxt[s], i_fill.way);
      end

      for (int p = 0; p < LD_PIPES; p++) begin
        if (i_touch[p].valid && row_of(i_touch[p].set) == ROW_WIDTH'(s)) begin
          plru_nxt[s] = plru_touch(plru_nxt[s], i_touch[p].way);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: '0};
      plru_r  <= '{default: '0};
    end else begin
      state_r <= state_nxt;
      plru_r  <= plru_nxt;
    end
  end

`ifndef SYNTHESIS
  // Dirty only under E or M, and E or M only in a valid way
  function automatic logic state_consistent(input set_state_t state);
    return ((state.dirty & ~state.excl) == '0) && ((state.excl & ~state.valid) == '0);
  endfunction

  // Shadow of the tag arrays, kept only to check that no two valid ways of a
  // set ever hold one line
  dc_tag_t shadow_tag[DC_SETS][DC_WAYS];
  logic fill_duplicate;
  logic state_broken;
  logic evict_pinned;

  always_ff @(posedge i_clk) begin
    if (i_fill.valid) begin
      shadow_tag[i_fill.set][i_fill.way] <= i_fill_tag;
    end
  end

  always_comb begin
    fill_duplicate = 1'b0;
    for (int w = 0; w < DC_WAYS; w++) begin
      if (dc_way_t'(w) != i_fill.way && state_r[row_of(
              i_fill.set
          )].valid[w] && shadow_tag[i_fill.set][w] == i_fill_tag) begin
        fill_duplicate = 1'b1;
      end
    end
    evict_pinned = 1'b0;
    for (int i = 0; i < SBUF_LINES; i++) begin
      if (i_pin_valid[i] && i_pin_set[i] == i_evict.set && i_pin_way[i] == i_evict.way) begin
        evict_pinned = 1'b1;
      end
    end
    state_broken = 1'b0;
    for (int s = 0; s < SETS; s++) begin
      if (!state_consistent(state_r[s])) begin
        state_broken = 1'b1;
      end
    end
  end

  // A proposed victim is never a pinned or reserved way
  logic [VICTIM_REQS-1:0] victim_blocked;

  always_comb begin
    for (int r = 0; r < VICTIM_REQS; r++) begin
      victim_blocked[r] = propose_valid[r] && propose_blocked[r][propose_way[r]];
    end
  end

`ifdef FORMAL
  // The formal run checks one set of its own choice, held for the whole run,
  // because the invariant over all 256 sets at once does not close in time
  dc_set_t formal_set;  // driven by the formal environment

  always_comb begin
    if (i_rst_n) begin
      f_state_encoding : assert (state_consistent(state_r[row_of(formal_set)]));
      f_victim_unblocked : assert (victim_blocked == '0);
    end
  end
`else
  a_fill_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill.valid |-> !fill_duplicate);
  a_state_encoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !state_broken);
  a_drain_dirty_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_dirty.valid |-> state_r[row_of(
      i_drain_dirty.set
  )].excl[i_drain_dirty.way]);
  a_dataless_fill_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill.valid && i_fill_no_data |-> state_r[row_of(
      i_fill.set
  )].valid[i_fill.way]);
  a_fill_state_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill.valid |-> i_fill_state != LINE_I);
  a_evict_not_pinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evict.valid |-> !evict_pinned);
  a_evict_not_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evict.valid && i_resv_hold |-> i_evict.set != i_resv_set || i_evict.way != i_resv_way);
  a_evict_not_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evict.valid && i_fill.valid |-> i_evict.set != i_fill.set || i_evict.way != i_fill.way);
  a_drain_not_evicted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evict.valid && i_drain_dirty.valid |->
    i_evict.set != i_drain_dirty.set || i_evict.way != i_drain_dirty.way);
  a_victim_unblocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) victim_blocked == '0);
`endif
`endif

  // Size
  if ((SETS < (1 << COLOUR_WIDTH)) || (SETS > DC_SETS) || (SETS != (1 << ROW_WIDTH))) begin : g_sets_check
    $error("gl_dc_state: SETS must be a power of two from 2**COLOUR_WIDTH to DC_SETS");
  end

endmodule
