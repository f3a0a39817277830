// The L1 data cache holds 64 KiB in 4 ways of 64-byte lines, indexed by VA[13:6]
// with the colour VA[13:12] above the page offset. Data sits in eight one-port
// banks on VA[5:3] and tags in three one-port copies, while line state and PLRU
// live in flops. Each cycle the arbiter shares the banks between a fill beat, the
// line engine (evictions and snoop data), two loads and the store-buffer drain.
module gl_dc
  import gl_pkg::*;
  import gl_dc_pkg::*;
#(
    parameter int SETS = DC_SETS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Load pipes with the LS0 bank request, LS2 physical address and LS3
    // result. A load from the fill takes no bank, and the port defaults low
    // where nothing sends one.
    input dc_ls0_req_t i_ls0_req[LD_PIPES],
    input logic [LD_PIPES-1:0] i_ls0_from_fill = '0,
    input logic [LD_PIPES-1:0] i_ls0_prefetch = '0,
    input ls2_t i_ls2[LD_PIPES],
    output dc_ls3_t o_ls3[LD_PIPES],

    // Store-buffer drain: line lookup on the write-side tag copy
    input logic i_drain_lookup_valid,
    input line_addr_t i_drain_lookup_line,
    input colour_t i_drain_lookup_colour,
    output logic o_drain_lookup_grant,
    output logic o_drain_lookup_rsp_valid,
    output logic o_drain_lookup_rsp_hit,
    output dc_way_t o_drain_lookup_rsp_way,
    output line_state_e o_drain_lookup_rsp_state,

    // Store-buffer drain: bank read or write of one doubleword
    input logic i_drain_bank_valid,
    input logic i_drain_bank_write,
    input logic i_drain_bank_urgent,
    input dc_set_t i_drain_bank_set,
    input dc_way_t i_drain_bank_way,
    input dc_bank_t i_drain_bank_bank,
    input xlen_t i_drain_bank_wdata,
    output logic o_drain_bank_grant,
    output logic o_drain_bank_wr_ok,
    output logic o_drain_rdata_valid,
    output xlen_t o_drain_rdata,

    // Lines pinned by the store buffer
    input logic [SBUF_LINES-1:0] i_pin_valid,
    input dc_set_t i_pin_set[SBUF_LINES],
    input dc_way_t i_pin_way[SBUF_LINES],

    // Way of the LR reservation during its snoop hold-off
    input logic i_resv_hold,
    input dc_set_t i_resv_set,
    input dc_way_t i_resv_way,

    // Victim sets in LS3, checked victims in LS4 and the allocation
    input dc_set_t i_victim_set[VICTIM_REQS],
    output logic [VICTIM_REQS-1:0] o_victim_valid,
    output dc_way_t o_victim_way[VICTIM_REQS],
    output line_state_e o_victim_state[VICTIM_REQS],
    input logic i_alloc_valid,
    input dc_set_t i_alloc_set,
    input dc_way_t i_alloc_way,
    input logic i_alloc_writeback,
    input wbb_id_t i_alloc_wbb_id,
    output logic o_victim_data_valid,
    output wbb_id_t o_victim_data_wbb_id,
    output dc_tag_t o_victim_data_tag,
    output line_data_t o_victim_data,

    // Ways reserved by MSHRs
    input logic [MSHR_NUM-1:0] i_mshr_way_valid,
    input dc_set_t i_mshr_way_set[MSHR_NUM],
    input dc_way_t i_mshr_way_way[MSHR_NUM],

    // Fill beats, of which a data-less one (Grant to an Upgrade) only sets the
    // state
    input fill_t i_fill,
    input logic  i_fill_no_data,

    // Snoop lookup
    input logic i_snp_valid,
    input l2_snp_op_e i_snp_op,
    input line_addr_t i_snp_line,
    input colour_t i_snp_colour,
    output logic o_snp_ready,
    output logic o_snp_rsp_valid,
    output line_state_e o_snp_rsp_state,
    output logic o_snp_rsp_has_data,
    output line_data_t o_snp_rsp_data,

    // A line left the L1, and a leaving line is in flight
    output line_left_t o_line_left,
    output logic o_line_leave_pending
);

  // Fill beat
  logic fill_data;
  logic tag_write;
  line_ref_t fill_state;

  assign fill_data = i_fill.valid && !i_fill_no_data;
  assign tag_write = fill_data && i_fill.last;
  assign fill_state.valid = i_fill.valid && i_fill.last;
  assign fill_state.set = i_fill.set;
  assign fill_state.way = i_fill.way;

  // Loads that use the arrays
  dc_ls0_req_t array_req[LD_PIPES];

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      array_req[p] = i_ls0_req[p];
      array_req[p].valid = i_ls0_req[p].valid && !i_ls0_from_fill[p];
    end
  end

  // Arbitration
  logic [LD_PIPES-1:0] load_grant;
  logic [LD_PIPES-1:0] load_tag_grant;
  logic op_valid;
  dc_set_t op_set;
  dc_way_t op_way;
  logic op_need_tag;
  half_mask_t op_need_half;
  logic op_tag_grant;
  half_mask_t op_half_grant;
  logic snp_allowed;
  logic drain_grant;

  gl_dc_arb u_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ls0_req(array_req),
      .i_ls0_prefetch(i_ls0_prefetch),
      .o_load_grant(load_grant),
      .o_load_tag_grant(load_tag_grant),
      .i_fill_data(fill_data),
      .i_fill_beat(i_fill.beat),
      .i_fill_way(i_fill.way),
      .i_tag_write(tag_write),
      .i_op_valid(op_valid),
      .i_op_way(op_way),
      .i_op_need_tag(op_need_tag),
      .i_op_need_half(op_need_half),
      .o_op_tag_grant(op_tag_grant),
      .o_op_half_grant(op_half_grant),
      .i_snp_valid(i_snp_valid),
      .i_snp_allowed(snp_allowed),
      .o_snp_ready(o_snp_ready),
      .i_lookup_valid(i_drain_lookup_valid),
      .o_lookup_grant(o_drain_lookup_grant),
      .i_drain_valid(i_drain_bank_valid),
      .i_drain_urgent(i_drain_bank_urgent),
      .i_drain_bank(i_drain_bank_bank),
      .o_drain_grant(drain_grant)
  );

  // Write-side tag lookups: a snoop, else the drain
  logic snp_accept;
  dc_set_t snp_set;
  logic lookup_read;
  dc_set_t lookup_set;

  assign snp_accept  = i_snp_valid && o_snp_ready;
  assign lookup_read = snp_accept || o_drain_lookup_grant;
  assign lookup_set  = snp_accept ? snp_set : line_set(i_drain_lookup_line, i_drain_lookup_colour);

  // Drain bank access, where a write needs E or M and no snoop on the set
  logic drain_owned;
  logic drain_hold;
  logic drain_read;
  logic drain_write;
  line_ref_t drain_dirty;
  logic drain_rdata_valid_r;
  dc_bank_t drain_rdata_bank_r;
  dc_way_t drain_rdata_way_r;
  xlen_t data_rdata[DC_BANKS][DC_WAYS];

  assign drain_read = drain_grant && !i_drain_bank_write;
  assign drain_write = drain_grant && i_drain_bank_write && drain_owned && !drain_hold;
  assign o_drain_bank_grant = drain_grant;
  assign o_drain_bank_wr_ok = drain_write;
  assign drain_dirty.valid = drain_write;
  assign drain_dirty.set = i_drain_bank_set;
  assign drain_dirty.way = i_drain_bank_way;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_rdata_valid_r <= 1'b0;
    end else begin
      drain_rdata_valid_r <= drain_read;
    end
  end

  always_ff @(posedge i_clk) begin
    drain_rdata_bank_r <= i_drain_bank_bank;
    drain_rdata_way_r  <= i_drain_bank_way;
  end

  assign o_drain_rdata_valid = drain_rdata_valid_r;
  assign o_drain_rdata = data_rdata[drain_rdata_bank_r][drain_rdata_way_r];

  // Arrays
  dc_tag_t tag_rdata[TAG_COPIES][DC_WAYS];

  gl_dc_data #(
      .SETS(SETS)
  ) u_data (
      .i_clk(i_clk),
      .i_fill_write(fill_data),
      .i_fill_set(i_fill.set),
      .i_fill_way(i_fill.way),
      .i_fill_beat(i_fill.beat),
      .i_fill_data(i_fill.data),
      .i_op_half_grant(op_half_grant),
      .i_op_set(op_set),
      .i_op_way(op_way),
      .i_load_grant(load_grant),
      .i_load_req(array_req),
      .i_drain_read(drain_read),
      .i_drain_write(drain_write),
      .i_drain_set(i_drain_bank_set),
      .i_drain_way(i_drain_bank_way),
      .i_drain_bank(i_drain_bank_bank),
      .i_drain_wdata(i_drain_bank_wdata),
      .o_rdata(data_rdata)
  );

  gl_dc_tags #(
      .SETS(SETS)
  ) u_tags (
      .i_clk(i_clk),
      .i_tag_write(tag_write),
      .i_fill_set(i_fill.set),
      .i_fill_way(i_fill.way),
      .i_fill_tag(i_fill.tag),
      .i_load_grant(load_tag_grant),
      .i_load_req(array_req),
      .i_op_tag_grant(op_tag_grant),
      .i_op_set(op_set),
      .i_op_way(op_way),
      .i_lookup_read(lookup_read),
      .i_lookup_set(lookup_set),
      .o_rdata(tag_rdata)
  );

  // Load pipes
  dc_set_t load_state_set[LD_PIPES];
  set_state_t load_state[LD_PIPES];
  line_ref_t load_touch[LD_PIPES];

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_load
    gl_dc_load u_load (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_set(i_ls0_req[p].set),
        .i_bank(i_ls0_req[p].bank),
        .i_grant(load_grant[p]),
        .i_tag_grant(load_tag_grant[p]),
        .i_from_fill(i_ls0_req[p].valid && i_ls0_from_fill[p]),
        .i_fill_valid(fill_data),
        .i_fill_set(i_fill.set),
        .i_fill_beat(i_fill.beat),
        .i_fill_way(i_fill.way),
        .i_fill_tag(i_fill.tag),
        .i_fill_data(i_fill.data),
        .i_tag_rdata(tag_rdata[p]),
        .i_data_rdata(data_rdata),
        .i_ls2(i_ls2[p]),
        .o_ls2_set(load_state_set[p]),
        .i_ls2_state(load_state[p]),
        .i_tag_write(tag_write),
        .i_tag_write_set(i_fill.set),
        .o_ls3(o_ls3[p]),
        .o_touch(load_touch[p])
    );
  end

  // Drain lookup, with tags out in c+1 and state from the flops in c+2
  logic lookup1_valid_r;
  dc_set_t lookup1_set_r;
  dc_tag_t lookup1_tag_r;
  way_mask_t lookup1_match;
  logic lookup2_valid_r;
  dc_set_t lookup2_set_r;
  way_mask_t lookup2_match_r;
  set_state_t lookup2_state;
  way_mask_t lookup2_hit_ways;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup1_valid_r <= 1'b0;
      lookup2_valid_r <= 1'b0;
    end else begin
      lookup1_valid_r <= o_drain_lookup_grant;
      lookup2_valid_r <= lookup1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lookup1_set_r   <= line_set(i_drain_lookup_line, i_drain_lookup_colour);
    lookup1_tag_r   <= line_tag(i_drain_lookup_line);
    lookup2_set_r   <= lookup1_set_r;
    lookup2_match_r <= lookup1_match;
  end

  // A way filled while its old tag was being compared must not hit
  always_comb begin
    for (int w = 0; w < DC_WAYS; w++) begin
      lookup1_match[w] = tag_rdata[TAG_COPY_WRITE][w] == lookup1_tag_r &&
          !(tag_write && i_fill.set == lookup1_set_r && i_fill.way == dc_way_t'(w));
    end
  end

  assign lookup2_hit_ways = lookup2_match_r & lookup2_state.valid;
  assign o_drain_lookup_rsp_valid = lookup2_valid_r;
  assign o_drain_lookup_rsp_hit = (lookup2_hit_ways != '0);
  assign o_drain_lookup_rsp_way = way_encode(lookup2_hit_ways);

  line_ref_t lookup_hit;

  assign lookup_hit.valid = lookup2_valid_r && o_drain_lookup_rsp_hit;
  assign lookup_hit.set   = lookup2_set_r;
  assign lookup_hit.way   = o_drain_lookup_rsp_way;

  always_comb begin
    o_drain_lookup_rsp_state = LINE_I;
    if (o_drain_lookup_rsp_hit) begin
      o_drain_lookup_rsp_state = way_state(lookup2_state, o_drain_lookup_rsp_way);
    end
  end

  // Eviction at allocation
  line_ref_t evict;
  line_state_e evict_state;
  logic evict_line;

  assign evict.valid = i_alloc_valid;
  assign evict.set   = i_alloc_set;
  assign evict.way   = i_alloc_way;
  assign evict_line  = i_alloc_valid && (evict_state != LINE_I);

  // Snoops and the line engine
  set_state_t snoop_state;
  line_ref_t snoop_change;
  logic snoop_invalidate;

  gl_dc_snoop u_snoop (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_snp_valid(i_snp_valid),
      .i_snp_op(i_snp_op),
      .i_snp_line(i_snp_line),
      .i_snp_colour(i_snp_colour),
      .i_snp_ready(o_snp_ready),
      .o_snp_allowed(snp_allowed),
      .o_snp_set(snp_set),
      .i_snp_state(snoop_state),
      .i_tag_rdata(tag_rdata[TAG_COPY_WRITE]),
      .o_snoop_change(snoop_change),
      .o_snoop_invalidate(snoop_invalidate),
      .i_drain_set(i_drain_bank_set),
      .o_drain_hold(drain_hold),
      .i_evict_valid(evict_line),
      .i_evict_set(i_alloc_set),
      .i_evict_way(i_alloc_way),
      .i_evict_writeback(i_alloc_writeback),
      .i_evict_wbb_id(i_alloc_wbb_id),
      .o_op_valid(op_valid),
      .o_op_set(op_set),
      .o_op_way(op_way),
      .o_op_need_tag(op_need_tag),
      .o_op_need_half(op_need_half),
      .i_op_tag_grant(op_tag_grant),
      .i_op_half_grant(op_half_grant),
      .i_data_rdata(data_rdata),
      .i_fill_data(fill_data),
      .i_fill_set(i_fill.set),
      .i_fill_way(i_fill.way),
      .i_fill_beat(i_fill.beat),
      .i_fill_last(i_fill.last),
      .o_victim_data_valid(o_victim_data_valid),
      .o_victim_data_wbb_id(o_victim_data_wbb_id),
      .o_victim_data_tag(o_victim_data_tag),
      .o_victim_data(o_victim_data),
      .o_snp_rsp_valid(o_snp_rsp_valid),
      .o_snp_rsp_state(o_snp_rsp_state),
      .o_snp_rsp_has_data(o_snp_rsp_has_data),
      .o_snp_rsp_data(o_snp_rsp_data),
      .o_line_left(o_line_left),
      .o_leave_pending(o_line_leave_pending)
  );

  // Line state and replacement
  gl_dc_state #(
      .SETS(SETS)
  ) u_state (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_load_set(load_state_set),
      .o_load_state(load_state),
      .i_snoop_set(snp_set),
      .o_snoop_state(snoop_state),
      .i_lookup_set(lookup2_set_r),
      .o_lookup_state(lookup2_state),
      .i_drain_set(i_drain_bank_set),
      .i_drain_way(i_drain_bank_way),
      .o_drain_owned(drain_owned),
      .i_victim_set(i_victim_set),
      .i_pin_valid(i_pin_valid),
      .i_pin_set(i_pin_set),
      .i_pin_way(i_pin_way),
      .i_resv_hold(i_resv_hold),
      .i_resv_set(i_resv_set),
      .i_resv_way(i_resv_way),
      .i_lookup_hit(lookup_hit),
      .i_mshr_way_valid(i_mshr_way_valid),
      .i_mshr_way_set(i_mshr_way_set),
      .i_mshr_way_way(i_mshr_way_way),
      .o_victim_valid(o_victim_valid),
      .o_victim_way(o_victim_way),
      .o_victim_state(o_victim_state),
      .i_evict(evict),
      .o_evict_state(evict_state),
      .i_snoop_change(snoop_change),
      .i_snoop_invalidate(snoop_invalidate),
      .i_drain_dirty(drain_dirty),
      .i_fill(fill_state),
      .i_fill_state(i_fill.state),
      .i_fill_tag(i_fill.tag),
      .i_fill_no_data(i_fill_no_data),
      .i_touch(load_touch)
  );

`ifndef SYNTHESIS
  a_drain_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drain_bank_wr_ok |-> drain_owned && o_drain_bank_grant && i_drain_bank_write);
  a_writeback_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid && i_alloc_writeback |-> evict_state == LINE_M);
  a_dataless_fill_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill.valid && i_fill_no_data |-> i_fill.last);
  logic lookup_hit_single;

  assign lookup_hit_single = $onehot0(lookup2_hit_ways);

  a_lookup_hit_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drain_lookup_rsp_valid |-> lookup_hit_single);
  a_snoop_lookup_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snp_accept |-> !o_drain_lookup_grant && !tag_write);

  // A build with fewer sets than DC_SETS is for layout only. Its arrays drop
  // the set bits between the colour and the held low bits, so every access
  // that sets one of them fails here.
  localparam int ROW_LOW_WIDTH = $clog2(SETS) - COLOUR_WIDTH;
  localparam dc_set_t DROPPED_BITS = dc_set_t'((1 << SET_LOW_WIDTH) - (1 << ROW_LOW_WIDTH));

  function automatic logic set_held(input logic valid, input dc_set_t set);
    return !valid || ((set & DROPPED_BITS) == '0);
  endfunction

  logic [LD_PIPES-1:0] load_set_held;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      load_set_held[p] = set_held(array_req[p].valid, array_req[p].set);
    end
  end

  a_set_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_held(
      i_fill.valid, i_fill.set
  ) && set_held(
      i_alloc_valid, i_alloc_set
  ) && set_held(
      i_drain_bank_valid, i_drain_bank_set
  ) && set_held(
      lookup_read, lookup_set
  ) && (load_set_held == '1));
`endif

  // Size
  if ((SETS < (1 << COLOUR_WIDTH)) || (SETS > DC_SETS) || (SETS != (1 << $clog2(
          SETS
      )))) begin : g_sets_check
    $error("gl_dc: SETS must be a power of two from 2**COLOUR_WIDTH to DC_SETS");
  end

endmodule
