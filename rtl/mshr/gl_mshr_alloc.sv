// MSHR allocator. A load miss is registered in LS3 together with its line's
// match against every MSHR and write-back entry and the victim way that the
// cache proposes, and LS4 decides for both pipes and the store buffer's
// ownership request from those registers, with at most one new MSHR per cycle.
// The ownership request is registered the same way, so it is decided in its
// second cycle on the port. Every request of the cycle is compared by line with
// the others and with the previous cycle's allocation, so misses to one line
// always share one MSHR. An ownership request that had to wait claims its line,
// and load and prefetch misses get no new MSHR for that line until the claim
// drops.
module gl_mshr_alloc
  import gl_pkg::*;
  import gl_mshr_pkg::*;
#(
    parameter int MSHRS = MSHR_NUM,
    parameter int WBB_ENTRIES = WBB_NUM
) (
    input logic i_clk,
    input logic i_rst_n,

    // Load pipes: line in LS2, miss in LS3, outcome in LS4
    input ls2_t i_ls2[LD_PIPES],
    input miss_req_t i_ls3_miss[LD_PIPES],
    output logic [LD_PIPES-1:0] o_miss_rsp_valid,
    output miss_rsp_t o_miss_rsp[LD_PIPES],

    // Store-buffer ownership request
    input logic i_own_valid,
    input line_addr_t i_own_line,
    input colour_t i_own_colour,
    input logic i_own_upgrade,
    input dc_way_t i_own_way,
    input logic i_own_held,
    output logic o_own_ready,
    output mshr_id_t o_own_mshr_id,
    output logic o_own_waits,
    output logic o_own_claimed,
    input logic i_own_claim_live,
    input logic i_own_next_valid,
    input line_addr_t i_own_next_line,
    input colour_t i_own_next_colour,
    input logic i_own_next_upgrade,
    input dc_way_t i_own_next_way,

    // MSHR state
    input logic [MSHR_NUM-1:0] i_mshr_valid,
    input logic [MSHR_NUM-1:0] i_mshr_filling,
    input logic [MSHR_NUM-1:0] i_mshr_done,
    input logic [MSHR_NUM-1:0] i_mshr_slots_left,
    input logic [MSHR_NUM-1:0] i_mshr_two_slots_left,
    input line_addr_t i_mshr_line[MSHR_NUM],
    input colour_t i_mshr_colour[MSHR_NUM],
    input dc_way_t i_mshr_way[MSHR_NUM],
    input logic [MSHR_ID_WIDTH:0] i_busy_count,

    // Lines installed by a tag write and lines a snoop took from the cache
    input logic i_install_valid,
    input line_addr_t i_install_line,
    input colour_t i_install_colour,
    input dc_way_t i_install_way,
    input logic i_lost_valid,
    input line_addr_t i_lost_line,
    input colour_t i_lost_colour,

    // Write-back buffer state
    input logic [WBB_NUM-1:0] i_wbb_valid,
    input logic [WBB_NUM-1:0] i_wbb_known,
    input line_addr_t i_wbb_line[WBB_NUM],
    input dc_set_t i_wbb_set[WBB_NUM],

    // Set of the snoop being resolved in the cache
    input logic i_snoop_busy,
    input dc_set_t i_snoop_set,

    // Victim proposal (sets in LS3, checked victims in LS4) and eviction
    output dc_set_t o_victim_set[VICTIM_REQS],
    input logic [VICTIM_REQS-1:0] i_victim_valid,
    input dc_way_t i_victim_way[VICTIM_REQS],
    input line_state_e i_victim_state[VICTIM_REQS],
    output logic o_alloc_valid,
    output dc_set_t o_alloc_set,
    output dc_way_t o_alloc_way,
    output logic o_alloc_writeback,
    output wbb_id_t o_alloc_wbb_id,

    // New entries and merges
    output mshr_new_t o_new,
    output wbb_new_t o_wbb_new,
    output logic [MSHR_NUM-1:0] o_merge[LD_PIPES],

    // Completion owed to a stale ownership request
    output logic o_stale_done_valid,
    input  logic i_stale_done_taken,

    // Wake for the misses that a dropped claim refused
    output logic o_claim_wake
);

  // LS2 to LS3
  line_addr_t ls3_line_r[LD_PIPES];
  colour_t ls3_colour_r[LD_PIPES];

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ls3_line_r[p]   <= i_ls2[p].pa[PA_WIDTH-1:LINE_OFFSET_WIDTH];
      ls3_colour_r[p] <= i_ls2[p].va[PAGE_OFFSET_WIDTH+:COLOUR_WIDTH];
    end
  end

  // LS3 line match, registered for LS4
  dc_set_t ls3_set[LD_PIPES];
  logic [MSHR_NUM-1:0] same_nxt[LD_PIPES];
  logic [MSHR_NUM-1:0] other_nxt[LD_PIPES];
  logic [WBB_NUM-1:0] wbb_nxt[LD_PIPES];
  logic [WBB_NUM-1:0] wbb_maybe_nxt[LD_PIPES];

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ls3_set[p] = set_of(ls3_line_r[p][SET_LINE_BITS-1:0], ls3_colour_r[p]);
      for (int k = 0; k < MSHR_NUM; k++) begin
        same_nxt[p][k] = i_mshr_valid[k] && (i_mshr_line[k] == ls3_line_r[p]) &&
            (i_mshr_colour[k] == ls3_colour_r[p]);
        other_nxt[p][k] = i_mshr_valid[k] && (i_mshr_line[k] == ls3_line_r[p]) &&
            (i_mshr_colour[k] != ls3_colour_r[p]);
      end
      for (int j = 0; j < WBB_NUM; j++) begin
        wbb_nxt[p][j] = i_wbb_valid[j] && i_wbb_known[j] && (i_wbb_line[j] == ls3_line_r[p]);
        wbb_maybe_nxt[p][j] = i_wbb_valid[j] && !i_wbb_known[j] && (i_wbb_set[j] == ls3_set[p]);
      end
    end
  end

  // Ownership claim. The LS3 line is compared with the claimed line and with
  // the request being decided, which may claim its line in this cycle.
  logic claim_valid_r;
  line_addr_t claim_line_r;
  line_addr_t req_line_r;
  logic [LD_PIPES-1:0] ls3_claim_eq;
  logic [LD_PIPES-1:0] ls3_req_eq;
  logic [LD_PIPES-1:0] claim_match_r;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ls3_claim_eq[p] = (ls3_line_r[p] == claim_line_r);
      ls3_req_eq[p]   = (ls3_line_r[p] == req_line_r);
    end
  end

  logic [LD_PIPES-1:0] ls4_valid_r;
  logic [LD_PIPES-1:0] ls4_prefetch_r;
  line_addr_t ls4_line_r[LD_PIPES];
  colour_t ls4_colour_r[LD_PIPES];
  logic [MSHR_NUM-1:0] same_r[LD_PIPES];
  logic [MSHR_NUM-1:0] other_r[LD_PIPES];
  logic [WBB_NUM-1:0] wbb_r[LD_PIPES];
  logic [WBB_NUM-1:0] wbb_maybe_r[LD_PIPES];
  logic pipes_line_eq_r;
  logic pipes_colour_eq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls4_valid_r <= '0;
      for (int p = 0; p < LD_PIPES; p++) begin
        same_r[p] <= '0;
        other_r[p] <= '0;
        wbb_r[p] <= '0;
        wbb_maybe_r[p] <= '0;
      end
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        ls4_valid_r[p] <= i_ls3_miss[p].valid;
        same_r[p] <= same_nxt[p];
        other_r[p] <= other_nxt[p];
        wbb_r[p] <= wbb_nxt[p];
        wbb_maybe_r[p] <= wbb_maybe_nxt[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ls4_prefetch_r[p] <= i_ls3_miss[p].prefetch;
      ls4_line_r[p] <= ls3_line_r[p];
      ls4_colour_r[p] <= ls3_colour_r[p];
    end
    pipes_line_eq_r   <= (ls3_line_r[0] == ls3_line_r[1]);
    pipes_colour_eq_r <= (ls3_colour_r[0] == ls3_colour_r[1]);
    claim_match_r     <= o_own_claimed ? ls3_req_eq : ls3_claim_eq;
  end

  // Previous cycle's allocation
  logic prev_valid_r;
  mshr_id_t prev_id_r;
  line_addr_t prev_line_r;
  colour_t prev_colour_r;
  dc_set_t prev_set_r;
  dc_way_t prev_way_r;
  logic prev_own_r;
  logic prev_pipe_r;
  logic prev_writeback_r;

  // Victim proposal for the ownership request, made in the previous cycle for
  // the set of the registered request or for the set of the next line
  logic own_proposed_r;
  dc_set_t own_proposed_set_r;
  logic own_proposed;
  logic own_propose_next;

  // Ways filled recently
  logic [FRESH_CYCLES-1:0] fresh_valid_r;
  dc_set_t fresh_set_r[FRESH_CYCLES];
  dc_way_t fresh_way_r[FRESH_CYCLES];

  // Ownership event history
  logic [OWN_HISTORY-1:0] line_seen_valid_r;
  line_addr_t line_seen_r[OWN_HISTORY];
  colour_t line_seen_colour_r[OWN_HISTORY];
  logic [OWN_HISTORY-1:0] way_seen_valid_r;
  dc_set_t way_seen_set_r[OWN_HISTORY];
  dc_way_t way_seen_way_r[OWN_HISTORY];
  logic [DC_SETS-1:0] line_spilled_r;
  logic [DC_SETS-1:0] way_spilled_r;
  logic line_push;
  line_addr_t line_push_line;
  colour_t line_push_colour;

  logic own_sticky_r;
  logic stale_valid_r;

  // Free entries
  logic free_any;
  mshr_id_t new_id;
  logic wbb_free_any;
  wbb_id_t wbb_new_id;
  logic prefetch_room;
  logic wake_pending;

  // Entries that a reduced build leaves out are never free
  localparam logic [MSHR_NUM-1:0] MSHR_HELD = {MSHR_NUM{1'b1}} >> (MSHR_NUM - MSHRS);
  localparam logic [WBB_NUM-1:0] WBB_HELD = {WBB_NUM{1'b1}} >> (WBB_NUM - WBB_ENTRIES);

  logic [MSHR_NUM-1:0] mshr_free;
  logic [ WBB_NUM-1:0] wbb_free;

  assign mshr_free = ~i_mshr_valid & MSHR_HELD;
  assign wbb_free = ~i_wbb_valid & WBB_HELD;
  assign free_any = (mshr_free != '0);
  assign new_id = mshr_first(mshr_free);
  assign wbb_free_any = (wbb_free != '0);
  assign wbb_new_id = wbb_first(wbb_free);
  assign prefetch_room = (i_busy_count < (MSHR_ID_WIDTH + 1)'(VPF_MSHR_LIMIT));
  assign wake_pending = (i_busy_count != '0) || (i_wbb_valid != '0);

  // LS4 line state per pipe. A miss merges only before the first fill beat
  // arrives, because the beat notices and the fill_done that wake waiters may
  // already have gone by the time its LDQ entry is written.
  logic [MSHR_NUM-1:0] mergeable;
  logic [MSHR_NUM-1:0] own_mergeable;
  logic [MSHR_NUM-1:0] prev_onehot;
  dc_set_t ls4_set[LD_PIPES];
  logic [MSHR_NUM-1:0] target[LD_PIPES];
  logic [MSHR_NUM-1:0] busy_target[LD_PIPES];
  logic [LD_PIPES-1:0] same_gone;
  logic [LD_PIPES-1:0] other_done;
  logic [LD_PIPES-1:0] in_wbb;
  logic [LD_PIPES-1:0] wbb_maybe;
  logic [LD_PIPES-1:0] claimed;
  logic [LD_PIPES-1:0] need_alloc;
  logic [LD_PIPES-1:0] blocked;
  logic [LD_PIPES-1:0] prefetch;
  logic [LD_PIPES-1:0] eligible;
  logic [LD_PIPES-1:0] demand_eligible;

  always_comb begin
    mergeable = i_mshr_valid & ~i_mshr_filling;
    own_mergeable = i_mshr_valid & ~i_mshr_done;
    prev_onehot = prev_valid_r ? (MSHR_NUM'(1) << prev_id_r) : '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      logic prev_line_eq;
      logic prev_colour_eq;
      prev_line_eq = prev_valid_r && (prev_line_r == ls4_line_r[p]);
      prev_colour_eq = (prev_colour_r == ls4_colour_r[p]);
      ls4_set[p] = set_of(ls4_line_r[p][SET_LINE_BITS-1:0], ls4_colour_r[p]);
      target[p] = (same_r[p] & mergeable) | ((prev_line_eq && prev_colour_eq) ? prev_onehot : '0);
      busy_target[p] = (other_r[p] & mergeable) |
          ((prev_line_eq && !prev_colour_eq) ? prev_onehot : '0);
      same_gone[p] = (same_r[p] != '0) && ((same_r[p] & mergeable) == '0);
      other_done[p] = ((other_r[p] & i_mshr_valid & i_mshr_filling) != '0);
      in_wbb[p] = ((wbb_r[p] & i_wbb_valid) != '0);
      wbb_maybe[p] = ((wbb_maybe_r[p] & i_wbb_valid) != '0) ||
          (prev_writeback_r && (prev_set_r == ls4_set[p]));
      claimed[p] = claim_valid_r && claim_match_r[p];
      need_alloc[p] = (target[p] == '0) && !same_gone[p] && (busy_target[p] == '0) &&
          !other_done[p] && !in_wbb[p] && !wbb_maybe[p] && !claimed[p];
      blocked[p] = (prev_valid_r && (prev_set_r == ls4_set[p])) ||
          (i_snoop_busy && (i_snoop_set == ls4_set[p]));
      prefetch[p] = ls4_prefetch_r[p];
      eligible[p] = ls4_valid_r[p] && need_alloc[p] && !blocked[p] &&
          (!prefetch[p] || prefetch_room);
      demand_eligible[p] = eligible[p] && !prefetch[p];
    end
  end

  // Ownership request, registered with its line compares. In every cycle we
  // compare two candidates, the request on the port and the line that the
  // store buffer will show after it, and register the one that the port shows
  // in the next cycle: the request on the port while it is not taken, else the
  // next line. i_own_held then says that the port shows the registered copy,
  // and the decision below is made for it from flops.
  localparam int OWN_PORT = 0;
  localparam int OWN_NEXT = 1;
  localparam int OWN_CANDIDATES = 2;

  line_addr_t candidate_line[OWN_CANDIDATES];
  colour_t candidate_colour[OWN_CANDIDATES];
  logic [OWN_CANDIDATES-1:0] candidate_upgrade;
  dc_way_t candidate_way[OWN_CANDIDATES];
  dc_set_t candidate_set[OWN_CANDIDATES];
  logic [MSHR_NUM-1:0] candidate_line_match[OWN_CANDIDATES];
  logic [MSHR_NUM-1:0] candidate_way_match[OWN_CANDIDATES];
  logic [WBB_NUM-1:0] candidate_wbb[OWN_CANDIDATES];
  logic [WBB_NUM-1:0] candidate_wbb_maybe[OWN_CANDIDATES];
  logic [OWN_HISTORY-1:0] candidate_line_seen[OWN_CANDIDATES];
  logic [LD_PIPES-1:0] candidate_ls3_line_eq[OWN_CANDIDATES];
  logic [LD_PIPES-1:0] candidate_ls4_line_eq[OWN_CANDIDATES];

  always_comb begin
    candidate_line[OWN_PORT] = i_own_line;
    candidate_colour[OWN_PORT] = i_own_colour;
    candidate_upgrade[OWN_PORT] = i_own_upgrade;
    candidate_way[OWN_PORT] = i_own_way;
    candidate_line[OWN_NEXT] = i_own_next_line;
    candidate_colour[OWN_NEXT] = i_own_next_colour;
    candidate_upgrade[OWN_NEXT] = i_own_next_upgrade;
    candidate_way[OWN_NEXT] = i_own_next_way;
    for (int c = 0; c < OWN_CANDIDATES; c++) begin
      candidate_set[c] = set_of(candidate_line[c][SET_LINE_BITS-1:0], candidate_colour[c]);
      for (int k = 0; k < MSHR_NUM; k++) begin
        candidate_line_match[c][k] = i_mshr_valid[k] && (i_mshr_line[k] == candidate_line[c]);
        candidate_way_match[c][k] = i_mshr_valid[k] &&
            (set_of(i_mshr_line[k][SET_LINE_BITS-1:0], i_mshr_colour[k]) == candidate_set[c]) &&
            (i_mshr_way[k] == candidate_way[c]);
      end
      for (int j = 0; j < WBB_NUM; j++) begin
        candidate_wbb[c][j] = i_wbb_valid[j] && i_wbb_known[j] && (i_wbb_line[j] == candidate_line[c]);
        candidate_wbb_maybe[c][j] = i_wbb_valid[j] && !i_wbb_known[j] && (i_wbb_set[j] == candidate_set[c]);
      end

      // Matched against the history as it stands after this cycle's push
      for (int h = 1; h < OWN_HISTORY; h++) begin
        candidate_line_seen[c][h] = (line_seen_r[line_push?h-1 : h] == candidate_line[c]);
      end
      candidate_line_seen[c][0] = line_push ? (line_push_line == candidate_line[c]) :
          (line_seen_r[0] == candidate_line[c]);

      for (int p = 0; p < LD_PIPES; p++) begin
        candidate_ls3_line_eq[c][p] = (ls3_line_r[p] == candidate_line[c]);
        candidate_ls4_line_eq[c][p] = (ls4_line_r[p] == candidate_line[c]);
      end
    end
  end

  logic own_keep;
  logic own_source;

  assign own_keep   = i_own_valid && !o_own_ready;
  assign own_source = own_keep ? 1'(OWN_PORT) : 1'(OWN_NEXT);

  logic req_valid_r;
  colour_t req_colour_r;
  logic req_upgrade_r;
  dc_way_t req_way_r;
  logic [MSHR_NUM-1:0] req_line_match_r;
  logic [MSHR_NUM-1:0] req_way_match_r;
  logic [WBB_NUM-1:0] req_wbb_r;
  logic [WBB_NUM-1:0] req_wbb_maybe_r;
  logic [OWN_HISTORY-1:0] req_line_seen_r;
  logic [LD_PIPES-1:0] req_ls4_line_eq_r;
  logic [LD_PIPES-1:0] req_prev_line_eq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= own_keep || i_own_next_valid;
    end
  end

  // The LS3 match becomes the LS4 match, and the LS4 match is kept for the
  // pipe that allocates in this cycle
  always_ff @(posedge i_clk) begin
    req_line_r <= candidate_line[own_source];
    req_colour_r <= candidate_colour[own_source];
    req_upgrade_r <= candidate_upgrade[own_source];
    req_way_r <= candidate_way[own_source];
    req_line_match_r <= candidate_line_match[own_source];
    req_way_match_r <= candidate_way_match[own_source];
    req_wbb_r <= candidate_wbb[own_source];
    req_wbb_maybe_r <= candidate_wbb_maybe[own_source];
    req_line_seen_r <= candidate_line_seen[own_source];
    req_ls4_line_eq_r <= candidate_ls3_line_eq[own_source];
    req_prev_line_eq_r <= candidate_ls4_line_eq[own_source];
  end

  // Decision for the registered request
  dc_set_t own_set;
  logic own_valid;
  logic own_prev_line_eq;
  logic [MSHR_NUM-1:0] own_line_match;
  logic own_way_match;
  logic [MSHR_NUM-1:0] own_wait_match;
  logic [OWN_HISTORY-1:0] own_line_seen;
  logic [OWN_HISTORY-1:0] own_way_seen;
  logic own_event;
  logic own_way_taken;
  logic own_in_wbb;
  logic own_wbb_maybe;
  logic own_stale;
  logic own_wait;
  logic own_stale_accept;
  logic own_need_alloc;
  logic own_blocked;
  logic own_eligible;

  assign own_valid = i_own_held && req_valid_r;
  assign own_set = set_of(req_line_r[SET_LINE_BITS-1:0], req_colour_r);

  // An MSHR that a pipe allocated in the previous cycle was compared as that
  // pipe's LS4 line. One that the ownership port allocated was for another
  // line, because a taken request leaves the port.
  assign own_prev_line_eq = prev_valid_r && !prev_own_r && req_prev_line_eq_r[prev_pipe_r];
  assign own_line_match = (req_line_match_r & i_mshr_valid) | (own_prev_line_eq ? prev_onehot : '0);
  assign own_way_match = ((req_way_match_r & i_mshr_valid) != '0) ||
      (prev_valid_r && (prev_set_r == own_set) && (prev_way_r == req_way_r));
  assign own_line_seen = req_line_seen_r & line_seen_valid_r;
  assign own_in_wbb = ((req_wbb_r & i_wbb_valid) != '0);
  assign own_wbb_maybe = ((req_wbb_maybe_r & i_wbb_valid) != '0) ||
      (prev_writeback_r && (prev_set_r == own_set));

  always_comb begin
    for (int h = 0; h < OWN_HISTORY; h++) begin
      own_way_seen[h] = req_upgrade_r && way_seen_valid_r[h] && (way_seen_set_r[h] == own_set) &&
          (way_seen_way_r[h] == req_way_r);
    end
  end

  // The store buffer's lookup is stale when its line was installed, upgraded
  // or snooped out since, or when the way it holds in S was taken as a victim.
  // It may have looked the line up long before it presents the request, so each
  // such event stays in a history until a stale request uses it or newer events
  // push it out, and an event pushed out marks its whole set. A stale request
  // is taken without going to the L2 and completes with a fill_done for MSHR 0,
  // so the store buffer looks the line up again.
  assign own_event = (i_install_valid && (i_install_line == req_line_r)) ||
      (i_lost_valid && (i_lost_line == req_line_r));
  assign own_wait_match = own_line_match & own_mergeable;

  // Another request evicts an Upgrade's way only in a cycle the Upgrade is not
  // taken as a new MSHR, so that eviction only needs to be remembered
  assign own_way_taken = req_upgrade_r && o_alloc_valid && (o_alloc_set == own_set) &&
      (o_alloc_way == req_way_r);
  assign own_stale = ((own_line_match & i_mshr_done) != '0) || (own_line_seen != '0) ||
      (own_way_seen != '0) || line_spilled_r[own_set] ||
      (req_upgrade_r && (way_spilled_r[own_set] || own_way_match)) || own_event || own_sticky_r;
  assign own_wait = own_valid && (own_wait_match != '0);
  assign own_stale_accept = own_valid && !own_wait && own_stale && !stale_valid_r;
  assign own_need_alloc = own_valid && !own_wait && !own_stale && !own_in_wbb && !own_wbb_maybe;
  assign own_blocked = !req_upgrade_r && ((prev_valid_r && (prev_set_r == own_set)) ||
      (i_snoop_busy && (i_snoop_set == own_set)));
  assign own_proposed = own_proposed_r && (own_proposed_set_r == own_set);
  assign own_eligible = own_need_alloc && !own_blocked && (req_upgrade_r || own_proposed);

  // One allocation slot: ownership request, then demand misses, then prefetches
  logic win_own;
  logic [LD_PIPES-1:0] win;
  logic any_win;
  logic win_upgrade;
  line_addr_t win_line;
  colour_t win_colour;
  dc_set_t win_set;
  logic victim_valid;
  dc_way_t victim_way;
  line_state_e victim_state;
  logic victim_dirty;
  logic victim_fresh;
  logic writeback;
  logic resources_ok;
  logic alloc_fire;
  miss_result_e wait_result;

  assign win_own = own_eligible;
  assign win[0] = !win_own && (demand_eligible[0] || (eligible[0] && !demand_eligible[1]));
  assign win[1] = !win_own && !win[0] && eligible[1];
  assign any_win = win_own || (win != '0);
  assign win_upgrade = win_own && req_upgrade_r;

  always_comb begin
    if (win_own) begin
      win_line = req_line_r;
      win_colour = req_colour_r;
      win_set = own_set;
      victim_valid = i_victim_valid[VICTIM_OWN];
      victim_way = i_victim_way[VICTIM_OWN];
      victim_state = i_victim_state[VICTIM_OWN];
    end else if (win[0]) begin
      win_line = ls4_line_r[0];
      win_colour = ls4_colour_r[0];
      win_set = ls4_set[0];
      victim_valid = i_victim_valid[0];
      victim_way = i_victim_way[0];
      victim_state = i_victim_state[0];
    end else begin
      win_line = ls4_line_r[1];
      win_colour = ls4_colour_r[1];
      win_set = ls4_set[1];
      victim_valid = i_victim_valid[1];
      victim_way = i_victim_way[1];
      victim_state = i_victim_state[1];
    end
  end

  // A way filled in the last FRESH_CYCLES cycles is not evicted. Without this,
  // more store-buffer lines in one set than it has ways can evict each other's
  // ReadUnique fills before the store buffer looks them up and pins them, and
  // loads to the line lose it before their replay reads it. Each requester's
  // proposal is checked before the winner is known, to keep the check off the
  // path through the ownership decision.
  dc_set_t request_set[VICTIM_REQS];
  logic [VICTIM_REQS-1:0] request_fresh;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      request_set[p] = ls4_set[p];
    end
    request_set[VICTIM_OWN] = own_set;
    for (int r = 0; r < VICTIM_REQS; r++) begin
      logic [DC_WAYS-1:0] fresh_ways;
      fresh_ways = '0;
      for (int h = 0; h < FRESH_CYCLES; h++) begin
        if (fresh_valid_r[h] && (fresh_set_r[h] == request_set[r])) begin
          fresh_ways[fresh_way_r[h]] = 1'b1;
        end
      end
      request_fresh[r] = fresh_ways[i_victim_way[r]];
    end
  end

  // Victims are proposed for the LS3 lines and for the ownership request that
  // is decided in the next cycle. Once the request being decided now has its
  // proposal, or needs none, we guess that it is taken and propose for the
  // next line. A request is then taken in its first cycle on the port, and a
  // run of requests keeps one allocation per cycle. A wrong guess costs the
  // request on the port one cycle.
  assign own_propose_next = i_own_next_valid &&
      (!i_own_valid || (own_valid && (req_upgrade_r || own_proposed)));

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      o_victim_set[p] = ls3_set[p];
    end
    o_victim_set[VICTIM_OWN] = own_propose_next ? candidate_set[OWN_NEXT] : candidate_set[OWN_PORT];
  end

  assign victim_dirty = (victim_state == LINE_M);
  assign victim_fresh = win_own ? request_fresh[VICTIM_OWN] :
      (win[0] ? request_fresh[0] : request_fresh[1]);
  assign writeback = !win_upgrade && victim_dirty;
  assign resources_ok = free_any &&
      (win_upgrade || (victim_valid && !victim_fresh && (!victim_dirty || wbb_free_any)));
  assign alloc_fire = any_win && resources_ok;

  // FULL only while a later o_miss_wake is certain. A fresh victim frees itself
  // with time, not with a wake, so that wait is a retry.
  assign wait_result = (wake_pending && !(victim_valid && victim_fresh)) ? MISS_FULL : MISS_RETRY;

  // Misses that join this cycle's new MSHR
  logic [LD_PIPES-1:0] joins;
  logic [LD_PIPES-1:0] joins_colour;

  always_comb begin
    joins[0] = alloc_fire && win_own && req_ls4_line_eq_r[0];
    joins_colour[0] = (req_colour_r == ls4_colour_r[0]);
    if (win_own) begin
      joins[1] = alloc_fire && req_ls4_line_eq_r[1];
      joins_colour[1] = (req_colour_r == ls4_colour_r[1]);
    end else begin
      joins[1] = alloc_fire && win[0] && pipes_line_eq_r;
      joins_colour[1] = pipes_colour_eq_r;
    end
  end

  // Secondary slots, of which pipe 1 needs two when pipe 0 merges into the
  // same MSHR
  logic [LD_PIPES-1:0] slots_ok;
  logic merge0;

  assign slots_ok[0] = ((target[0] & i_mshr_slots_left) != '0);
  assign merge0 = ls4_valid_r[0] && !prefetch[0] && (target[0] != '0) && slots_ok[0];
  assign slots_ok[1] = (merge0 && (target[0] == target[1])) ?
      ((target[1] & i_mshr_two_slots_left) != '0) : ((target[1] & i_mshr_slots_left) != '0);

  // LS4 outcome per pipe
  logic [LD_PIPES-1:0] new_merge;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      o_miss_rsp[p].result = MISS_NONE;
      o_miss_rsp[p].mshr_id = new_id;
      o_merge[p] = '0;
      new_merge[p] = 1'b0;
      if (ls4_valid_r[p]) begin
        if (prefetch[p]) begin
          o_miss_rsp[p].result = (win[p] && alloc_fire) ? MISS_ALLOC : MISS_FULL;
        end else if (target[p] != '0) begin
          o_miss_rsp[p].mshr_id = mshr_first(target[p]);
          if (slots_ok[p]) begin
            o_miss_rsp[p].result = MISS_MERGE;
            o_merge[p] = target[p];
          end else begin
            o_miss_rsp[p].result = MISS_LINE_BUSY;
          end
        end else if (same_gone[p]) begin
          o_miss_rsp[p].result = MISS_RETRY;
        end else if (busy_target[p] != '0) begin
          o_miss_rsp[p].result  = MISS_LINE_BUSY;
          o_miss_rsp[p].mshr_id = mshr_first(busy_target[p]);
        end else if (other_done[p]) begin
          o_miss_rsp[p].result = MISS_RETRY;
        end else if (in_wbb[p]) begin
          o_miss_rsp[p].result = MISS_FULL;
        end else if (wbb_maybe[p]) begin
          o_miss_rsp[p].result = MISS_RETRY;
        end else if (joins[p]) begin
          o_miss_rsp[p].result = joins_colour[p] ? MISS_MERGE : MISS_LINE_BUSY;
          new_merge[p] = joins_colour[p];
        end else if (claimed[p]) begin
          o_miss_rsp[p].result = MISS_FULL;
        end else if (win[p]) begin
          o_miss_rsp[p].result = alloc_fire ? MISS_ALLOC : wait_result;
        end else if (blocked[p] || alloc_fire) begin
          o_miss_rsp[p].result = MISS_RETRY;
        end else begin
          o_miss_rsp[p].result = wait_result;
        end
      end
    end
  end

  assign o_miss_rsp_valid = ls4_valid_r;

  // Ownership claim. A request that is told to wait on another MSHR of its line,
  // or is stale, claims the line unless another live claim stands, and every
  // later answer to the claimed line keeps the claim. It drops in the cycle in
  // which the store buffer or the head engine reports that no claimant is left,
  // and the misses it refused are woken in the next cycle. The requester samples
  // o_own_claimed only with o_own_ready, so we leave the allocation out of it.
  logic claim_held;

  assign claim_held = claim_valid_r && i_own_claim_live;
  assign o_own_claimed = claim_held ? (claim_line_r == req_line_r) : (own_wait || own_stale_accept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_valid_r <= 1'b0;
      o_claim_wake  <= 1'b0;
    end else begin
      claim_valid_r <= claim_held || o_own_claimed;
      o_claim_wake  <= claim_valid_r && !claim_held;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_own_claimed) begin
      claim_line_r <= req_line_r;
    end
  end

  // Ownership handshake
  assign o_own_ready = own_wait || own_stale_accept || (win_own && alloc_fire);
  assign o_own_waits = own_wait;

  always_comb begin
    if (own_wait) begin
      o_own_mshr_id = mshr_first(own_wait_match);
    end else if (own_stale_accept) begin
      o_own_mshr_id = STALE_MSHR_ID;
    end else begin
      o_own_mshr_id = new_id;
    end
  end

  // Eviction in the cache
  assign o_alloc_valid = alloc_fire && !win_upgrade;
  assign o_alloc_set = win_set;
  assign o_alloc_way = victim_way;
  assign o_alloc_writeback = writeback;
  assign o_alloc_wbb_id = wbb_new_id;

  // New MSHR and write-back entry
  always_comb begin
    o_new.valid = alloc_fire;
    o_new.id = new_id;
    o_new.line = win_line;
    o_new.colour = win_colour;
    o_new.way = win_upgrade ? req_way_r : victim_way;
    if (!win_own) begin
      o_new.op = L2_REQ_READ_SHARED;
    end else if (req_upgrade_r) begin
      o_new.op = L2_REQ_UPGRADE;
    end else begin
      o_new.op = L2_REQ_READ_UNIQUE;
    end
    o_new.own = win_own;
    o_new.writeback = writeback;
    o_new.wbb_id = wbb_new_id;
    o_new.count = SECONDARY_WIDTH'(new_merge[0]) + SECONDARY_WIDTH'(new_merge[1]);

    o_wbb_new.valid = alloc_fire && writeback;
    o_wbb_new.id = wbb_new_id;
    o_wbb_new.set = win_set;
  end

  // Allocation registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
      prev_writeback_r <= 1'b0;
      own_sticky_r <= 1'b0;
      stale_valid_r <= 1'b0;
      own_proposed_r <= 1'b0;
    end else begin
      own_proposed_r <= i_own_valid || i_own_next_valid;
      prev_valid_r <= alloc_fire;
      prev_writeback_r <= alloc_fire && writeback;
      own_sticky_r <= own_valid && !o_own_ready && (own_sticky_r || own_event || own_way_taken);
      if (own_stale_accept) begin
        stale_valid_r <= 1'b1;
      end else if (i_stale_done_taken) begin
        stale_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    prev_id_r <= new_id;
    prev_line_r <= win_line;
    prev_colour_r <= win_colour;
    prev_set_r <= win_set;
    prev_way_r <= o_new.way;
    prev_own_r <= win_own;
    prev_pipe_r <= !win[0];
    own_proposed_set_r <= o_victim_set[VICTIM_OWN];
  end

  // Recent fills, one stage per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_valid_r <= '0;
    end else begin
      fresh_valid_r <= {fresh_valid_r[FRESH_CYCLES-2:0], i_install_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    fresh_set_r[0] <= set_of(i_install_line[SET_LINE_BITS-1:0], i_install_colour);
    fresh_way_r[0] <= i_install_way;
    for (int h = 1; h < FRESH_CYCLES; h++) begin
      fresh_set_r[h] <= fresh_set_r[h-1];
      fresh_way_r[h] <= fresh_way_r[h-1];
    end
  end

  // Event history for stale ownership requests. An install and a snoop loss
  // in the same cycle are rare, so the loss then marks its set at once.
  logic [OWN_HISTORY-1:0] line_kept;
  logic [OWN_HISTORY-1:0] way_kept;
  logic [DC_SETS-1:0] line_spilled_nxt;
  logic [DC_SETS-1:0] way_spilled_nxt;

  assign line_push = i_install_valid || i_lost_valid;
  assign line_push_line = i_install_valid ? i_install_line : i_lost_line;
  assign line_push_colour = i_install_valid ? i_install_colour : i_lost_colour;
  assign line_kept = line_seen_valid_r & ~(own_stale_accept ? own_line_seen : '0);
  assign way_kept = way_seen_valid_r & ~(own_stale_accept ? own_way_seen : '0);

  always_comb begin
    line_spilled_nxt = line_spilled_r;
    way_spilled_nxt  = way_spilled_r;
    if (line_push && line_kept[OWN_HISTORY-1]) begin
      line_spilled_nxt[set_of(line_seen_r[OWN_HISTORY-1][SET_LINE_BITS-1:0],
                              line_seen_colour_r[OWN_HISTORY-1])] = 1'b1;
    end
    if (i_install_valid && i_lost_valid) begin
      line_spilled_nxt[set_of(i_lost_line[SET_LINE_BITS-1:0], i_lost_colour)] = 1'b1;
    end
    if (o_alloc_valid && way_kept[OWN_HISTORY-1]) begin
      way_spilled_nxt[way_seen_set_r[OWN_HISTORY-1]] = 1'b1;
    end
    if (own_stale_accept) begin
      line_spilled_nxt[own_set] = 1'b0;
      if (req_upgrade_r) begin
        way_spilled_nxt[own_set] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_seen_valid_r <= '0;
      way_seen_valid_r <= '0;
      line_spilled_r <= '0;
      way_spilled_r <= '0;
    end else begin
      line_seen_valid_r <= line_push ? {line_kept[OWN_HISTORY-2:0], 1'b1} : line_kept;
      way_seen_valid_r <= o_alloc_valid ? {way_kept[OWN_HISTORY-2:0], 1'b1} : way_kept;
      line_spilled_r <= line_spilled_nxt;
      way_spilled_r <= way_spilled_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (line_push) begin
      line_seen_r[0] <= line_push_line;
      line_seen_colour_r[0] <= line_push_colour;
      for (int h = 1; h < OWN_HISTORY; h++) begin
        line_seen_r[h] <= line_seen_r[h-1];
        line_seen_colour_r[h] <= line_seen_colour_r[h-1];
      end
    end
    if (o_alloc_valid) begin
      way_seen_set_r[0] <= o_alloc_set;
      way_seen_way_r[0] <= o_alloc_way;
      for (int h = 1; h < OWN_HISTORY; h++) begin
        way_seen_set_r[h] <= way_seen_set_r[h-1];
        way_seen_way_r[h] <= way_seen_way_r[h-1];
      end
    end
  end

  assign o_stale_done_valid = stale_valid_r;

`ifndef SYNTHESIS
  logic new_line_present;

  always_comb begin
    new_line_present = 1'b0;
    for (int k = 0; k < MSHR_NUM; k++) begin
      new_line_present |= i_mshr_valid[k] && (i_mshr_line[k] == win_line);
    end
  end

  // Every LS4 miss is answered with a wait that ends. ALLOC and MERGE name
  // the new MSHR or one that holds the line and colour and has taken no fill
  // beat, LINE_BUSY one that holds the line, and FULL comes only while an MSHR
  // or write-back entry is busy. A prefetch allocates or is dropped.
  logic [LD_PIPES-1:0] outcome_named;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      mshr_id_t id;
      logic held;
      logic held_colour;
      logic is_new;
      logic is_new_colour;
      id = o_miss_rsp[p].mshr_id;
      held = i_mshr_valid[id] && !i_mshr_filling[id] && (i_mshr_line[id] == ls4_line_r[p]);
      held_colour = held && (i_mshr_colour[id] == ls4_colour_r[p]);
      is_new = o_new.valid && (o_new.id == id) && (o_new.line == ls4_line_r[p]);
      is_new_colour = is_new && (o_new.colour == ls4_colour_r[p]);
      case (o_miss_rsp[p].result)
        MISS_ALLOC: outcome_named[p] = is_new_colour;
        MISS_MERGE:
        outcome_named[p] = !prefetch[p] &&
            ((held_colour && (o_merge[p] == (MSHR_NUM'(1) << id))) ||
             (is_new_colour && (o_merge[p] == '0)));
        MISS_LINE_BUSY: outcome_named[p] = !prefetch[p] && (held || is_new) && (o_merge[p] == '0);
        MISS_FULL:
        outcome_named[p] = prefetch[p] || (i_busy_count != '0) || (i_wbb_valid != '0) ||
            claim_valid_r;
        MISS_RETRY: outcome_named[p] = !prefetch[p];
        default: outcome_named[p] = 1'b0;
      endcase
      outcome_named[p] = outcome_named[p] || !ls4_valid_r[p];
    end
  end

  // The store buffer is answered with an MSHR that holds its line and is
  // not yet done, with the new MSHR, or with the stale id
  logic own_named;
  logic own_new;

  assign own_new = o_new.valid && o_new.own;
  assign own_named = !o_own_ready ||
      (i_mshr_valid[o_own_mshr_id] && !i_mshr_done[o_own_mshr_id] &&
       (i_mshr_line[o_own_mshr_id] == i_own_line)) ||
      (own_new && (o_new.id == o_own_mshr_id) && (o_new.line == i_own_line) &&
       (o_new.colour == i_own_colour)) || (!own_new && (o_own_mshr_id == STALE_MSHR_ID));

  // The request is taken only while the port shows the registered copy, and a
  // new MSHR for it takes the port's line, colour, request and way
  logic own_on_port;

  assign own_on_port = (!o_own_ready || (i_own_valid && i_own_held)) &&
      (!own_new || ((o_new.line == i_own_line) && (o_new.colour == i_own_colour) &&
                    ((o_new.op == L2_REQ_UPGRADE) == i_own_upgrade) &&
                    (!i_own_upgrade || (o_new.way == i_own_way))));

  // Each new MSHR has exactly one requester that was told it allocated
  logic [1:0] new_owners;
  logic one_owner;

  always_comb begin
    new_owners = 2'(own_new && o_own_ready);
    for (int p = 0; p < LD_PIPES; p++) begin
      new_owners += 2'(ls4_valid_r[p] && (o_miss_rsp[p].result == MISS_ALLOC));
    end
    one_owner = (new_owners == 2'(o_new.valid));
  end

  // An eviction never lands in the set of the previous cycle's allocation,
  // and takes a victim that the cache checked this cycle for that set
  logic check_new_valid_r;
  dc_set_t check_new_set_r;
  dc_set_t check_victim_set_r[VICTIM_REQS];
  logic set_spaced;
  logic victim_checked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_new_valid_r <= 1'b0;
    end else begin
      check_new_valid_r <= o_new.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    check_new_set_r <= set_of(o_new.line[SET_LINE_BITS-1:0], o_new.colour);
    check_victim_set_r <= o_victim_set;
  end

  always_comb begin
    set_spaced = !(o_alloc_valid && check_new_valid_r && (o_alloc_set == check_new_set_r));
    victim_checked = !o_alloc_valid;
    for (int r = 0; r < VICTIM_REQS; r++) begin
      victim_checked |= i_victim_valid[r] && (i_victim_way[r] == o_alloc_way) &&
          (check_victim_set_r[r] == o_alloc_set) &&
          (o_alloc_writeback == (i_victim_state[r] == LINE_M));
    end
  end

  logic [LD_PIPES-1:0] merge_unfilled;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      merge_unfilled[p] = ((o_merge[p] & (i_mshr_filling | ~i_mshr_valid)) == '0);
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      f_outcome_named : assert (outcome_named == '1);
      f_merge_unfilled : assert (merge_unfilled == '1);
      f_own_named : assert (own_named);
      f_own_on_port : assert (own_on_port);
      f_one_owner : assert (one_owner);
      f_alloc_free_entry : assert (!o_new.valid || !i_mshr_valid[o_new.id]);
      f_alloc_new_line : assert (!o_new.valid || !new_line_present);
      f_wbb_free_entry : assert (!o_wbb_new.valid || !i_wbb_valid[o_wbb_new.id]);
      f_set_spaced : assert (set_spaced);
      f_victim_checked : assert (victim_checked);
    end
  end
`else
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_pipe_checks
    a_ls3_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ls3_miss[p].valid |-> (i_ls3_miss[p].line == ls3_line_r[p]) &&
                              (i_ls3_miss[p].colour == ls3_colour_r[p]));
    a_ls4_answered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ls4_valid_r[p] |-> (o_miss_rsp[p].result != MISS_NONE));
    a_merge_before_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_merge[p] & i_mshr_filling) == '0);
    a_merge_unfilled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_unfilled[p]);
  end

  a_outcome_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outcome_named == '1);
  a_own_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_named);
  a_own_on_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_on_port);
  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) one_owner);
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_new.valid |-> !i_mshr_valid[o_new.id]);
  a_alloc_new_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_new.valid |-> !new_line_present);
  a_wbb_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wbb_new.valid |-> !i_wbb_valid[o_wbb_new.id]);
  a_alloc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_new.valid |-> (int'(o_new.id) < MSHRS) && (!o_wbb_new.valid || (int'(o_wbb_new.id) < WBB_ENTRIES)));
  a_set_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_spaced);
  a_victim_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) victim_checked);

  // A claimed line gets no new MSHR but its claimant's, and a claim without a
  // live claimant drops in the next cycle and wakes the misses it refused
  a_claim_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_new.valid && !o_new.own && claim_valid_r |-> o_new.line != claim_line_r);
  a_claim_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claim_valid_r && !i_own_claim_live && !o_own_claimed |=> !claim_valid_r && o_claim_wake);
  a_claim_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claim_held && (req_line_r == claim_line_r) |-> o_own_claimed);
  a_claim_made_on_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_own_claimed && !claim_held |-> o_own_ready && !(o_new.valid && o_new.own));
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_claim_checks
    a_claim_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ls4_valid_r[p] && claim_valid_r |-> claim_match_r[p] == (ls4_line_r[p] == claim_line_r));
  end
`endif
`endif

  // Pipes and size
  if (LD_PIPES != 2) begin : g_pipes_check
    $error("gl_mshr_alloc: the allocator is written for two load pipes");
  end
  if ((MSHRS < 2) || (MSHRS > MSHR_NUM)) begin : g_mshrs_check
    $error("gl_mshr_alloc: MSHRS must be from 2 to MSHR_NUM");
  end
  if ((WBB_ENTRIES < 1) || (WBB_ENTRIES > WBB_NUM)) begin : g_wbb_entries_check
    $error("gl_mshr_alloc: WBB_ENTRIES must be from 1 to WBB_NUM");
  end

endmodule
