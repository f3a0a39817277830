// Wait, wake and replay of parked loads. A parked entry holds one wait reason
// and the id it waits on (MSHR id or STQ index), and the matching event marks
// it ready. Each cycle we pick the two oldest ready entries and present them
// from flops on the replay ports, the older one on pipe 0. Loads waiting on a
// fill go first when the MSHRs announce the beat that carries their data, and
// they meet that beat in LS0.
module gl_ldq_replay
  import gl_pkg::*;
  import gl_ldq_pkg::*;
#(
    parameter int ENTRIES = LDQ_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Parking in LS3 or LS4, leaving when an op starts in LS0, squash
    input logic [PARK_PORTS-1:0] i_park_valid,
    input ldq_idx_t i_park_idx[PARK_PORTS],
    input wait_reason_e i_park_reason[PARK_PORTS],
    input wait_id_t i_park_id[PARK_PORTS],
    input logic [LDQ_DEPTH-1:0] i_leave,
    input logic [LDQ_DEPTH-1:0] i_squash,

    // Fill beat of the next cycle
    input logic i_fill_next_valid,
    input mshr_id_t i_fill_next_mshr_id,
    input logic i_fill_next_beat,
    input logic i_fill_next_last,
    input logic i_fill_next_no_data,

    // Wake events
    input fill_done_t i_fill_done,
    input logic i_miss_wake,
    input logic i_tlb_wake,
    input logic i_st_data_wake_valid,
    input logic [STQ_IDX_WIDTH-1:0] i_st_data_wake_idx,
    input logic [LDQ_DEPTH-1:0] i_st_addr_ready,

    // Entry view
    output wait_reason_e o_reason[LDQ_DEPTH],
    output logic [LDQ_DEPTH-1:0] o_fault,

    // Replay ports
    input ldq_idx_t i_head,
    input vaddr_t i_va[LDQ_DEPTH],
    input mem_size_e i_size[LDQ_DEPTH],
    output logic [LD_PIPES-1:0] o_replay_valid,
    input logic [LD_PIPES-1:0] i_replay_ready,
    output ldq_idx_t o_replay_idx[LD_PIPES],
    output vaddr_t o_replay_va[LD_PIPES],
    output mem_size_e o_replay_size[LD_PIPES],
    output logic [LD_PIPES-1:0] o_replay_from_fill
);

  // Cycles of wake history seen by a load that parks
  localparam int WAKE_HISTORY = 2;

  // VA bit that selects the half of the banks, and so the fill beat
  localparam int BEAT_BIT = DW_OFFSET_WIDTH + DC_BANK_WIDTH - 1;

  wait_reason_e reason_r[LDQ_DEPTH];
  wait_id_t id_r[LDQ_DEPTH];
  logic [LDQ_DEPTH-1:0] ready_r;
  logic [LDQ_DEPTH-1:0] fault_r;
  wait_reason_e reason_nxt[LDQ_DEPTH];
  wait_id_t id_nxt[LDQ_DEPTH];
  logic [LDQ_DEPTH-1:0] ready_nxt;
  logic [LDQ_DEPTH-1:0] fault_nxt;

  logic [WAKE_HISTORY-1:0] miss_wake_hist_r;
  logic [WAKE_HISTORY-1:0] tlb_wake_hist_r;
  logic [WAKE_HISTORY-1:0] st_wake_hist_valid_r;
  logic [STQ_IDX_WIDTH-1:0] st_wake_hist_idx_r[WAKE_HISTORY];
  logic miss_wake_recent;
  logic tlb_wake_recent;

  logic [PARK_PORTS-1:0] park_ready;
  logic [PARK_PORTS-1:0] park_fault;

  logic [LDQ_DEPTH-1:0] presented;
  logic [LDQ_DEPTH-1:0] candidates;
  ldq_pick_two_t picks;
  logic [LDQ_DEPTH-1:0] pick_onehot[LD_PIPES];
  ldq_idx_t pick_idx[LD_PIPES];
  logic [LD_PIPES-1:0] replay_valid_r;
  logic [LD_PIPES-1:0] replay_from_fill_r;
  ldq_idx_t replay_idx_r[LD_PIPES];
  vaddr_t replay_va_r[LD_PIPES];
  mem_size_e replay_size_r[LD_PIPES];

  // Whether an event satisfies a wait reason
  function automatic logic wait_met(input wait_reason_e reason, input logic fill_hit,
                                    input logic miss_wake, input logic tlb_wake, input logic st_hit,
                                    input logic st_addr_ready);
    case (reason)
      WAIT_REPLAY, WAIT_BANK: return 1'b1;
      WAIT_FILL: return fill_hit;
      WAIT_LINE_BUSY: return fill_hit || miss_wake;
      WAIT_MSHR_FULL: return miss_wake;
      WAIT_TLB: return tlb_wake;
      WAIT_ST_DATA: return st_hit;
      WAIT_ST_ADDR: return st_addr_ready;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic fill_matches(input logic valid, input mshr_id_t fill_id,
                                        input wait_id_t id);
    return valid && (wait_id_t'(fill_id) == id);
  endfunction

  // Wake history
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_wake_hist_r <= '0;
      tlb_wake_hist_r <= '0;
      st_wake_hist_valid_r <= '0;
    end else begin
      miss_wake_hist_r <= {miss_wake_hist_r[WAKE_HISTORY-2:0], i_miss_wake};
      tlb_wake_hist_r <= {tlb_wake_hist_r[WAKE_HISTORY-2:0], i_tlb_wake};
      st_wake_hist_valid_r <= {st_wake_hist_valid_r[WAKE_HISTORY-2:0], i_st_data_wake_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    st_wake_hist_idx_r[0] <= i_st_data_wake_idx;
    for (int h = 1; h < WAKE_HISTORY; h++) begin
      st_wake_hist_idx_r[h] <= st_wake_hist_idx_r[h-1];
    end
  end

  assign miss_wake_recent = i_miss_wake || (|miss_wake_hist_r);
  assign tlb_wake_recent  = i_tlb_wake || (|tlb_wake_hist_r);

  // A load that parks counts events of this cycle and of the last two as already
  // seen, because a unit may have sampled its state before the event while the
  // load was still in LS1 or LS2.
  always_comb begin
    for (int p = 0; p < PARK_PORTS; p++) begin
      logic fill_hit;
      logic st_hit;
      fill_hit = fill_matches(i_fill_done.valid, i_fill_done.mshr_id, i_park_id[p]);
      st_hit   = i_st_data_wake_valid && (wait_id_t'(i_st_data_wake_idx) == i_park_id[p]);
      for (int h = 0; h < WAKE_HISTORY; h++) begin
        st_hit = st_hit || (st_wake_hist_valid_r[h] &&
                            (wait_id_t'(st_wake_hist_idx_r[h]) == i_park_id[p]));
      end
      park_ready[p] = wait_met(
        i_park_reason[p],
        fill_hit,
        miss_wake_recent,
        tlb_wake_recent,
        st_hit,
        i_st_addr_ready[i_park_idx[p]]
      );
      park_fault[p] = (i_park_reason[p] == WAIT_FILL) && fill_hit && i_fill_done.error;
    end
  end

  // Entry next state
  always_comb begin
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      logic fill_hit;
      logic st_hit;
      fill_hit = fill_matches(i_fill_done.valid, i_fill_done.mshr_id, id_r[i]);
      st_hit = i_st_data_wake_valid && (wait_id_t'(i_st_data_wake_idx) == id_r[i]);
      reason_nxt[i] = reason_r[i];
      id_nxt[i] = id_r[i];
      ready_nxt[i] = ready_r[i] ||
          wait_met(reason_r[i], fill_hit, i_miss_wake, i_tlb_wake, st_hit, i_st_addr_ready[i]);
      fault_nxt[i] = fault_r[i] || ((reason_r[i] == WAIT_FILL) && fill_hit && i_fill_done.error);
    end

    for (int p = 0; p < PARK_PORTS; p++) begin
      if (i_park_valid[p]) begin
        reason_nxt[i_park_idx[p]] = i_park_reason[p];
        id_nxt[i_park_idx[p]] = i_park_id[p];
        ready_nxt[i_park_idx[p]] = park_ready[p];
        fault_nxt[i_park_idx[p]] = park_fault[p];
      end
    end

    for (int i = 0; i < LDQ_DEPTH; i++) begin
      if (i_leave[i] || i_squash[i]) begin
        reason_nxt[i] = WAIT_NONE;
        id_nxt[i] = '0;
        ready_nxt[i] = 1'b0;
        fault_nxt[i] = 1'b0;
      end
    end
  end

  // Slots from ENTRIES up hold no entry and never wait
  for (genvar i = 0; i < LDQ_DEPTH; i++) begin : g_entry
    if (i < ENTRIES) begin : g_held
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          reason_r[i] <= WAIT_NONE;
          id_r[i] <= '0;
          ready_r[i] <= 1'b0;
          fault_r[i] <= 1'b0;
        end else begin
          reason_r[i] <= reason_nxt[i];
          id_r[i] <= id_nxt[i];
          ready_r[i] <= ready_nxt[i];
          fault_r[i] <= fault_nxt[i];
        end
      end
    end else begin : g_empty
      assign reason_r[i] = WAIT_NONE;
      assign id_r[i] = '0;
      assign ready_r[i] = 1'b0;
      assign fault_r[i] = 1'b0;

      // Next state of a slot without flops goes nowhere
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_next;
      assign unused_next = ready_nxt[i] ^ fault_nxt[i];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  end

  assign o_reason = reason_r;
  assign o_fault  = fault_r;

  // A replay offered now reaches LS0 with the next fill beat. A beat with data
  // takes its half of the banks, and the last one every tag port, so an entry
  // that would only lose there sits out this pick. Entries refused an MSHR or
  // told to retry expect a miss, which the tag port alone can report, so they
  // may still go into the half of the banks that a first beat takes.
  logic beat_data;
  logic [LDQ_DEPTH-1:0] beat_loses;

  assign beat_data = i_fill_next_valid && !i_fill_next_no_data;

  always_comb begin
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      logic expect_miss;
      expect_miss = (reason_r[i] == WAIT_MSHR_FULL) || (reason_r[i] == WAIT_REPLAY);
      beat_loses[i] = beat_data && (i_fill_next_last ||
                                    ((i_va[i][BEAT_BIT] == i_fill_next_beat) && !expect_miss));
    end
  end

  // Entries waiting on the announced beat's MSHR whose doubleword it carries.
  // The two oldest are sent to meet the beat in LS0 and take their data from it.
  logic [LDQ_DEPTH-1:0] fill_waiters;
  ldq_pick_two_t fill_picks;
  logic [LD_PIPES-1:0] fill_found;

  // Replay pick, oldest first, without the entries now on the ports
  always_comb begin
    presented = '0;
    for (int p = 0; p < LD_PIPES; p++) begin
      if (replay_valid_r[p]) begin
        presented[replay_idx_r[p]] = 1'b1;
      end
    end
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      fill_waiters[i] = beat_data && (reason_r[i] == WAIT_FILL) && !ready_r[i] &&
          (id_r[i] == wait_id_t'(i_fill_next_mshr_id)) && (i_va[i][BEAT_BIT] == i_fill_next_beat);
    end
    fill_waiters = fill_waiters & ~presented;
    fill_picks = pick_two_oldest(fill_waiters, i_head);
    fill_found[0] = |fill_picks.first;
    fill_found[1] = |fill_picks.second;
    candidates = ready_r & ~presented & ~beat_loses;
    picks = pick_two_oldest(candidates, i_head);

    // Fill waiters first, then ready entries in the pipes left
    if (fill_found[1]) begin
      pick_onehot[0] = fill_picks.first;
      pick_onehot[1] = fill_picks.second;
    end else if (fill_found[0]) begin
      pick_onehot[0] = fill_picks.first;
      pick_onehot[1] = picks.first;
    end else begin
      pick_onehot[0] = picks.first;
      pick_onehot[1] = picks.second;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_valid_r <= '0;
      replay_from_fill_r <= '0;
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        replay_valid_r[p] <= |pick_onehot[p] && !(|(pick_onehot[p] & i_squash));
      end
      for (int p = 0; p < LD_PIPES; p++) begin
        replay_from_fill_r[p] <= fill_found[p] && !(|(pick_onehot[p] & i_squash));
      end
    end
  end

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      pick_idx[p] = onehot_idx(pick_onehot[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      replay_idx_r[p]  <= pick_idx[p];
      replay_va_r[p]   <= i_va[pick_idx[p]];
      replay_size_r[p] <= i_size[pick_idx[p]];
    end
  end

  assign o_replay_valid = replay_valid_r;
  assign o_replay_idx = replay_idx_r;
  assign o_replay_va = replay_va_r;
  assign o_replay_size = replay_size_r;
  assign o_replay_from_fill = replay_from_fill_r;

`ifndef SYNTHESIS
  for (genvar i = 0; i < LDQ_DEPTH; i++) begin : g_entry_checks
    a_idle_entry_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (reason_r[i] == WAIT_NONE) |-> !ready_r[i] && !fault_r[i]);
    a_fault_only_on_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fault_r[i] |-> (reason_r[i] == WAIT_FILL) && ready_r[i]);
  end

  for (genvar p = 0; p < PARK_PORTS; p++) begin : g_park_checks
    a_park_into_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_park_valid[p] |-> (reason_r[i_park_idx[p]] == WAIT_NONE));
    a_park_has_reason :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_park_valid[p] |-> (i_park_reason[p] != WAIT_NONE));
    for (genvar q = p + 1; q < PARK_PORTS; q++) begin : g_pair
      a_parks_differ :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_park_valid[p] && i_park_valid[q] |-> (i_park_idx[p] != i_park_idx[q]));
    end
  end

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_pipe_checks
    a_replay_is_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_valid[p] && !o_replay_from_fill[p] |-> ready_r[o_replay_idx[p]]);
    a_from_fill_waits_on_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_from_fill[p] |-> (reason_r[o_replay_idx[p]] == WAIT_FILL));
    a_replay_ready_after_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_valid[p] |-> i_replay_ready[p]);
  end

  a_from_fill_is_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_replay_from_fill & ~o_replay_valid) == '0);
  a_two_pipes_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &o_replay_valid |-> (o_replay_idx[0] != o_replay_idx[1]));
`endif

endmodule
