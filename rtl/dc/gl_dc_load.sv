// One load pipe through the cache. The tags and bank read in LS0 are registered
// in LS1, and LS2 compares the four tags with the physical address and selects
// the hit way's doubleword for the LS3 result. A last fill beat into the load's
// set after its tag read marks the result as a fill race, because the compared
// tags may be stale. A load sent to meet a fill beat takes its doubleword from
// the beat instead of the arrays.
module gl_dc_load
  import gl_pkg::*;
  import gl_dc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // LS0 request and grant
    input dc_set_t i_set,
    input dc_bank_t i_bank,
    input logic i_grant,
    input logic i_tag_grant,
    input logic i_from_fill,

    // Fill beat in LS0
    input logic i_fill_valid,
    input dc_set_t i_fill_set,
    input logic i_fill_beat,
    input dc_way_t i_fill_way,
    input dc_tag_t i_fill_tag,
    input beat_data_t i_fill_data,

    // LS1 macro outputs
    input dc_tag_t i_tag_rdata [ DC_WAYS],
    input xlen_t   i_data_rdata[DC_BANKS][DC_WAYS],

    // LS2 address and line state, of which the queue index, size and I/O
    // fields are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input ls2_t i_ls2,
    /* verilator lint_on UNUSEDSIGNAL */
    output dc_set_t o_ls2_set,
    input set_state_t i_ls2_state,

    // Tag writes by the last fill beat
    input logic i_tag_write,
    input dc_set_t i_tag_write_set,

    // LS3 result and PLRU touch
    output dc_ls3_t   o_ls3,
    output line_ref_t o_touch
);

  // LS1
  logic ls1_grant_r;
  logic ls1_tag_grant_r;
  dc_set_t ls1_set_r;
  dc_bank_t ls1_bank_r;
  logic ls1_race;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls1_grant_r <= 1'b0;
      ls1_tag_grant_r <= 1'b0;
    end else begin
      ls1_grant_r <= i_grant;
      ls1_tag_grant_r <= i_tag_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    ls1_set_r  <= i_set;
    ls1_bank_r <= i_bank;
  end

  assign ls1_race = i_tag_write && i_tag_write_set == ls1_set_r;

  // Doubleword taken from the fill beat
  logic fill_take;
  logic ls1_fill_r;
  dc_way_t ls1_fill_way_r;
  dc_tag_t ls1_fill_tag_r;
  xlen_t ls1_fill_data_r;

  assign fill_take = i_from_fill && i_fill_valid && i_fill_set == i_set &&
      i_fill_beat == i_bank[DC_BANK_WIDTH-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls1_fill_r <= 1'b0;
    end else begin
      ls1_fill_r <= fill_take;
    end
  end

  always_ff @(posedge i_clk) begin
    ls1_fill_way_r  <= i_fill_way;
    ls1_fill_tag_r  <= i_fill_tag;
    ls1_fill_data_r <= i_fill_data[i_bank[DC_BANK_WIDTH-2:0]*XLEN+:XLEN];
  end

  // LS2
  logic ls2_grant_r;
  logic ls2_tag_grant_r;
  logic ls2_race_r;
  dc_set_t ls2_set_r;
  dc_tag_t ls2_tag_r[DC_WAYS];
  xlen_t ls2_data_r[DC_WAYS];
  dc_tag_t ls2_pa_tag;
  way_mask_t ls2_match;
  way_mask_t ls2_hit_ways;
  logic ls2_hit;
  logic ls2_tag_miss;
  logic ls2_granted;
  dc_way_t ls2_way;
  logic ls2_race;
  logic ls2_fill_r;
  dc_way_t ls2_fill_way_r;
  dc_tag_t ls2_fill_tag_r;
  xlen_t ls2_fill_data_r;
  logic ls2_fill_match;
  logic ls2_fill_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls2_grant_r <= 1'b0;
      ls2_tag_grant_r <= 1'b0;
      ls2_race_r <= 1'b0;
      ls2_fill_r <= 1'b0;
    end else begin
      ls2_grant_r <= ls1_grant_r;
      ls2_tag_grant_r <= ls1_tag_grant_r;
      ls2_race_r <= ls1_race;
      ls2_fill_r <= ls1_fill_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ls2_fill_way_r  <= ls1_fill_way_r;
    ls2_fill_tag_r  <= ls1_fill_tag_r;
    ls2_fill_data_r <= ls1_fill_data_r;
  end

  always_ff @(posedge i_clk) begin
    ls2_set_r <= ls1_set_r;
    if (ls1_tag_grant_r) begin
      for (int w = 0; w < DC_WAYS; w++) begin
        ls2_tag_r[w] <= i_tag_rdata[w];
      end
    end
    if (ls1_grant_r) begin
      for (int w = 0; w < DC_WAYS; w++) begin
        ls2_data_r[w] <= i_data_rdata[ls1_bank_r][w];
      end
    end
  end

  assign o_ls2_set  = ls2_set_r;
  assign ls2_pa_tag = i_ls2.pa[PA_WIDTH-1:PAGE_OFFSET_WIDTH];

  always_comb begin
    for (int w = 0; w < DC_WAYS; w++) begin
      ls2_match[w] = ls2_tag_r[w] == ls2_pa_tag;
    end
  end

  assign ls2_hit_ways = ls2_match & i_ls2_state.valid;
  assign ls2_hit = ls2_grant_r && !i_ls2.tlb_miss && !i_ls2.exc && (ls2_hit_ways != '0);

  // Without its bank a load is granted only as a miss, which needs no data
  assign ls2_tag_miss = ls2_tag_grant_r && !ls2_grant_r && (ls2_hit_ways == '0);
  assign ls2_granted = ls2_grant_r || ls2_tag_miss;
  assign ls2_way = way_encode(ls2_hit_ways);
  assign ls2_race = ls2_race_r || (i_tag_write && i_tag_write_set == ls2_set_r);

  // The set was matched in LS0, so the tag names the line. Any other outcome
  // reports the load as not granted and it replays through the arrays.
  assign ls2_fill_match = ls2_fill_r && ls2_fill_tag_r == ls2_pa_tag;
  assign ls2_fill_hit = ls2_fill_match && !i_ls2.tlb_miss && !i_ls2.exc;

  // LS3
  dc_ls3_t ls3_r;
  dc_set_t ls3_set_r;
  logic ls3_from_fill_r;

  // A load served from the fill reports state S, since the line state is not
  // set before the last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls3_r <= '0;
      ls3_from_fill_r <= 1'b0;
    end else begin
      ls3_r.valid <= i_ls2.valid;
      ls3_r.granted <= ls2_granted || ls2_fill_match;
      ls3_r.hit <= ls2_hit || ls2_fill_hit;
      ls3_r.fill_race <= ls2_granted && ls2_race;
      if (ls2_fill_r) begin
        ls3_r.way   <= ls2_fill_way_r;
        ls3_r.state <= ls2_fill_hit ? LINE_S : LINE_I;
        ls3_r.data  <= ls2_fill_data_r;
      end else begin
        ls3_r.way   <= ls2_way;
        ls3_r.state <= ls2_hit ? way_state(i_ls2_state, ls2_way) : LINE_I;
        ls3_r.data  <= ls2_data_r[ls2_way];
      end
      ls3_from_fill_r <= ls2_fill_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ls3_set_r <= ls2_set_r;
  end

  always_comb begin
    o_ls3 = ls3_r;
    o_ls3.fill_race = ls3_r.fill_race ||
        (ls3_r.granted && !ls3_from_fill_r && i_tag_write && i_tag_write_set == ls3_set_r);
  end

  assign o_touch.valid = ls3_r.valid && ls3_r.hit && !ls3_r.fill_race && !ls3_from_fill_r;
  assign o_touch.set   = ls3_set_r;
  assign o_touch.way   = ls3_r.way;

`ifndef SYNTHESIS
  dc_set_t ls2_va_set;

  assign ls2_va_set = i_ls2.va[LINE_OFFSET_WIDTH+:DC_SET_WIDTH];

  logic ls2_hit_single;

  assign ls2_hit_single = $onehot(ls2_hit_ways);

  a_hit_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ls2_hit && !ls2_race |-> ls2_hit_single);
  a_fill_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_grant && i_from_fill));
  a_fill_set_matches_va :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ls2.valid && ls2_fill_r |-> ls2_set_r == ls2_va_set);
  a_set_matches_va :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ls2.valid && ls2_tag_grant_r |-> ls2_set_r == ls2_va_set);
`endif

endmodule
