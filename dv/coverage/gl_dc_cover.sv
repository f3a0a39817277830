// Cover points of the test plan in the data cache: bank arbitration, fills, drain and snoops

module gl_dc_cover #(
    parameter int LD_PIPES = 2,
    parameter int SET_WIDTH = 8,
    parameter int WAY_WIDTH = 2,
    parameter int BANK_WIDTH = 3,
    parameter int SBUF_LINES = 16,
    parameter int VICTIM_REQS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [LD_PIPES-1:0] req_valid,
    input logic [SET_WIDTH-1:0] req_set[LD_PIPES],
    input logic [BANK_WIDTH-1:0] req_bank[LD_PIPES],
    input logic [LD_PIPES-1:0] load_grant,
    input logic [LD_PIPES-1:0] load_tag_grant,
    input logic [LD_PIPES-1:0] ls3_valid,
    input logic [LD_PIPES-1:0] ls3_hit,
    input logic [LD_PIPES-1:0] ls3_fill_race,

    input logic i_drain_bank_valid,
    input logic i_drain_bank_write,
    input logic i_drain_bank_urgent,
    input logic [SET_WIDTH-1:0] i_drain_bank_set,
    input logic [WAY_WIDTH-1:0] i_drain_bank_way,
    input logic [BANK_WIDTH-1:0] i_drain_bank_bank,
    input logic drain_grant,
    input logic drain_hold,
    input logic o_drain_lookup_grant,
    input logic [SET_WIDTH-1:0] lookup_set,
    input logic o_drain_lookup_rsp_valid,
    input logic o_drain_lookup_rsp_hit,
    input logic [WAY_WIDTH-1:0] o_drain_lookup_rsp_way,

    input logic [SBUF_LINES-1:0] i_pin_valid,
    input logic [SET_WIDTH-1:0] i_pin_set[SBUF_LINES],
    input logic [SET_WIDTH-1:0] i_victim_set[VICTIM_REQS],
    input logic [VICTIM_REQS-1:0] o_victim_valid,
    input logic [WAY_WIDTH-1:0] o_victim_way[VICTIM_REQS],
    input logic i_alloc_valid,
    input logic [SET_WIDTH-1:0] i_alloc_set,
    input logic i_alloc_writeback,

    input logic snp_accept,
    input logic [SET_WIDTH-1:0] snp_set,
    input logic i_snp_op,
    input logic o_snp_rsp_valid,
    input logic [1:0] o_snp_rsp_state,
    input logic line_left
);

  localparam logic [1:0] LINE_I = 2'd0;
  localparam logic SNP_INVALID = 1'b1;

  default clocking @(posedge i_clk);
  endclocking

  // Bank use of the two load pipes
  logic same_bank;
  logic drain_beats_load;
  assign same_bank = req_valid == '1 && req_bank[0] == req_bank[1];
  always_comb begin
    drain_beats_load = 1'b0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (drain_grant && i_drain_bank_urgent && req_valid[p] && !load_grant[p] && req_bank[p] == i_drain_bank_bank) begin
        drain_beats_load = 1'b1;
      end
    end
  end

  // A snoop of the set and way of the last drain write, seen before the next write there
  logic [SET_WIDTH-1:0] write_set_r;
  logic [WAY_WIDTH-1:0] write_way_r;
  logic write_seen_r;
  logic snooped_r;
  logic drain_writes;
  assign drain_writes = drain_grant && i_drain_bank_write && !drain_hold;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_seen_r <= 1'b0;
      snooped_r <= 1'b0;
    end else if (drain_writes) begin
      write_seen_r <= 1'b1;
      snooped_r <= 1'b0;
    end else if (snp_accept && write_seen_r && snp_set == write_set_r) begin
      snooped_r <= 1'b1;
    end
    if (drain_writes) begin
      write_set_r <= i_drain_bank_set;
      write_way_r <= i_drain_bank_way;
    end
  end

  // The set of the drain lookup answered in this cycle
  logic [SET_WIDTH-1:0] lookup_set_r;
  always_ff @(posedge i_clk) begin
    if (o_drain_lookup_grant) lookup_set_r <= lookup_set;
  end

  logic victim_on_drain_way;
  logic pin_meets_alloc;
  always_comb begin
    victim_on_drain_way = 1'b0;
    for (int v = 0; v < VICTIM_REQS; v++) begin
      if (o_victim_valid[v] && o_drain_lookup_rsp_valid && o_drain_lookup_rsp_hit &&
          i_victim_set[v] == lookup_set_r && o_victim_way[v] == o_drain_lookup_rsp_way) begin
        victim_on_drain_way = 1'b1;
      end
    end
    pin_meets_alloc = 1'b0;
    for (int l = 0; l < SBUF_LINES; l++) begin
      if (i_alloc_valid && i_pin_valid[l] && i_pin_set[l] == i_alloc_set) pin_meets_alloc = 1'b1;
    end
  end

  // Operation of the last snoop taken, which the next answer belongs to
  logic snoop_invalid_r;
  always_ff @(posedge i_clk) begin
    if (snp_accept) snoop_invalid_r <= i_snp_op == SNP_INVALID;
  end

  // Loads
  c_hits_both_pipes: cover property (disable iff (!i_rst_n) ls3_valid == '1 && ls3_hit == '1);
  c_bank_same_row: cover property (disable iff (!i_rst_n) same_bank && req_set[0] == req_set[1] && load_grant == '1);
  c_bank_conflict: cover property (disable iff (!i_rst_n) same_bank && req_set[0] != req_set[1]);
  c_tags_without_bank: cover property (disable iff (!i_rst_n) (req_valid & load_tag_grant & ~load_grant) != '0);
  c_fill_race: cover property (disable iff (!i_rst_n) (ls3_valid & ls3_fill_race) != '0);

  // Drain
  c_urgent_drain_over_load: cover property (disable iff (!i_rst_n) drain_beats_load);
  c_drain_write_held: cover property (disable iff (!i_rst_n) drain_grant && i_drain_bank_write && drain_hold);
  c_snoop_between_drain_writes: cover property (disable iff (!i_rst_n)
      drain_writes && snooped_r && i_drain_bank_set == write_set_r && i_drain_bank_way == write_way_r);
  c_victim_on_drain_way: cover property (disable iff (!i_rst_n) victim_on_drain_way);
  c_pin_meets_alloc: cover property (disable iff (!i_rst_n) pin_meets_alloc);

  // Evictions and snoops
  c_dirty_eviction: cover property (disable iff (!i_rst_n) i_alloc_valid && i_alloc_writeback);
  c_snoop_shared_held_line: cover property (disable iff (!i_rst_n)
      o_snp_rsp_valid && o_snp_rsp_state != LINE_I && !snoop_invalid_r);
  c_snoop_invalid_held_line: cover property (disable iff (!i_rst_n)
      o_snp_rsp_valid && o_snp_rsp_state != LINE_I && snoop_invalid_r);
  c_snoop_absent_line: cover property (disable iff (!i_rst_n) o_snp_rsp_valid && o_snp_rsp_state == LINE_I);
  c_line_left: cover property (disable iff (!i_rst_n) line_left);

endmodule

// Fill-beat path of one load pipe
module gl_dc_load_cover (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_from_fill,
    input logic ls2_valid,
    input logic ls2_fill_match
);

  default clocking @(posedge i_clk);
  endclocking

  // Sent to meet a fill beat, by stage
  logic ls1_from_fill_r;
  logic ls2_from_fill_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls1_from_fill_r <= 1'b0;
      ls2_from_fill_r <= 1'b0;
    end else begin
      ls1_from_fill_r <= i_from_fill;
      ls2_from_fill_r <= ls1_from_fill_r;
    end
  end

  c_fill_beat_no_match: cover property (disable iff (!i_rst_n) ls2_valid && ls2_from_fill_r && !ls2_fill_match);

endmodule

bind gl_dc gl_dc_cover #(
    .LD_PIPES(LD_PIPES),
    .SET_WIDTH(DC_SET_WIDTH),
    .WAY_WIDTH(DC_WAY_WIDTH),
    .BANK_WIDTH(DC_BANK_WIDTH),
    .SBUF_LINES(SBUF_LINES),
    .VICTIM_REQS(VICTIM_REQS)
) u_cover (
    .*,
    .req_valid({array_req[1].valid, array_req[0].valid}),
    .req_set('{array_req[0].set, array_req[1].set}),
    .req_bank('{array_req[0].bank, array_req[1].bank}),
    .ls3_valid({o_ls3[1].valid, o_ls3[0].valid}),
    .ls3_hit({o_ls3[1].hit, o_ls3[0].hit}),
    .ls3_fill_race({o_ls3[1].fill_race, o_ls3[0].fill_race}),
    .line_left(o_line_left.valid)
);

bind gl_dc_load gl_dc_load_cover u_cover (
    .*,
    .ls2_valid(i_ls2.valid)
);
