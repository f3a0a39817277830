// Formal environment of gl_mshr_alloc. The MSHR state comes from a model of
// gl_mshr's entries: an allocation fills a free entry, each entry then steps
// through request, first beat, last beat and free no faster than one step a
// cycle, and merges add to its count. LS3 shows the line that LS2 showed in
// the cycle before, and the ownership port keeps the store buffer's contract.
// Everything else is free in every cycle.
module gl_mshr_alloc_env
  import gl_pkg::*;
  import gl_mshr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input ls2_t i_ls2[LD_PIPES],
    input logic [LD_PIPES-1:0] i_ls3_valid,
    input logic [LD_PIPES-1:0] i_ls3_prefetch,
    input logic i_own_valid,
    input line_addr_t i_own_line,
    input colour_t i_own_colour,
    input logic i_own_upgrade,
    input dc_way_t i_own_way,
    input logic i_own_held,
    input logic i_own_claim_live,
    input logic i_own_next_valid,
    input line_addr_t i_own_next_line,
    input colour_t i_own_next_colour,
    input logic i_own_next_upgrade,
    input dc_way_t i_own_next_way,
    input logic [MSHR_NUM-1:0] i_mshr_step,
    input logic i_install_valid,
    input line_addr_t i_install_line,
    input colour_t i_install_colour,
    input dc_way_t i_install_way,
    input logic i_lost_valid,
    input line_addr_t i_lost_line,
    input colour_t i_lost_colour,
    input logic [WBB_NUM-1:0] i_wbb_valid,
    input logic [WBB_NUM-1:0] i_wbb_known,
    input line_addr_t i_wbb_line[WBB_NUM],
    input dc_set_t i_wbb_set[WBB_NUM],
    input logic i_snoop_busy,
    input dc_set_t i_snoop_set,
    input logic [VICTIM_REQS-1:0] i_victim_valid,
    input dc_way_t i_victim_way[VICTIM_REQS],
    input line_state_e i_victim_state[VICTIM_REQS],
    input logic i_stale_done_taken
);

  // LS3 copy of the LS2 line
  miss_req_t ls3_miss[LD_PIPES];
  line_addr_t ls3_line_r[LD_PIPES];
  colour_t ls3_colour_r[LD_PIPES];

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ls3_line_r[p]   <= i_ls2[p].pa[PA_WIDTH-1:LINE_OFFSET_WIDTH];
      ls3_colour_r[p] <= i_ls2[p].va[PAGE_OFFSET_WIDTH+:COLOUR_WIDTH];
    end
  end

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ls3_miss[p].valid = i_ls3_valid[p];
      ls3_miss[p].prefetch = i_ls3_prefetch[p];
      ls3_miss[p].line = ls3_line_r[p];
      ls3_miss[p].colour = ls3_colour_r[p];
      ls3_miss[p].set = set_of(ls3_line_r[p][SET_LINE_BITS-1:0], ls3_colour_r[p]);
    end
  end

  // MSHR entries
  logic [MSHR_NUM-1:0] valid_r;
  mshr_phase_e phase_r[MSHR_NUM];
  line_addr_t line_r[MSHR_NUM];
  colour_t colour_r[MSHR_NUM];
  dc_way_t way_r[MSHR_NUM];
  logic [SECONDARY_WIDTH-1:0] count_r[MSHR_NUM];
  logic [MSHR_NUM-1:0] filling;
  logic [MSHR_NUM-1:0] done;
  logic [MSHR_NUM-1:0] slots_left;
  logic [MSHR_NUM-1:0] two_slots_left;
  logic [MSHR_ID_WIDTH:0] busy_count;

  always_comb begin
    busy_count = '0;
    for (int k = 0; k < MSHR_NUM; k++) begin
      done[k] = (phase_r[k] == MSHR_DONE);
      filling[k] = (phase_r[k] == MSHR_FILL) || (phase_r[k] == MSHR_DONE);
      slots_left[k] = (count_r[k] < SECONDARY_WIDTH'(MSHR_SECONDARY));
      two_slots_left[k] = (count_r[k] < SECONDARY_WIDTH'(MSHR_SECONDARY - 1));
      busy_count += (MSHR_ID_WIDTH + 1)'(valid_r[k]);
    end
  end

  logic [LD_PIPES-1:0] miss_rsp_valid;
  miss_rsp_t miss_rsp[LD_PIPES];
  logic own_ready;
  mshr_id_t own_mshr_id;
  dc_set_t victim_set[VICTIM_REQS];
  logic alloc_valid;
  dc_set_t alloc_set;
  dc_way_t alloc_way;
  logic alloc_writeback;
  wbb_id_t alloc_wbb_id;
  mshr_new_t new_mshr;
  wbb_new_t wbb_new;
  logic [MSHR_NUM-1:0] merge[LD_PIPES];
  logic stale_done_valid;

  gl_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  gl_mshr_alloc u_alloc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ls2(i_ls2),
      .i_ls3_miss(ls3_miss),
      .o_miss_rsp_valid(miss_rsp_valid),
      .o_miss_rsp(miss_rsp),
      .i_own_valid(i_own_valid),
      .i_own_line(i_own_line),
      .i_own_colour(i_own_colour),
      .i_own_upgrade(i_own_upgrade),
      .i_own_way(i_own_way),
      .i_own_held(i_own_held),
      .o_own_ready(own_ready),
      .o_own_mshr_id(own_mshr_id),
      .i_own_claim_live(i_own_claim_live),
      .i_own_next_valid(i_own_next_valid),
      .i_own_next_line(i_own_next_line),
      .i_own_next_colour(i_own_next_colour),
      .i_own_next_upgrade(i_own_next_upgrade),
      .i_own_next_way(i_own_next_way),
      .i_mshr_valid(valid_r),
      .i_mshr_filling(filling),
      .i_mshr_done(done),
      .i_mshr_slots_left(slots_left),
      .i_mshr_two_slots_left(two_slots_left),
      .i_mshr_line(line_r),
      .i_mshr_colour(colour_r),
      .i_mshr_way(way_r),
      .i_busy_count(busy_count),
      .i_install_valid(i_install_valid),
      .i_install_line(i_install_line),
      .i_install_colour(i_install_colour),
      .i_install_way(i_install_way),
      .i_lost_valid(i_lost_valid),
      .i_lost_line(i_lost_line),
      .i_lost_colour(i_lost_colour),
      .i_wbb_valid(i_wbb_valid),
      .i_wbb_known(i_wbb_known),
      .i_wbb_line(i_wbb_line),
      .i_wbb_set(i_wbb_set),
      .i_snoop_busy(i_snoop_busy),
      .i_snoop_set(i_snoop_set),
      .o_victim_set(victim_set),
      .i_victim_valid(i_victim_valid),
      .i_victim_way(i_victim_way),
      .i_victim_state(i_victim_state),
      .o_alloc_valid(alloc_valid),
      .o_alloc_set(alloc_set),
      .o_alloc_way(alloc_way),
      .o_alloc_writeback(alloc_writeback),
      .o_alloc_wbb_id(alloc_wbb_id),
      .o_new(new_mshr),
      .o_wbb_new(wbb_new),
      .o_merge(merge),
      .o_stale_done_valid(stale_done_valid),
      .i_stale_done_taken(i_stale_done_taken)
  );

  // Store-buffer contract. i_own_held says that the port shows the copy the
  // allocator registered, which is the request on the port if it was not taken
  // and otherwise the line shown next. The store buffer keeps one line per
  // address, so the line shown after a request that took a new MSHR is another
  // line.
  line_addr_t own_copy_line_r;
  colour_t own_copy_colour_r;
  logic own_copy_upgrade_r;
  dc_way_t own_copy_way_r;

  always_ff @(posedge i_clk) begin
    if (i_own_valid && !own_ready) begin
      own_copy_line_r <= i_own_line;
      own_copy_colour_r <= i_own_colour;
      own_copy_upgrade_r <= i_own_upgrade;
      own_copy_way_r <= i_own_way;
    end else begin
      own_copy_line_r <= i_own_next_line;
      own_copy_colour_r <= i_own_next_colour;
      own_copy_upgrade_r <= i_own_next_upgrade;
      own_copy_way_r <= i_own_next_way;
    end
  end

  // The allocator's copy is the store buffer's copy
  logic own_copy_current;

  assign own_copy_current = (u_alloc.req_line_r == own_copy_line_r) &&
      (u_alloc.req_colour_r == own_copy_colour_r) && (u_alloc.req_upgrade_r == own_copy_upgrade_r) &&
      (u_alloc.req_way_r == own_copy_way_r);

  always_comb begin
    if (i_rst_n) begin
      if (i_own_held) begin
        f_own_held_copy :
        assume (i_own_valid && (i_own_line == own_copy_line_r) &&
                (i_own_colour == own_copy_colour_r) && (i_own_upgrade == own_copy_upgrade_r) &&
                (i_own_way == own_copy_way_r));
      end
      if (new_mshr.valid && new_mshr.own && i_own_next_valid) begin
        f_own_next_other : assume (i_own_next_line != i_own_line);
      end
    end
  end

  // Entry steps: SEND, WAIT, FILL (first beat), DONE (last beat), free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      for (int k = 0; k < MSHR_NUM; k++) begin
        phase_r[k] <= MSHR_SEND;
        count_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < MSHR_NUM; k++) begin
        count_r[k] <= count_r[k] + SECONDARY_WIDTH'(merge[0][k]) + SECONDARY_WIDTH'(merge[1][k]);
        if (valid_r[k] && i_mshr_step[k]) begin
          if (phase_r[k] == MSHR_DONE) begin
            valid_r[k] <= 1'b0;
          end else begin
            phase_r[k] <= mshr_phase_e'(phase_r[k] + 1'b1);
          end
        end
      end
      if (new_mshr.valid) begin
        valid_r[new_mshr.id] <= 1'b1;
        phase_r[new_mshr.id] <= MSHR_SEND;
        count_r[new_mshr.id] <= new_mshr.count;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_mshr.valid) begin
      line_r[new_mshr.id] <= new_mshr.line;
      colour_r[new_mshr.id] <= new_mshr.colour;
      way_r[new_mshr.id] <= new_mshr.way;
    end
  end

  // At most one MSHR per line, and no more merged loads than an MSHR holds
  logic lines_unique;
  logic counts_in_limit;

  always_comb begin
    lines_unique = 1'b1;
    counts_in_limit = 1'b1;
    for (int k = 0; k < MSHR_NUM; k++) begin
      for (int j = k + 1; j < MSHR_NUM; j++) begin
        lines_unique &= !(valid_r[k] && valid_r[j] && (line_r[k] == line_r[j]));
      end
      counts_in_limit &= !valid_r[k] || (count_r[k] <= SECONDARY_WIDTH'(MSHR_SECONDARY));
    end
  end

  // The allocator's LS4 line matches and previous allocation against the
  // entries. These let the induction close in one step.
  logic matches_current;
  logic matches_complete;
  logic previous_current;

  always_comb begin
    matches_current  = 1'b1;
    matches_complete = 1'b1;
    for (int p = 0; p < LD_PIPES; p++) begin
      for (int k = 0; k < MSHR_NUM; k++) begin
        logic line_eq;
        logic colour_eq;
        line_eq   = (line_r[k] == u_alloc.ls4_line_r[p]);
        colour_eq = (colour_r[k] == u_alloc.ls4_colour_r[p]);
        matches_current &= !(valid_r[k] && u_alloc.same_r[p][k]) || (line_eq && colour_eq);
        matches_current &= !(valid_r[k] && u_alloc.other_r[p][k]) || (line_eq && !colour_eq);
        matches_complete &= !(valid_r[k] && line_eq) || u_alloc.same_r[p][k] ||
            u_alloc.other_r[p][k] || (u_alloc.prev_valid_r && (u_alloc.prev_id_r == mshr_id_t'(k)));
      end
    end
    previous_current = !u_alloc.prev_valid_r ||
        (valid_r[u_alloc.prev_id_r] && (phase_r[u_alloc.prev_id_r] == MSHR_SEND) &&
         (line_r[u_alloc.prev_id_r] == u_alloc.prev_line_r) &&
         (colour_r[u_alloc.prev_id_r] == u_alloc.prev_colour_r));
  end

  // The same for the registered ownership request, matched by line alone. An
  // MSHR that the request itself took in the previous cycle holds another line.
  logic own_matches_current;
  logic own_matches_complete;

  always_comb begin
    own_matches_current  = 1'b1;
    own_matches_complete = 1'b1;
    for (int k = 0; k < MSHR_NUM; k++) begin
      logic line_eq;
      logic by_pipe;
      line_eq = (line_r[k] == u_alloc.req_line_r);
      by_pipe = u_alloc.prev_valid_r && (u_alloc.prev_id_r == mshr_id_t'(k)) && !u_alloc.prev_own_r &&
          u_alloc.req_prev_line_eq_r[u_alloc.prev_pipe_r];
      own_matches_current &= !(valid_r[k] && u_alloc.req_line_match_r[k]) || line_eq;
      own_matches_complete &= !(u_alloc.req_valid_r && valid_r[k] && line_eq) ||
          u_alloc.req_line_match_r[k] || by_pipe;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      f_lines_unique : assert (lines_unique);
      f_counts_in_limit : assert (counts_in_limit);
      f_matches_current : assert (matches_current);
      f_matches_complete : assert (matches_complete);
      f_previous_current : assert (previous_current);
      f_own_copy_current : assert (own_copy_current);
      f_own_matches_current : assert (own_matches_current);
      f_own_matches_complete : assert (own_matches_complete);
    end
  end

endmodule
