// The value prefetch engine fetches the doubleword that a later instance of a confidently
// predicted load will read. It keeps up to eight prefetches, issues them into idle load-pipe slots
// and judges each one in LS3 from the pipe's own results. A hit fills the value table, and a miss
// asks for an MSHR and reads the line again after its fill.
module gl_vpf
  import gl_pkg::*;
  import gl_vt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Enable and cancel
    input logic i_enable,
    input logic i_cancel,

    // Prefetch candidates in P2
    input logic [DEC_LOADS-1:0] i_cand_valid,
    input vaddr_t i_cand_va[DEC_LOADS],

    // Value-table probes
    output vaddr_t o_probe_va[DEC_LOADS],
    input logic [DEC_LOADS-1:0] i_probe_hit,

    // Load-pipe slot in LS0
    output logic   o_pf_valid,
    input  logic   i_pf_ready,
    input  logic   i_pf_held,
    output vaddr_t o_pf_va,

    // Load pipes in LS2 and LS3
    input ls2_t i_ls2[LD_PIPES],
    input dc_ls3_t i_dc_ls3[LD_PIPES],
    input fwd_t i_sbuf_fwd[LD_PIPES],

    // Miss request in LS3, answer in LS4
    output miss_req_t o_miss[LD_PIPES],
    input logic [LD_PIPES-1:0] i_miss_rsp_valid,
    input miss_rsp_t i_miss_rsp[LD_PIPES],
    input fill_done_t i_fill_done,

    // Value-table fill
    output vt_fill_t o_vt_fill,
    input logic i_vt_fill_taken,

    // Event counts
    output logic o_evt_issued,
    output logic [VPF_DROP_WIDTH-1:0] o_evt_dropped,
    output logic [VPF_FILL_WIDTH-1:0] o_evt_filled
);

  localparam int PIPE_WIDTH = $clog2(LD_PIPES);

  typedef logic [PIPE_WIDTH-1:0] pipe_t;

  // A disable cancels like a context change
  logic cancel;

  assign cancel = i_cancel || !i_enable;

  // Entries
  vpf_state_e state_r[VPF_OUTSTANDING];
  va_dw_t va_r[VPF_OUTSTANDING];
  mshr_id_t mshr_id_r[VPF_OUTSTANDING];
  logic [VPF_OUTSTANDING-1:0] issued_r;
  logic [VPF_OUTSTANDING-1:0] refilled_r;

  logic [VPF_OUTSTANDING-1:0] busy;
  logic [VPF_OUTSTANDING-1:0] ready;

  always_comb begin
    for (int e = 0; e < VPF_OUTSTANDING; e++) begin
      busy[e]  = (state_r[e] != VPF_IDLE);
      ready[e] = (state_r[e] == VPF_READY);
    end
  end

  // Candidates, registered from P2
  logic [DEC_LOADS-1:0] cand_valid_r;
  vaddr_t cand_va_r[DEC_LOADS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= '0;
    end else begin
      cand_valid_r <= i_cand_valid & {DEC_LOADS{!cancel}};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < DEC_LOADS; l++) begin
      cand_va_r[l] <= i_cand_va[l];
    end
  end

  // Covered candidates and free entries
  logic [DEC_LOADS-1:0] covered;
  logic [DEC_LOADS-1:0] take;
  vpf_id_t take_id[DEC_LOADS];

  always_comb begin
    logic [VPF_OUTSTANDING-1:0] free;
    for (int l = 0; l < DEC_LOADS; l++) begin
      o_probe_va[l] = cand_va_r[l];
      covered[l] = i_probe_hit[l];
      for (int e = 0; e < VPF_OUTSTANDING; e++) begin
        if (busy[e] && (va_r[e] == cand_va_r[l][VA_WIDTH-1:DW_OFFSET_WIDTH])) begin
          covered[l] = 1'b1;
        end
      end
      for (int k = 0; k < l; k++) begin
        if (cand_valid_r[k] &&
            (cand_va_r[k][VA_WIDTH-1:DW_OFFSET_WIDTH] == cand_va_r[l][VA_WIDTH-1:DW_OFFSET_WIDTH]))
        begin
          covered[l] = 1'b1;
        end
      end
    end

    free = ~busy;
    for (int l = 0; l < DEC_LOADS; l++) begin
      take[l] = 1'b0;
      take_id[l] = '0;
      for (int e = VPF_OUTSTANDING - 1; e >= 0; e--) begin
        if (free[e]) begin
          take_id[l] = vpf_id_t'(e);
        end
      end
      if (cand_valid_r[l] && !covered[l] && (free != '0) && !cancel) begin
        take[l] = 1'b1;
        free[take_id[l]] = 1'b0;
      end
    end
  end

  // Issue, lowest ready entry first
  // An entry that gl_agu holds back for its bank is offered again in the next cycle, because the
  // load in the way has usually moved on to the next bank by then. Held back a second time, it is
  // passed over until no other ready entry is left, so it never hides the others. An offer that
  // finds no idle slot changes nothing. Which entries may go first is kept as a registered mask,
  // so the grant reaches it only through flops and the pick stays a masked priority select.
  logic retry_r;
  logic [VPF_OUTSTANDING-1:0] passed_r;
  logic [VPF_OUTSTANDING-1:0] first_r;
  logic retry_nxt;
  logic [VPF_OUTSTANDING-1:0] passed_nxt;
  logic [VPF_OUTSTANDING-1:0] first_nxt;
  logic [VPF_OUTSTANDING-1:0] ready_first;
  logic [VPF_OUTSTANDING-1:0] pick_ready;
  logic [VPF_OUTSTANDING-1:0] pick_first;
  logic [VPF_OUTSTANDING-1:0] pick;
  logic issue_any;
  vpf_id_t issue_id;
  logic issue;

  always_comb begin
    logic [VPF_OUTSTANDING-1:0] lower_ready;
    logic [VPF_OUTSTANDING-1:0] lower_first;
    ready_first = ready & first_r;
    lower_ready = '0;
    lower_first = '0;
    for (int e = 1; e < VPF_OUTSTANDING; e++) begin
      lower_ready[e] = lower_ready[e-1] || ready[e-1];
      lower_first[e] = lower_first[e-1] || ready_first[e-1];
    end
    pick_ready = ready & ~lower_ready;
    pick_first = ready_first & ~lower_first;
    pick = (ready_first != '0) ? pick_first : pick_ready;

    issue_id = '0;
    o_pf_va = '0;
    for (int e = 0; e < VPF_OUTSTANDING; e++) begin
      if (pick[e]) begin
        issue_id = issue_id | vpf_id_t'(e);
        o_pf_va  = o_pf_va | {va_r[e], DW_OFFSET_WIDTH'(0)};
      end
    end
  end

  // Once every ready entry has been passed over, a new round starts
  always_comb begin
    passed_nxt = passed_r;
    retry_nxt  = retry_r;
    if (ready_first == '0) begin
      passed_nxt = '0;
    end
    if (i_pf_ready) begin
      passed_nxt[issue_id] = 1'b0;
      retry_nxt = 1'b0;
    end else if (i_pf_held) begin
      passed_nxt[issue_id] = retry_r;
      retry_nxt = !retry_r;
    end
    first_nxt = retry_nxt ? pick : ~passed_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      retry_r  <= 1'b0;
      passed_r <= '0;
      first_r  <= '1;
    end else if (issue_any) begin
      retry_r  <= retry_nxt;
      passed_r <= passed_nxt;
      first_r  <= first_nxt;
    end
  end

  assign issue_any = (ready != '0);
  assign o_pf_valid = issue_any;
  assign issue = issue_any && i_pf_ready && !cancel;

  // Our slots in the pipe, at most one per stage
  logic s1_valid_r;
  logic s2_valid_r;
  logic s3_valid_r;
  vpf_id_t s1_id_r;
  vpf_id_t s2_id_r;
  vpf_id_t s3_id_r;
  logic s4_valid_r;
  vpf_id_t s4_id_r;
  logic [LD_PIPES-1:0] ls2_prefetch;
  pipe_t ls2_pipe;
  pipe_t ls3_pipe_r;
  pipe_t ls4_pipe_r;
  ls2_t ls3_r;

  always_comb begin
    ls2_pipe = '0;
    for (int p = LD_PIPES - 1; p >= 0; p--) begin
      ls2_prefetch[p] = i_ls2[p].valid && i_ls2[p].prefetch;
      if (ls2_prefetch[p]) begin
        ls2_pipe = pipe_t'(p);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_id_r <= issue_id;
    s2_id_r <= s1_id_r;
    s3_id_r <= s2_id_r;
    ls3_pipe_r <= ls2_pipe;
    ls3_r <= i_ls2[ls2_pipe];
  end

  // LS3 outcome
  dc_ls3_t dc;
  fwd_t sbuf_fwd;
  miss_rsp_t miss_rsp;
  logic out_drop;
  logic out_reissue;
  logic out_hit;
  logic out_miss;

  assign dc = i_dc_ls3[ls3_pipe_r];
  assign sbuf_fwd = i_sbuf_fwd[ls3_pipe_r];
  assign miss_rsp = i_miss_rsp[ls4_pipe_r];

  always_comb begin
    out_drop = 1'b0;
    out_reissue = 1'b0;
    out_hit = 1'b0;
    out_miss = 1'b0;
    if (s3_valid_r) begin
      if (ls3_r.tlb_miss || ls3_r.exc || ls3_r.io) begin
        out_drop = 1'b1;
      end else if (!dc.valid || !dc.granted || dc.fill_race) begin
        out_reissue = 1'b1;
      end else if (sbuf_fwd.mask != '0) begin
        out_drop = 1'b1;
      end else if (dc.hit) begin
        out_hit = 1'b1;
      end else if (refilled_r[s3_id_r]) begin
        // A prefetch takes one MSHR at most, and a line lost again before the re-read ends it
        out_drop = 1'b1;
      end else begin
        out_miss = 1'b1;
      end
    end
  end

  // Allocator answer in LS4
  logic ls4_alloc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= out_miss;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_id_r <= s3_id_r;
    ls4_pipe_r <= ls3_pipe_r;
  end

  assign ls4_alloc = s4_valid_r && i_miss_rsp_valid[ls4_pipe_r] && (miss_rsp.result == MISS_ALLOC);

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      o_miss[p].valid = out_miss && (ls3_pipe_r == pipe_t'(p));
      o_miss[p].prefetch = 1'b1;
      o_miss[p].line = ls3_r.pa[PA_WIDTH-1:LINE_OFFSET_WIDTH];
      o_miss[p].colour = ls3_r.va[PAGE_OFFSET_WIDTH+:COLOUR_WIDTH];
      o_miss[p].set = ls3_r.va[LINE_OFFSET_WIDTH+:DC_SET_WIDTH];
    end
  end

  // Value-table fill
  // A context change does not gate the fill here, because the value table's clear in the same
  // cycle already refuses it, and the satp compare would otherwise reach the macros' write mask.
  assign o_vt_fill.valid = VP_EN && out_hit && i_enable;
  assign o_vt_fill.va = ls3_r.va;
  assign o_vt_fill.dw = ls3_r.pa[PA_WIDTH-1:DW_OFFSET_WIDTH];
  assign o_vt_fill.data = dc.data;

  // Entry next state
  logic [VPF_OUTSTANDING-1:0] end_drop;
  logic [VPF_OUTSTANDING-1:0] end_fill;
  vpf_state_e state_nxt[VPF_OUTSTANDING];
  logic [VPF_OUTSTANDING-1:0] refilled_nxt;

  always_comb begin
    for (int e = 0; e < VPF_OUTSTANDING; e++) begin
      logic at_ls3;
      logic fill_here;
      at_ls3 = s3_valid_r && (s3_id_r == vpf_id_t'(e));
      fill_here = i_fill_done.valid && (state_r[e] == VPF_FILL) &&
          (mshr_id_r[e] == i_fill_done.mshr_id);
      state_nxt[e] = state_r[e];
      refilled_nxt[e] = refilled_r[e];
      end_drop[e] = 1'b0;
      end_fill[e] = 1'b0;

      if (cancel) begin
        state_nxt[e] = VPF_IDLE;
        end_drop[e]  = busy[e];
      end else if (at_ls3) begin
        if (out_drop) begin
          state_nxt[e] = VPF_IDLE;
          end_drop[e]  = 1'b1;
        end else if (out_reissue) begin
          state_nxt[e] = VPF_READY;
        end else if (out_hit) begin
          state_nxt[e] = VPF_IDLE;
          end_fill[e]  = !VP_EN || i_vt_fill_taken;
          end_drop[e]  = VP_EN && !i_vt_fill_taken;
        end
      end else if (s4_valid_r && (s4_id_r == vpf_id_t'(e))) begin
        if (ls4_alloc) begin
          state_nxt[e] = VPF_FILL;
        end else begin
          state_nxt[e] = VPF_IDLE;
          end_drop[e]  = 1'b1;
        end
      end else if (fill_here) begin
        if (i_fill_done.error) begin
          state_nxt[e] = VPF_IDLE;
          end_drop[e]  = 1'b1;
        end else if (VP_EN) begin
          state_nxt[e] = VPF_READY;
          refilled_nxt[e] = 1'b1;
        end else begin
          // Without a value table the prefetch ends once its line is in the cache
          state_nxt[e] = VPF_IDLE;
          end_fill[e]  = 1'b1;
        end
      end else if (issue && (issue_id == vpf_id_t'(e))) begin
        state_nxt[e] = VPF_PIPE;
      end

      for (int l = 0; l < DEC_LOADS; l++) begin
        if (take[l] && (take_id[l] == vpf_id_t'(e))) begin
          state_nxt[e] = VPF_READY;
          refilled_nxt[e] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < VPF_OUTSTANDING; e++) begin
        state_r[e] <= VPF_IDLE;
      end
      issued_r   <= '0;
      refilled_r <= '0;
    end else begin
      for (int e = 0; e < VPF_OUTSTANDING; e++) begin
        state_r[e] <= state_nxt[e];
        if (issue && (issue_id == vpf_id_t'(e))) begin
          issued_r[e] <= 1'b1;
        end
        for (int l = 0; l < DEC_LOADS; l++) begin
          if (take[l] && (take_id[l] == vpf_id_t'(e))) begin
            issued_r[e] <= 1'b0;
          end
        end
      end
      refilled_r <= refilled_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < VPF_OUTSTANDING; e++) begin
      if (ls4_alloc && (s4_id_r == vpf_id_t'(e))) begin
        mshr_id_r[e] <= miss_rsp.mshr_id;
      end
      for (int l = 0; l < DEC_LOADS; l++) begin
        if (take[l] && (take_id[l] == vpf_id_t'(e))) begin
          va_r[e] <= cand_va_r[l][VA_WIDTH-1:DW_OFFSET_WIDTH];
        end
      end
    end
  end

  // Event counts
  // A prefetch that never issued is not counted when it is dropped.
  always_comb begin
    o_evt_dropped = '0;
    o_evt_filled  = '0;
    for (int e = 0; e < VPF_OUTSTANDING; e++) begin
      o_evt_dropped += VPF_DROP_WIDTH'(end_drop[e] && issued_r[e]);
      o_evt_filled += VPF_FILL_WIDTH'(end_fill[e]);
    end
  end

  assign o_evt_issued = issue && !issued_r[issue_id];

  // The LS3 record gives only the addresses and the drop fields
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{ls3_r.valid, ls3_r.prefetch, ls3_r.ldq_idx, ls3_r.size, ls3_r.exc_cause,
                           dc.way, dc.state, sbuf_fwd.data};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Simulation report
  longint stat_candidates;
  longint stat_covered;
  longint stat_taken;
  longint stat_issued;
  longint stat_reissued;
  longint stat_dropped_translation;
  longint stat_dropped_sbuf;
  longint stat_hits;
  longint stat_fills;
  longint stat_misses;
  longint stat_allocated;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_candidates <= 0;
      stat_covered <= 0;
      stat_taken <= 0;
      stat_issued <= 0;
      stat_reissued <= 0;
      stat_dropped_translation <= 0;
      stat_dropped_sbuf <= 0;
      stat_hits <= 0;
      stat_fills <= 0;
      stat_misses <= 0;
      stat_allocated <= 0;
    end else begin
      stat_candidates <= stat_candidates + longint'($countones(cand_valid_r));
      stat_covered <= stat_covered + longint'($countones(cand_valid_r & covered));
      stat_taken <= stat_taken + longint'($countones(take));
      stat_issued <= stat_issued + longint'(issue);
      stat_reissued <= stat_reissued + longint'(out_reissue);
      stat_dropped_translation <= stat_dropped_translation +
          longint'(s3_valid_r && (ls3_r.tlb_miss || ls3_r.exc || ls3_r.io));
      stat_dropped_sbuf <= stat_dropped_sbuf + longint'(out_drop && !ls3_r.tlb_miss &&
          !ls3_r.exc && !ls3_r.io && (sbuf_fwd.mask != '0));
      stat_hits <= stat_hits + longint'(out_hit);
      stat_fills <= stat_fills + longint'(out_hit && i_vt_fill_taken);
      stat_misses <= stat_misses + longint'(out_miss);
      stat_allocated <= stat_allocated + longint'(out_miss && (miss_rsp.result == MISS_ALLOC));
    end
  end

  final begin
    $display("gl_vpf: candidates %0d covered %0d taken %0d issued %0d reissued %0d",
             stat_candidates, stat_covered, stat_taken, stat_issued, stat_reissued);
    $display(
        "gl_vpf: dropped on translation %0d on store buffer %0d hits %0d filled %0d misses %0d allocated %0d",
        stat_dropped_translation, stat_dropped_sbuf, stat_hits, stat_fills, stat_misses,
        stat_allocated);
  end

  logic [VPF_OUTSTANDING-1:0] in_pipe;

  always_comb begin
    for (int e = 0; e < VPF_OUTSTANDING; e++) begin
      in_pipe[e] = (state_r[e] == VPF_PIPE);
    end
  end

  a_slot_in_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> $onehot(ls2_prefetch));
  a_one_prefetch_per_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ls2_prefetch));
  a_slot_entry_in_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> state_r[s3_id_r] == VPF_PIPE);
  a_issue_ready_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pf_valid |-> state_r[issue_id] == VPF_READY);
  a_retry_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retry_r |-> $onehot(ready_first));
  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pick
  ) && (issue_any == (pick != '0)));
  a_held_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pf_held |-> !i_pf_ready);
  a_passed_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (passed_r & ~ready) == '0);
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {out_drop, out_reissue, out_hit, out_miss}
  ));
  a_miss_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r |-> i_miss_rsp_valid[ls4_pipe_r] && (miss_rsp.result != MISS_NONE));
  a_prefetch_never_merges :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r |-> miss_rsp.result != MISS_MERGE);
  a_ls4_entry_in_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r |-> state_r[s4_id_r] == VPF_PIPE);
  a_fill_taken_needs_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vt_fill_taken |-> o_vt_fill.valid);
  a_no_duplicate_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take[0] && take[1] |-> take_id[0] != take_id[1]);

  logic fill_mshr_shared;

  always_comb begin
    fill_mshr_shared = 1'b0;
    for (int a = 0; a < VPF_OUTSTANDING; a++) begin
      for (int b = a + 1; b < VPF_OUTSTANDING; b++) begin
        if ((state_r[a] == VPF_FILL) && (state_r[b] == VPF_FILL) && (mshr_id_r[a] == mshr_id_r[b])) begin
          fill_mshr_shared = 1'b1;
        end
      end
    end
  end

  a_fill_mshr_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fill_mshr_shared);
  a_fill_ends_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(end_fill) <= VPF_FILL_ENDS);
  a_pipe_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      in_pipe
  ) == $countones(
      {s1_valid_r, s2_valid_r, s3_valid_r, s4_valid_r}
  ));
`endif

endmodule
