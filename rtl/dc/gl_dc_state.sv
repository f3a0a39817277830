// Line state of the data cache: valid, exclusive and dirty bits for every line
// and a tree PLRU per set, all in flops. Every reader gets the flops of one set
// through its own read port, and the victim for a set is picked combinationally
// from them: an invalid way first, else the PLRU way, never a way that is pinned
// by the store buffer or reserved by an MSHR.
module gl_dc_state
  import gl_pkg::*;
  import gl_dc_pkg::*;
(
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

    // Victim choice
    input dc_set_t i_victim_set,
    input logic [SBUF_LINES-1:0] i_pin_valid,
    input dc_set_t i_pin_set[SBUF_LINES],
    input dc_way_t i_pin_way[SBUF_LINES],
    input logic [MSHR_NUM-1:0] i_mshr_way_valid,
    input dc_set_t i_mshr_way_set[MSHR_NUM],
    input dc_way_t i_mshr_way_way[MSHR_NUM],
    output logic o_victim_valid,
    output dc_way_t o_victim_way,
    output line_state_e o_victim_state,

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

  set_state_t state_r[DC_SETS];
  set_state_t state_nxt[DC_SETS];
  plru_t plru_r[DC_SETS];
  plru_t plru_nxt[DC_SETS];

  // Read ports
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_load_read
    assign o_load_state[p] = state_r[i_load_set[p]];
  end

  assign o_snoop_state  = state_r[i_snoop_set];
  assign o_lookup_state = state_r[i_lookup_set];
  assign o_drain_owned  = state_r[i_drain_set].excl[i_drain_way];
  assign o_evict_state  = way_state(state_r[i_evict.set], i_evict.way);

  // Victim choice
  set_state_t victim_set_state;
  way_mask_t  victim_blocked;
  way_mask_t  victim_allowed;
  way_mask_t  victim_free;

  always_comb begin
    victim_blocked = '0;
    for (int i = 0; i < SBUF_LINES; i++) begin
      if (i_pin_valid[i] && i_pin_set[i] == i_victim_set) begin
        victim_blocked[i_pin_way[i]] = 1'b1;
      end
    end
    for (int i = 0; i < MSHR_NUM; i++) begin
      if (i_mshr_way_valid[i] && i_mshr_way_set[i] == i_victim_set) begin
        victim_blocked[i_mshr_way_way[i]] = 1'b1;
      end
    end
  end

  assign victim_set_state = state_r[i_victim_set];
  assign victim_allowed = ~victim_blocked;
  assign victim_free = ~victim_set_state.valid & victim_allowed;
  assign o_victim_valid = i_rst_n && (victim_allowed != '0);

  always_comb begin
    if (victim_free != '0) begin
      o_victim_way = way_first(victim_free);
    end else begin
      o_victim_way = plru_pick(plru_r[i_victim_set], victim_allowed);
    end
  end

  assign o_victim_state = way_state(victim_set_state, o_victim_way);

  // Updates, later sources win: eviction, snoop, drain, fill
  always_comb begin
    for (int s = 0; s < DC_SETS; s++) begin
      state_nxt[s] = state_r[s];
      plru_nxt[s]  = plru_r[s];

      if (i_evict.valid && i_evict.set == dc_set_t'(s)) begin
        state_nxt[s].valid[i_evict.way] = 1'b0;
        state_nxt[s].excl[i_evict.way]  = 1'b0;
        state_nxt[s].dirty[i_evict.way] = 1'b0;
      end

      if (i_snoop_change.valid && i_snoop_change.set == dc_set_t'(s)) begin
        if (i_snoop_invalidate) begin
          state_nxt[s].valid[i_snoop_change.way] = 1'b0;
        end
        state_nxt[s].excl[i_snoop_change.way]  = 1'b0;
        state_nxt[s].dirty[i_snoop_change.way] = 1'b0;
      end

      if (i_drain_dirty.valid && i_drain_dirty.set == dc_set_t'(s)) begin
        state_nxt[s].dirty[i_drain_dirty.way] = 1'b1;
      end

      if (i_fill.valid && i_fill.set == dc_set_t'(s)) begin
        state_nxt[s].valid[i_fill.way] = 1'b1;
        state_nxt[s].excl[i_fill.way] = (i_fill_state == LINE_E) || (i_fill_state == LINE_M);
        state_nxt[s].dirty[i_fill.way] = (i_fill_state == LINE_M);
        plru_nxt[s] = plru_touch(plru_nxt[s], i_fill.way);
      end

      for (int p = 0; p < LD_PIPES; p++) begin
        if (i_touch[p].valid && i_touch[p].set == dc_set_t'(s)) begin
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
      if (dc_way_t'(w) != i_fill.way && state_r[i_fill.set].valid[w] &&
          shadow_tag[i_fill.set][w] == i_fill_tag) begin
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
    for (int s = 0; s < DC_SETS; s++) begin
      if ((state_r[s].dirty & ~state_r[s].excl) != '0 ||
          (state_r[s].excl & ~state_r[s].valid) != '0) begin
        state_broken = 1'b1;
      end
    end
  end

  a_fill_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill.valid |-> !fill_duplicate);
  a_state_encoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !state_broken);
  a_drain_dirty_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drain_dirty.valid |-> state_r[i_drain_dirty.set].excl[i_drain_dirty.way]);
  a_dataless_fill_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill.valid && i_fill_no_data |-> state_r[i_fill.set].valid[i_fill.way]);
  a_fill_state_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill.valid |-> i_fill_state != LINE_I);
  a_evict_not_pinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evict.valid |-> !evict_pinned);
  a_evict_not_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evict.valid && i_fill.valid |-> i_evict.set != i_fill.set || i_evict.way != i_fill.way);
  a_drain_not_evicted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evict.valid && i_drain_dirty.valid |->
    i_evict.set != i_drain_dirty.set || i_evict.way != i_drain_dirty.way);
`endif

endmodule
