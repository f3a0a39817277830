// Cover points of the test plan in the MSHRs, their allocator and the snoop pipe

module gl_mshr_cover #(
    parameter int LD_PIPES = 2,
    parameter int LINE_WIDTH = 50,
    parameter int SET_WIDTH = 8,
    parameter int BUSY_WIDTH = 5,
    parameter int MSHR_NUM = 16,
    parameter int COLOUR_WIDTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [LD_PIPES-1:0] miss_valid,
    input logic [LINE_WIDTH-1:0] miss_line[LD_PIPES],
    input logic [SET_WIDTH-1:0] miss_set[LD_PIPES],
    input logic [LD_PIPES-1:0] o_miss_rsp_valid,
    input logic [2:0] miss_result[LD_PIPES],
    input logic [BUSY_WIDTH-1:0] o_busy_count,
    input logic o_miss_wake,
    input logic i_own_valid,
    input logic o_own_ready,
    input logic fill_last,
    input logic i_victim_data_valid,

    input logic alloc_wanted,
    input logic victim_valid,
    input logic victim_fresh,
    input logic victim_dirty,
    input logic wbb_free_any,
    input logic upgrade_lost,
    input logic prefetch_gated,
    input logic load_to_wbb_line,
    input logic own_in_wbb,
    input logic own_decided,
    input logic [LINE_WIDTH-1:0] own_decided_line,
    input logic [LD_PIPES-1:0] ls4_load,
    input logic [LINE_WIDTH-1:0] ls4_line[LD_PIPES],
    input logic o_protocol_err,

    input logic snoop_check,
    input logic snoop_wbb_answered,
    input logic snoop_from_wbb,
    input logic [LINE_WIDTH-1:0] snoop_line,
    input logic [COLOUR_WIDTH-1:0] snoop_colour,
    input logic [MSHR_NUM-1:0] valid_r,
    input logic [1:0] phase_r[MSHR_NUM],
    input logic [LINE_WIDTH-1:0] line_r[MSHR_NUM],
    input logic [COLOUR_WIDTH-1:0] colour_r[MSHR_NUM]
);

  // Miss outcomes of gl_pkg
  localparam logic [2:0] MISS_MERGE = 3'd2;
  localparam logic [2:0] MISS_FULL = 3'd3;
  localparam logic [2:0] MISS_RETRY = 3'd5;

  // MSHR phase of gl_mshr_pkg
  localparam logic [1:0] MSHR_WAIT = 2'd1;

  default clocking @(posedge i_clk);
  endclocking

  logic [LD_PIPES-1:0] result_merge;
  logic [LD_PIPES-1:0] result_full;
  logic [LD_PIPES-1:0] result_retry;
  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      result_merge[p] = o_miss_rsp_valid[p] && miss_result[p] == MISS_MERGE;
      result_full[p] = o_miss_rsp_valid[p] && miss_result[p] == MISS_FULL;
      result_retry[p] = o_miss_rsp_valid[p] && miss_result[p] == MISS_RETRY;
    end
  end

  // Misses of the last cycle, for the neighbouring-cycle case
  logic [LD_PIPES-1:0] miss_valid_r;
  logic [LINE_WIDTH-1:0] miss_line_r[LD_PIPES];
  logic miss_line_repeats;
  always_ff @(posedge i_clk) begin
    miss_valid_r <= i_rst_n ? miss_valid : '0;
    miss_line_r <= miss_line;
  end
  always_comb begin
    miss_line_repeats = 1'b0;
    for (int p = 0; p < LD_PIPES; p++) begin
      for (int q = 0; q < LD_PIPES; q++) begin
        if (miss_valid[p] && miss_valid_r[q] && miss_line[p] == miss_line_r[q]) miss_line_repeats = 1'b1;
      end
    end
  end

  // A miss refused while every MSHR is busy, until the next wake
  logic full_waiting_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_miss_wake) full_waiting_r <= 1'b0;
    else if (result_full != '0 && o_busy_count == BUSY_WIDTH'(MSHR_NUM)) full_waiting_r <= 1'b1;
  end

  // A snoop of a line under one colour while an MSHR waits for the grant of that line under another
  logic snoop_before_colour_grant;
  always_comb begin
    snoop_before_colour_grant = 1'b0;
    for (int k = 0; k < MSHR_NUM; k++) begin
      if (snoop_check && valid_r[k] && phase_r[k] == MSHR_WAIT && line_r[k] == snoop_line &&
          colour_r[k] != snoop_colour) begin
        snoop_before_colour_grant = 1'b1;
      end
    end
  end

  // Allocation
  c_two_misses_one_line: cover property (disable iff (!i_rst_n)
      miss_valid == '1 && miss_line[0] == miss_line[1]);
  c_miss_line_next_cycle: cover property (disable iff (!i_rst_n) miss_line_repeats);
  c_two_lines_one_set: cover property (disable iff (!i_rst_n)
      miss_valid == '1 && miss_set[0] == miss_set[1] && miss_line[0] != miss_line[1]);
  c_own_and_miss_one_line: cover property (disable iff (!i_rst_n)
      own_decided && ((ls4_load[0] && ls4_line[0] == own_decided_line) || (ls4_load[1] && ls4_line[1] == own_decided_line)));
  c_own_request_held: cover property (disable iff (!i_rst_n) i_own_valid && !o_own_ready);
  c_secondary_merge: cover property (disable iff (!i_rst_n) result_merge != '0);
  c_merge_at_last_beat: cover property (disable iff (!i_rst_n) result_merge != '0 && fill_last);
  c_every_mshr_busy: cover property (disable iff (!i_rst_n) o_busy_count == BUSY_WIDTH'(MSHR_NUM));
  c_miss_full: cover property (disable iff (!i_rst_n) result_full != '0);
  c_miss_retry: cover property (disable iff (!i_rst_n) result_retry != '0);
  c_full_woken: cover property (disable iff (!i_rst_n) full_waiting_r && o_miss_wake);
  c_fresh_victim_held: cover property (disable iff (!i_rst_n) alloc_wanted && victim_valid && victim_fresh);
  c_dirty_victim_wbb_full: cover property (disable iff (!i_rst_n)
      alloc_wanted && victim_valid && victim_dirty && !wbb_free_any);
  c_prefetch_mshr_gate: cover property (disable iff (!i_rst_n) prefetch_gated);
  c_load_to_wbb_line: cover property (disable iff (!i_rst_n) load_to_wbb_line);
  c_own_to_wbb_line: cover property (disable iff (!i_rst_n) own_decided && own_in_wbb);
  c_victim_data: cover property (disable iff (!i_rst_n) i_victim_data_valid);

  // Snoops and upgrades
  c_mshr_protocol_error: cover property (disable iff (!i_rst_n) o_protocol_err);
  c_upgrade_lost: cover property (disable iff (!i_rst_n) upgrade_lost);
  c_snoop_hits_wbb: cover property (disable iff (!i_rst_n) snoop_from_wbb);
  c_snoop_wbb_answered_before: cover property (disable iff (!i_rst_n)
      snoop_check && snoop_wbb_answered);
  c_colour_snoop_before_grant: cover property (disable iff (!i_rst_n) snoop_before_colour_grant);

endmodule

bind gl_mshr gl_mshr_cover #(
    .LD_PIPES(LD_PIPES),
    .LINE_WIDTH(LINE_ADDR_WIDTH),
    .SET_WIDTH(DC_SET_WIDTH),
    .BUSY_WIDTH(MSHR_ID_WIDTH + 1),
    .MSHR_NUM(MSHR_NUM),
    .COLOUR_WIDTH(COLOUR_WIDTH)
) u_cover (
    .*,
    .miss_valid({i_ls3_miss[1].valid, i_ls3_miss[0].valid}),
    .miss_line('{i_ls3_miss[0].line, i_ls3_miss[1].line}),
    .miss_set('{i_ls3_miss[0].set, i_ls3_miss[1].set}),
    .miss_result('{o_miss_rsp[0].result, o_miss_rsp[1].result}),
    .fill_last(o_fill.valid && o_fill.last),
    .alloc_wanted(u_alloc.any_win),
    .victim_valid(u_alloc.victim_valid),
    .victim_fresh(u_alloc.victim_fresh),
    .victim_dirty(u_alloc.victim_dirty),
    .wbb_free_any(u_alloc.wbb_free_any),
    .upgrade_lost(upgrade_lost != '0),
    .own_in_wbb(u_alloc.own_in_wbb),
    .own_decided(u_alloc.own_valid),
    .own_decided_line(u_alloc.req_line_r),
    .ls4_load(u_alloc.ls4_valid_r & ~u_alloc.prefetch),
    .ls4_line(u_alloc.ls4_line_r),
    .load_to_wbb_line((u_alloc.ls4_valid_r & ~u_alloc.prefetch & u_alloc.in_wbb) != '0),
    .prefetch_gated((u_alloc.ls4_valid_r & u_alloc.prefetch) != '0 && !u_alloc.prefetch_room),
    .snoop_check(u_snoop.state_r == u_snoop.SNOOP_CHECK),
    .snoop_wbb_answered((u_wbb.line_match & u_wbb.answered_r) != '0),
    .snoop_from_wbb(u_snoop.from_wbb)
);
