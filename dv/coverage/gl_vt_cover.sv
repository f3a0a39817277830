// Cover points of the test plan in the value table

module gl_vt_cover #(
    parameter int DEC_LOADS = 2,
    parameter int VA_WIDTH = 48,
    parameter int DW_WIDTH = 53,
    parameter int SET_WIDTH = 8,
    parameter int VT_SET_WIDTH = 4,
    parameter int VT_WAYS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [DEC_LOADS-1:0] i_lookup_valid,
    input logic [VA_WIDTH-1:0] i_lookup_va[DEC_LOADS],
    input logic [DEC_LOADS-1:0] o_lookup_hit,
    input logic pf_fill_valid,
    input logic [VA_WIDTH-1:0] pf_fill_va,
    input logic [DW_WIDTH-1:0] pf_fill_dw,
    input logic o_pf_fill_taken,
    input logic demand_fill_valid,
    input logic i_demand_enable,
    input logic update_valid,
    input logic update_amo_valid,
    input logic i_snoop_valid,
    input logic [SET_WIDTH-1:0] i_snoop_set,
    input logic i_evict_valid,
    input logic [SET_WIDTH-1:0] i_evict_set,
    input logic i_clear,

    input logic [DEC_LOADS-1:0] read_enable,
    input logic [VT_SET_WIDTH+$clog2(VT_WAYS)-1:0] read_row[DEC_LOADS],
    input logic write_enable,
    input logic [VT_SET_WIDTH+$clog2(VT_WAYS)-1:0] write_row,
    input logic fill_clean,
    input logic fill_holds_bus,
    input logic [VT_SET_WIDTH-1:0] alloc_set,
    input logic [$clog2(VT_WAYS)-1:0] alloc_way,
    input logic [VT_SET_WIDTH-1:0] update_set,
    input logic [VT_WAYS-1:0] update_ways
);

  default clocking @(posedge i_clk);
  endclocking

  // Cache set of the prefetch fill: colour from the virtual address, the rest from the physical
  logic [SET_WIDTH-1:0] fill_set;
  logic [SET_WIDTH-1:0] fill_set_r;
  logic fill_valid_r;
  assign fill_set = {pf_fill_va[13:12], pf_fill_dw[8:3]};
  always_ff @(posedge i_clk) begin
    fill_valid_r <= i_rst_n && pf_fill_valid;
    fill_set_r <= fill_set;
  end

  logic evict_meets_lookup;
  always_comb begin
    evict_meets_lookup = 1'b0;
    for (int l = 0; l < DEC_LOADS; l++) begin
      if (i_evict_valid && i_lookup_valid[l] && i_lookup_va[l][13:6] == i_evict_set) evict_meets_lookup = 1'b1;
    end
  end

  // A lookup of a row that the write bus takes at the edge that samples the read
  logic lookup_row_written;
  always_comb begin
    lookup_row_written = 1'b0;
    for (int l = 0; l < DEC_LOADS; l++) begin
      if (read_enable[l] && write_enable && read_row[l] == write_row) lookup_row_written = 1'b1;
    end
  end

  // A store's update beside an allocation, on the updated entry's way or on another
  logic update_beside_alloc;
  logic update_alloc_same_way;
  assign update_beside_alloc = fill_clean && update_ways != '0;
  assign update_alloc_same_way = update_beside_alloc && alloc_set == update_set && update_ways[alloc_way];

  c_lookup_hit: cover property (disable iff (!i_rst_n) o_lookup_hit != '0);
  c_prefetch_fill_taken: cover property (disable iff (!i_rst_n) pf_fill_valid && o_pf_fill_taken);
  c_prefetch_fill_waits: cover property (disable iff (!i_rst_n) pf_fill_valid && !o_pf_fill_taken);
  c_demand_fill: cover property (disable iff (!i_rst_n) demand_fill_valid && i_demand_enable);
  c_store_update_beside_fill: cover property (disable iff (!i_rst_n)
      update_valid && (pf_fill_valid || (demand_fill_valid && i_demand_enable)));
  c_atomic_update: cover property (disable iff (!i_rst_n) update_amo_valid);
  c_snoop_meets_prefetch_fill: cover property (disable iff (!i_rst_n)
      i_snoop_valid && ((pf_fill_valid && i_snoop_set == fill_set) || (fill_valid_r && i_snoop_set == fill_set_r)));
  c_evict_meets_lookup: cover property (disable iff (!i_rst_n) evict_meets_lookup);
  c_clear: cover property (disable iff (!i_rst_n) i_clear);
  c_lookup_row_written: cover property (disable iff (!i_rst_n) lookup_row_written);
  c_update_alloc_same_way: cover property (disable iff (!i_rst_n) update_alloc_same_way);
  c_update_alloc_other_way: cover property (disable iff (!i_rst_n) update_beside_alloc && !update_alloc_same_way);
  c_update_beside_dropped_fill: cover property (disable iff (!i_rst_n)
      update_ways != '0 && fill_holds_bus && !fill_clean);

endmodule

bind gl_vt gl_vt_cover #(
    .DEC_LOADS(DEC_LOADS),
    .VA_WIDTH(VA_WIDTH),
    .DW_WIDTH(DW_ADDR_WIDTH),
    .SET_WIDTH(DC_SET_WIDTH),
    .VT_SET_WIDTH(VT_SET_WIDTH),
    .VT_WAYS(VT_WAYS)
) u_cover (
    .*,
    .pf_fill_valid(i_pf_fill.valid),
    .pf_fill_va(i_pf_fill.va),
    .pf_fill_dw(i_pf_fill.dw),
    .demand_fill_valid(i_demand_fill.valid),
    .update_valid(i_update.valid),
    .update_amo_valid(i_update_amo.valid)
);
