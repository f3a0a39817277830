// The value table holds the doublewords that predicted loads will read, and a lookup finds them by
// the predicted virtual address and a hashed tag. Tags, physical addresses and cache locations sit
// in flops, where committed stores, snoops and evictions match them, and the data sits in one
// register-file macro per lookup lane. Prefetch returns and demand loads allocate entries, and a
// fill is taken only if nothing touched its doubleword since the load pipe read it.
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

    // Hit data, one cycle later
    output xlen_t o_lookup_data[DEC_LOADS],

    // Prefetch candidate probes
    input vaddr_t i_probe_va[DEC_LOADS],
    output logic [DEC_LOADS-1:0] o_probe_hit,

    // Load pipes in LS2 and LS3
    input ls2_t i_ls2[LD_PIPES],
    input dc_ls3_t i_dc_ls3[LD_PIPES],

    // Allocation by prefetch return or by demand load
    input vt_fill_t i_pf_fill,
    output logic o_pf_fill_taken,
    input logic i_demand_offered,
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

  // Cache set bits in an entry's address
  localparam int PA_SET_WIDTH = SET_LOW_WIDTH - 1;

  if (ENTRIES != VT_ENTRIES || VT_SETS != (1 << VT_SET_WIDTH) || VT_WAYS != (1 << VT_WAY_WIDTH))
  begin : g_size_check
    $error("gl_vt: table geometry does not match the shared parameters");
  end

  typedef logic [VT_SET_WIDTH+VT_WAY_WIDTH-1:0] vt_index_t;

  function automatic vt_index_t entry_index(input vt_set_t set, input vt_way_t way);
    return {set, way};
  endfunction

  // Cache set of an entry
  function automatic dc_set_t entry_cache_set(
      input colour_t colour, input logic [PA_SET_WIDTH-1:0] pa_low, input vt_set_t set);
    return {colour, pa_low, set[VT_SET_WIDTH-1]};
  endfunction

  // Table
  logic [ENTRIES-1:0] valid_r;
  // Packed, so synthesis keeps the entries as flops rather than inferring a memory
  vt_entry_t [ENTRIES-1:0] entry_r;
  vt_way_t victim_r[VT_SETS];

  // Data write bus
  logic write_enable;
  vt_index_t write_row;
  xlen_t write_data;
  xlen_t write_bits;

  // Hashed tag match per way
  function automatic logic [VT_WAYS-1:0] way_hits(input va_dw_t dw);
    vt_set_t  set;
    vt_hash_t hash;
    set  = dw[VT_SET_WIDTH-1:0];
    hash = vt_hash(dw[VA_WIDTH-DW_OFFSET_WIDTH-1:VT_SET_WIDTH]);
    for (int w = 0; w < VT_WAYS; w++) begin
      way_hits[w] = valid_r[entry_index(set, vt_way_t'(w))] &&
          (entry_r[entry_index(set, vt_way_t'(w))].hash == hash);
    end
  endfunction

  function automatic vt_way_t lowest_way(input logic [VT_WAYS-1:0] ways);
    lowest_way = '0;
    for (int w = VT_WAYS - 1; w >= 0; w--) begin
      if (ways[w]) begin
        lowest_way = vt_way_t'(w);
      end
    end
  endfunction

  // Lookups and probes
  logic [DEC_LOADS-1:0] read_enable;
  vt_index_t read_row[DEC_LOADS];
  vt_set_t read_set[DEC_LOADS];

  always_comb begin
    for (int l = 0; l < DEC_LOADS; l++) begin
      vt_set_t set;
      logic [VT_WAYS-1:0] ways;
      set = i_lookup_va[l][VT_TAG_LSB-1:VT_SET_LSB];
      ways = way_hits(i_lookup_va[l][VA_WIDTH-1:DW_OFFSET_WIDTH]);
      read_set[l] = set;
      read_row[l] = entry_index(set, lowest_way(ways));
      read_enable[l] = i_lookup_valid[l] && (ways != '0);
      o_probe_hit[l] = (way_hits(i_probe_va[l][VA_WIDTH-1:DW_OFFSET_WIDTH]) != '0);
    end
  end

  // Data, one copy per lookup lane
  for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_data
    gl_ram_1r1w #(
        .DEPTH(ENTRIES),
        .WIDTH(XLEN),
        .MACRO_64X64(1'b1)
    ) u_data (
        .i_clk  (i_clk),
        .i_re   (read_enable[lane]),
        .i_raddr(read_row[lane]),
        .o_rdata(o_lookup_data[lane]),
        .i_we   (write_enable),
        .i_waddr(write_row),
        .i_wdata(write_data),
        .i_wmask(write_bits)
    );
  end

  // Update record
  // The store buffer's and the atomic unit's records never meet, because an atomic starts with the
  // store buffer empty and no younger store commits before it completes.
  vt_update_t update;
  vt_pa_t update_pa;

  assign update = i_update.valid ? i_update : i_update_amo;
  assign update_pa = update.dw[DW_ADDR_WIDTH-1:VT_SET_WIDTH];

  // Events of the cycle before
  logic update_prev_r;
  dw_addr_t update_dw_prev_r;
  logic snoop_prev_r;
  dc_set_t snoop_set_prev_r;
  logic clear_prev_r;

  // Register the eviction, to keep the MSHR allocation off the entries' next state. The line is
  // gone from the L1D by then, but the entry's data is still the committed value, because stores
  // update the table by physical address.
  logic evict_r;
  dc_set_t evict_set_r;
  dc_way_t evict_way_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_prev_r <= 1'b0;
      snoop_prev_r <= 1'b0;
      evict_r <= 1'b0;
      clear_prev_r <= 1'b0;
    end else begin
      update_prev_r <= update.valid;
      snoop_prev_r <= i_snoop_valid;
      evict_r <= i_evict_valid;
      clear_prev_r <= i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    update_dw_prev_r <= update.dw;
    snoop_set_prev_r <= i_snoop_set;
    evict_set_r <= i_evict_set;
    evict_way_r <= i_evict_way;
  end

  function automatic logic touched(input dw_addr_t dw, input dc_set_t set, input logic update_valid,
                                   input dw_addr_t update_dw, input logic snoop,
                                   input dc_set_t snoop_set, input logic evict,
                                   input dc_set_t evict_set, input logic clear);
    return (update_valid && (update_dw == dw)) || (snoop && (snoop_set == set)) ||
        (evict && (evict_set == set)) || clear;
  endfunction

  // Fill guard, per load pipe
  // A read is poisoned by an event in its LS2 or LS3 cycle, and also in the cycle before its LS2,
  // because a snoop changes the line state one cycle after it is accepted. The eviction and an
  // atomic's update record reach us a cycle after the cache changed, and the same window still
  // covers them.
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
        dw, set, update.valid, update.dw, i_snoop_valid, i_snoop_set, evict_r, evict_set_r, i_clear
      ) || touched(
        dw,
        set,
        update_prev_r,
        update_dw_prev_r,
        snoop_prev_r,
        snoop_set_prev_r,
        1'b0,
        evict_set_r,
        clear_prev_r
      );
      ls3_poisoned[p] = ls3_poison_r[p] || touched(
        ls3_dw_r[p],
        ls3_set_r[p],
        update.valid,
        update.dw,
        i_snoop_valid,
        i_snoop_set,
        evict_r,
        evict_set_r,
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

  // Fill source, prefetch first
  // A demand fill is possible from its offer on, before its valid. Only the macros' write enable and
  // the entries wait for the clean fill, and the write row, data and mask follow the possible one.
  vt_fill_t fill;
  logic fill_possible;
  logic [LD_PIPES-1:0] fill_pipe;
  logic fill_clean;
  dc_way_t fill_way;

  assign fill_possible = i_pf_fill.valid || (i_demand_offered && i_demand_enable);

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

  // Allocation: same doubleword, free way, round robin
  vt_set_t alloc_set;
  vt_pa_t alloc_pa;
  logic [VT_WAYS-1:0] alloc_same;
  logic [VT_WAYS-1:0] alloc_free;
  vt_way_t alloc_way;
  logic alloc_by_victim;
  vt_hash_t alloc_hash;
  colour_t alloc_colour;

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

    alloc_hash   = vt_hash(fill.va[VA_WIDTH-1:VT_TAG_LSB]);
    alloc_colour = fill.va[PAGE_OFFSET_WIDTH+:COLOUR_WIDTH];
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

  // Update way
  vt_set_t update_set;
  logic [VT_WAYS-1:0] update_ways;
  vt_way_t update_way;

  assign update_set = update.dw[VT_SET_WIDTH-1:0];

  always_comb begin
    for (int w = 0; w < VT_WAYS; w++) begin
      update_ways[w] = update.valid && valid_r[entry_index(update_set, vt_way_t'(w))] &&
          (entry_r[entry_index(update_set, vt_way_t'(w))].pa == update_pa);
    end
  end

  assign update_way = lowest_way(update_ways);

  // Write bus, allocation first
  // A possible fill holds the bus whether or not it is written, and the update beside it is
  // dropped, because the mask cannot wait for the fill's valid. An update of the fill's own
  // doubleword keeps the bus, since the fill guard always drops that fill.
  logic fill_holds_bus;

  assign fill_holds_bus = fill_possible && !(update.valid && (update.dw == fill.dw));

  always_comb begin
    write_enable = fill_clean || ((update_ways != '0) && !fill_holds_bus);
    write_row = fill_holds_bus ? entry_index(alloc_set, alloc_way) :
        entry_index(update_set, update_way);
    write_data = fill_holds_bus ? fill.data : update.data;
    for (int b = 0; b < DW_BYTES; b++) begin
      write_bits[b*BYTE_BITS+:BYTE_BITS] = {BYTE_BITS{fill_holds_bus || update.mask[b]}};
    end
  end

  // Lookup hits
  // A lookup misses when a fill is possible in its set or an update hits its row, because the
  // macro's data is undefined when the write bus takes the row at the read's sampling edge. The
  // fill counts whether or not it is written, since its write and way settle too late for the hit.
  always_comb begin
    for (int l = 0; l < DEC_LOADS; l++) begin
      logic fill_meets;
      logic update_meets;
      fill_meets = fill_possible && (alloc_set == read_set[l]);
      update_meets = (update_ways != '0) && (entry_index(update_set, update_way) == read_row[l]);
      o_lookup_hit[l] = read_enable[l] && !i_clear && !fill_meets && !update_meets;
    end
  end

  // Set and way decodes
  logic [VT_SETS-1:0] update_set_hit;
  logic [VT_SETS-1:0] alloc_set_hit;
  logic [VT_WAYS-1:0] alloc_way_hit;

  always_comb begin
    for (int s = 0; s < VT_SETS; s++) begin
      update_set_hit[s] = (update_set == vt_set_t'(s));
      alloc_set_hit[s]  = fill_clean && (alloc_set == vt_set_t'(s));
    end
    for (int w = 0; w < VT_WAYS; w++) begin
      alloc_way_hit[w] = (alloc_way == vt_way_t'(w));
    end
  end

  // Entry next state
  // An update that loses the write bus to a possible fill invalidates its entry instead of writing
  // it. The allocation wins over every invalidation of the entry it writes.
  logic [ENTRIES-1:0] valid_nxt;
  vt_entry_t [ENTRIES-1:0] entry_nxt;
  logic [ENTRIES-1:0] alloc_write;
  logic [ENTRIES-1:0] update_write;

  always_comb begin
    for (int s = 0; s < VT_SETS; s++) begin
      for (int w = 0; w < VT_WAYS; w++) begin
        vt_index_t e;
        dc_set_t cache_set;
        logic update_hit;
        logic lost;
        e = entry_index(vt_set_t'(s), vt_way_t'(w));
        cache_set =
            entry_cache_set(entry_r[e].colour, entry_r[e].pa[PA_SET_WIDTH-1:0], vt_set_t'(s));

        update_hit = update_set_hit[s] && update_ways[w];
        alloc_write[e] = alloc_set_hit[s] && alloc_way_hit[w];
        update_write[e] = update_hit && !fill_holds_bus;

        lost = i_clear || (i_snoop_valid && (i_snoop_set == cache_set)) ||
            (evict_r && (evict_set_r == cache_set) && (evict_way_r == entry_r[e].way)) ||
            (update_hit && fill_holds_bus);
        valid_nxt[e] = alloc_write[e] || (valid_r[e] && !lost);

        entry_nxt[e] = entry_r[e];
        if (alloc_write[e]) begin
          entry_nxt[e].hash = alloc_hash;
          entry_nxt[e].pa = alloc_pa;
          entry_nxt[e].colour = alloc_colour;
          entry_nxt[e].way = fill_way;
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

  // The fill brings its own data, and the guard needs only the hit and way
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_dc_ls3[0].fill_race, i_dc_ls3[0].state, i_dc_ls3[0].data,
                           i_dc_ls3[1].fill_race, i_dc_ls3[1].state, i_dc_ls3[1].data};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Duplicate doublewords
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
  a_demand_fill_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_demand_fill.valid |-> i_demand_offered);
  a_fill_from_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill.valid |-> fill_pipe != '0);
  a_fill_va_matches_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill.valid |-> fill.va[VT_TAG_LSB-1:VT_SET_LSB] == alloc_set);
  a_one_fill_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_pf_fill.valid && i_demand_offered && i_demand_enable));
  a_cleared_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_prev_r |-> valid_r == '0);

  // One data write bus
  a_one_write_per_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc_write & update_write) == '0);
  a_one_entry_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(alloc_write));
  a_update_entry_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(update_write & valid_r));
  a_update_needs_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (update_write & ~valid_r) == '0);

  a_write_row_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_enable |-> (alloc_write[write_row] || update_write[write_row]));
  a_write_mask_full_for_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_clean |-> write_bits == '1);
  a_fill_holds_bus_when_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_clean |-> fill_holds_bus);

  // Hit rows not written, checked on the entry decodes
  for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_lane_checks
    a_hit_row_not_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_lookup_hit[lane] |-> !(alloc_write[read_row[lane]] || update_write[read_row[lane]]));
    a_hit_reads_macro :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_hit[lane] |-> read_enable[lane]);
  end

  // Doubleword held in the table
  function automatic logic dw_held(input dw_addr_t dw);
    logic held;
    held = 1'b0;
    for (int w = 0; w < VT_WAYS; w++) begin
      vt_index_t e;
      e = entry_index(dw[VT_SET_WIDTH-1:0], vt_way_t'(w));
      if (valid_r[e] && (entry_r[e].pa == dw[DW_ADDR_WIDTH-1:VT_SET_WIDTH])) begin
        held = 1'b1;
      end
    end
    return held;
  endfunction

  logic collision_r;
  dw_addr_t collision_dw_r;

  always_ff @(posedge i_clk) begin
    collision_r <= i_rst_n && fill_holds_bus && update.valid;
    collision_dw_r <= update.dw;
  end

  logic collision_dw_held;

  assign collision_dw_held = dw_held(collision_dw_r);

  a_one_update_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_update.valid && i_update_amo.valid));
  a_update_beside_fill_leaves_no_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) collision_r |-> !collision_dw_held);

  // Fills beside an eviction
  dc_set_t fill_cache_set;

  assign fill_cache_set = entry_cache_set(alloc_colour, alloc_pa[PA_SET_WIDTH-1:0], alloc_set);

  a_no_fill_beside_eviction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_clean |-> !(evict_r && (evict_set_r == fill_cache_set)));

  logic evicted_r;
  dc_set_t evicted_set_r;
  dc_way_t evicted_way_r;
  logic evicted_held;

  always_ff @(posedge i_clk) begin
    evicted_r <= i_rst_n && evict_r;
    evicted_set_r <= evict_set_r;
    evicted_way_r <= evict_way_r;
  end

  always_comb begin
    evicted_held = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_r[e] && (entry_r[e].way == evicted_way_r) && (entry_cache_set(
              entry_r[e].colour, entry_r[e].pa[PA_SET_WIDTH-1:0], vt_set_t'(e >> VT_WAY_WIDTH)
          ) == evicted_set_r)) begin
        evicted_held = 1'b1;
      end
    end
  end

  a_evicted_entry_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evicted_r |-> !evicted_held);
`endif

endmodule
