// Value table: 64 doublewords in 16 sets of 4 ways, held in flops. Lookups match a
// hash of the virtual tag, while every coherence event matches the physical
// doubleword or the cache location the entry was read from. A fill is taken from
// a load pipe's LS3 only if no store, atomic, snoop, eviction or context change
// touched its doubleword since the pipe read it, which the guard below tracks
// from LS2.
module gl_vt
  import gl_pkg::*;
  import gl_vt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lookups in P2
    input logic [DEC_LOADS-1:0] i_lookup_valid,
    input vaddr_t i_lookup_va[DEC_LOADS],
    output logic [DEC_LOADS-1:0] o_lookup_hit,
    output xlen_t o_lookup_data[DEC_LOADS],

    // Coverage probes of prefetch candidates
    input vaddr_t i_probe_va[DEC_LOADS],
    output logic [DEC_LOADS-1:0] o_probe_hit,

    // Load pipes in LS2 and LS3
    input ls2_t i_ls2[LD_PIPES],
    input dc_ls3_t i_dc_ls3[LD_PIPES],

    // Allocation by prefetch return or by demand load
    input vt_fill_t i_pf_fill,
    output logic o_pf_fill_taken,
    input vt_fill_t i_demand_fill,
    input logic i_demand_enable,

    // Committed stores, and AMO and SC writes
    input vt_update_t i_update,
    input vt_update_t i_update_amo,

    // Lines leaving the cache
    input logic i_snoop_valid,
    input dc_set_t i_snoop_set,
    input logic i_evict_valid,
    input dc_set_t i_evict_set,
    input dc_way_t i_evict_way,

    // Context change or store-buffer ownership error
    input logic i_clear
);

  localparam int ENTRIES = VT_SETS * VT_WAYS;
  localparam int BYTE_BITS = 8;

  if (ENTRIES != VT_ENTRIES || VT_SETS != (1 << VT_SET_WIDTH) || VT_WAYS != (1 << VT_WAY_WIDTH))
  begin : g_size_check
    $error("gl_vt: table geometry does not match the shared parameters");
  end

  typedef logic [VT_SET_WIDTH+VT_WAY_WIDTH-1:0] vt_index_t;

  function automatic vt_index_t entry_index(input vt_set_t set, input vt_way_t way);
    return {set, way};
  endfunction

  // Cache set an entry's line sits in
  function automatic dc_set_t entry_cache_set(
      input colour_t colour, input logic [SET_LOW_WIDTH-2:0] pa_low, input vt_set_t set);
    return {colour, pa_low, set[VT_SET_WIDTH-1]};
  endfunction

  // Table
  logic [ENTRIES-1:0] valid_r;
  // Packed, so synthesis keeps the entries as flops rather than inferring a memory
  vt_entry_t [ENTRIES-1:0] entry_r;
  vt_way_t victim_r[VT_SETS];

  // Lookups and probes
  always_comb begin
    for (int l = 0; l < DEC_LOADS; l++) begin
      vt_set_t set;
      vt_hash_t hash;
      logic [VT_WAYS-1:0] ways;
      set = i_lookup_va[l][VT_TAG_LSB-1:VT_SET_LSB];
      hash = vt_hash(i_lookup_va[l][VA_WIDTH-1:VT_TAG_LSB]);
      ways = '0;
      o_lookup_data[l] = '0;
      for (int w = VT_WAYS - 1; w >= 0; w--) begin
        ways[w] = valid_r[entry_index(set, vt_way_t'(w))] &&
            (entry_r[entry_index(set, vt_way_t'(w))].hash == hash);
        if (ways[w]) begin
          o_lookup_data[l] = entry_r[entry_index(set, vt_way_t'(w))].data;
        end
      end
      o_lookup_hit[l] = i_lookup_valid[l] && (ways != '0) && !i_clear;

      set = i_probe_va[l][VT_TAG_LSB-1:VT_SET_LSB];
      hash = vt_hash(i_probe_va[l][VA_WIDTH-1:VT_TAG_LSB]);
      ways = '0;
      for (int w = 0; w < VT_WAYS; w++) begin
        ways[w] = valid_r[entry_index(set, vt_way_t'(w))] &&
            (entry_r[entry_index(set, vt_way_t'(w))].hash == hash);
      end
      o_probe_hit[l] = (ways != '0);
    end
  end

  // Events of the previous cycle, for reads that saw the cache before the event landed
  logic update_prev_r;
  dw_addr_t update_dw_prev_r;
  logic update_amo_prev_r;
  dw_addr_t update_amo_dw_prev_r;
  logic snoop_prev_r;
  dc_set_t snoop_set_prev_r;
  logic evict_prev_r;
  dc_set_t evict_set_prev_r;
  logic clear_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_prev_r <= 1'b0;
      update_amo_prev_r <= 1'b0;
      snoop_prev_r <= 1'b0;
      evict_prev_r <= 1'b0;
      clear_prev_r <= 1'b0;
    end else begin
      update_prev_r <= i_update.valid;
      update_amo_prev_r <= i_update_amo.valid;
      snoop_prev_r <= i_snoop_valid;
      evict_prev_r <= i_evict_valid;
      clear_prev_r <= i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    update_dw_prev_r <= i_update.dw;
    update_amo_dw_prev_r <= i_update_amo.dw;
    snoop_set_prev_r <= i_snoop_set;
    evict_set_prev_r <= i_evict_set;
  end

  function automatic logic touched(
      input dw_addr_t dw, input dc_set_t set, input logic update, input dw_addr_t update_dw,
      input logic update_amo, input dw_addr_t update_amo_dw, input logic snoop,
      input dc_set_t snoop_set, input logic evict, input dc_set_t evict_set, input logic clear);
    return (update && (update_dw == dw)) || (update_amo && (update_amo_dw == dw)) ||
        (snoop && (snoop_set == set)) || (evict && (evict_set == set)) || clear;
  endfunction

  // Fill guard, per load pipe. A read is poisoned by an event in its LS2 or LS3 cycle,
  // or in the cycle before its LS2, because a snoop changes the line state one cycle
  // after it is accepted and an AMO write can land in the read's LS1 cycle.
  logic [LD_PIPES-1:0] ls3_valid_r;
  dw_addr_t ls3_dw_r[LD_PIPES];
  dc_set_t ls3_set_r[LD_PIPES];
  logic [LD_PIPES-1:0] ls3_poison_r;
  logic [LD_PIPES-1:0] ls2_touched;
  logic [LD_PIPES-1:0] ls3_poisoned;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      dw_addr_t dw;
      dc_set_t  set;
      dw = i_ls2[p].pa[PA_WIDTH-1:DW_OFFSET_WIDTH];
      set = i_ls2[p].va[LINE_OFFSET_WIDTH+:DC_SET_WIDTH];
      ls2_touched[p] = touched(
        dw,
        set,
        i_update.valid,
        i_update.dw,
        i_update_amo.valid,
        i_update_amo.dw,
        i_snoop_valid,
        i_snoop_set,
        i_evict_valid,
        i_evict_set,
        i_clear
      ) || touched(
        dw,
        set,
        update_prev_r,
        update_dw_prev_r,
        update_amo_prev_r,
        update_amo_dw_prev_r,
        snoop_prev_r,
        snoop_set_prev_r,
        evict_prev_r,
        evict_set_prev_r,
        clear_prev_r
      );
      ls3_poisoned[p] = ls3_poison_r[p] || touched(
        ls3_dw_r[p],
        ls3_set_r[p],
        i_update.valid,
        i_update.dw,
        i_update_amo.valid,
        i_update_amo.dw,
        i_snoop_valid,
        i_snoop_set,
        i_evict_valid,
        i_evict_set,
        i_clear
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls3_valid_r  <= '0;
      ls3_poison_r <= '0;
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        ls3_valid_r[p]  <= i_ls2[p].valid;
        ls3_poison_r[p] <= ls2_touched[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ls3_dw_r[p]  <= i_ls2[p].pa[PA_WIDTH-1:DW_OFFSET_WIDTH];
      ls3_set_r[p] <= i_ls2[p].va[LINE_OFFSET_WIDTH+:DC_SET_WIDTH];
    end
  end

  // Fill source: a prefetch return, else a demand load when no prefetch engine runs
  vt_fill_t fill;
  logic [LD_PIPES-1:0] fill_pipe;
  logic fill_clean;
  dc_way_t fill_way;

  always_comb begin
    if (i_pf_fill.valid) begin
      fill = i_pf_fill;
    end else begin
      fill = i_demand_fill;
      fill.valid = i_demand_fill.valid && i_demand_enable;
    end

    fill_way = '0;
    for (int p = LD_PIPES - 1; p >= 0; p--) begin
      fill_pipe[p] = ls3_valid_r[p] && i_dc_ls3[p].valid && i_dc_ls3[p].granted &&
          i_dc_ls3[p].hit && (ls3_dw_r[p] == fill.dw);
      if (fill_pipe[p]) begin
        fill_way = i_dc_ls3[p].way;
      end
    end
    fill_clean = fill.valid && ((fill_pipe & ~ls3_poisoned) != '0);
  end

  assign o_pf_fill_taken = i_pf_fill.valid && fill_clean;

  // Allocation: the way holding the same doubleword, else an invalid way, else round robin
  vt_set_t alloc_set;
  vt_pa_t alloc_pa;
  logic [VT_WAYS-1:0] alloc_same;
  logic [VT_WAYS-1:0] alloc_free;
  vt_way_t alloc_way;
  logic alloc_by_victim;
  vt_entry_t alloc_entry;

  assign alloc_set = fill.dw[VT_SET_WIDTH-1:0];
  assign alloc_pa  = fill.dw[DW_ADDR_WIDTH-1:VT_SET_WIDTH];

  always_comb begin
    for (int w = 0; w < VT_WAYS; w++) begin
      alloc_same[w] = valid_r[entry_index(alloc_set, vt_way_t'(w))] &&
          (entry_r[entry_index(alloc_set, vt_way_t'(w))].pa == alloc_pa);
      alloc_free[w] = !valid_r[entry_index(alloc_set, vt_way_t'(w))];
    end

    alloc_way = victim_r[alloc_set];
    alloc_by_victim = 1'b1;
    for (int w = VT_WAYS - 1; w >= 0; w--) begin
      if (alloc_free[w]) begin
        alloc_way = vt_way_t'(w);
        alloc_by_victim = 1'b0;
      end
    end
    for (int w = VT_WAYS - 1; w >= 0; w--) begin
      if (alloc_same[w]) begin
        alloc_way = vt_way_t'(w);
        alloc_by_victim = 1'b0;
      end
    end

    alloc_entry = '{
        hash: vt_hash(fill.va[VA_WIDTH-1:VT_TAG_LSB]),
        pa: alloc_pa,
        colour: fill.va[PAGE_OFFSET_WIDTH+:COLOUR_WIDTH],
        way: fill_way,
        data: fill.data
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < VT_SETS; s++) begin
        victim_r[s] <= '0;
      end
    end else if (fill_clean && alloc_by_victim) begin
      victim_r[alloc_set] <= victim_r[alloc_set] + 1'b1;
    end
  end

  // Entry next state: invalidations, then store bytes, then allocation
  logic [ENTRIES-1:0] valid_nxt;
  vt_entry_t [ENTRIES-1:0] entry_nxt;

  always_comb begin
    for (int s = 0; s < VT_SETS; s++) begin
      for (int w = 0; w < VT_WAYS; w++) begin
        vt_index_t e;
        dc_set_t cache_set;
        logic update_hit;
        logic update_amo_hit;
        e = entry_index(vt_set_t'(s), vt_way_t'(w));
        cache_set =
            entry_cache_set(entry_r[e].colour, entry_r[e].pa[SET_LOW_WIDTH-2:0], vt_set_t'(s));
        valid_nxt[e] = valid_r[e];
        entry_nxt[e] = entry_r[e];

        if (i_clear || (i_snoop_valid && (i_snoop_set == cache_set)) ||
            (i_evict_valid && (i_evict_set == cache_set) && (i_evict_way == entry_r[e].way))) begin
          valid_nxt[e] = 1'b0;
        end

        update_hit = i_update.valid && (i_update.dw == {entry_r[e].pa, vt_set_t'(s)});
        update_amo_hit = i_update_amo.valid && (i_update_amo.dw == {entry_r[e].pa, vt_set_t'(s)});
        if (update_hit && update_amo_hit) begin
          // Two writes to one doubleword in a cycle have no order we can trust
          valid_nxt[e] = 1'b0;
        end else begin
          for (int b = 0; b < DW_BYTES; b++) begin
            if (update_hit && i_update.mask[b]) begin
              entry_nxt[e].data[b*BYTE_BITS+:BYTE_BITS] = i_update.data[b*BYTE_BITS+:BYTE_BITS];
            end
            if (update_amo_hit && i_update_amo.mask[b]) begin
              entry_nxt[e].data[b*BYTE_BITS+:BYTE_BITS] = i_update_amo.data[b*BYTE_BITS+:BYTE_BITS];
            end
          end
        end

        if (fill_clean && (alloc_set == vt_set_t'(s)) && (alloc_way == vt_way_t'(w))) begin
          valid_nxt[e] = 1'b1;
          entry_nxt[e] = alloc_entry;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_r[e] <= entry_nxt[e];
    end
  end

  // The guard takes the hit and its way from the cache result, the data comes with the fill
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_dc_ls3[0].fill_race, i_dc_ls3[0].state, i_dc_ls3[0].data,
                           i_dc_ls3[1].fill_race, i_dc_ls3[1].state, i_dc_ls3[1].data};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // No two valid entries of a set hold one physical doubleword
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int s = 0; s < VT_SETS; s++) begin
      for (int w = 0; w < VT_WAYS; w++) begin
        for (int v = w + 1; v < VT_WAYS; v++) begin
          if (valid_r[entry_index(
                  vt_set_t'(s), vt_way_t'(w)
              )] && valid_r[entry_index(
                  vt_set_t'(s), vt_way_t'(v)
              )] && (entry_r[entry_index(
                  vt_set_t'(s), vt_way_t'(w)
              )].pa == entry_r[entry_index(
                  vt_set_t'(s), vt_way_t'(v)
              )].pa)) begin
            duplicate = 1'b1;
          end
        end
      end
    end
  end

  a_one_entry_per_doubleword :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !duplicate);
  a_fill_from_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill.valid |-> fill_pipe != '0);
  a_fill_va_matches_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill.valid |-> fill.va[VT_TAG_LSB-1:VT_SET_LSB] == alloc_set);
  a_one_fill_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_pf_fill.valid && i_demand_fill.valid && i_demand_enable));
  a_cleared_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_prev_r |-> valid_r == '0);
`endif

endmodule
