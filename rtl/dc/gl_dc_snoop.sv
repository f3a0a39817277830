// Snoop lookups and the line engine that reads evicted and snooped lines. A
// snoop reads the write-side tags and samples the set's state flops in the cycle
// it is accepted, compares in the next cycle and changes the line state at the
// end of that cycle. Evictions queue up from allocation, and the engine reads
// one line at a time (tag, and both data halves when dirty) and delivers it with
// the snoop response, the victim data or line_left two cycles after its last read.
module gl_dc_snoop
  import gl_pkg::*;
  import gl_dc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Snoop requests
    input logic i_snp_valid,
    input l2_snp_op_e i_snp_op,
    input line_addr_t i_snp_line,
    input colour_t i_snp_colour,
    input logic i_snp_ready,
    output logic o_snp_allowed,
    output dc_set_t o_snp_set,
    input set_state_t i_snp_state,

    // Write-side tag copy output
    input dc_tag_t i_tag_rdata[DC_WAYS],

    // State change of the snooped line
    output line_ref_t o_snoop_change,
    output logic o_snoop_invalidate,

    // Drain writes to a set being snooped are refused
    input dc_set_t i_drain_set,
    output logic o_drain_hold,

    // Evictions at allocation
    input logic i_evict_valid,
    input dc_set_t i_evict_set,
    input dc_way_t i_evict_way,
    input logic i_evict_writeback,
    input wbb_id_t i_evict_wbb_id,

    // Line reads through the arbiter
    output logic o_op_valid,
    output dc_set_t o_op_set,
    output dc_way_t o_op_way,
    output logic o_op_need_tag,
    output half_mask_t o_op_need_half,
    input logic i_op_tag_grant,
    input half_mask_t i_op_half_grant,
    input xlen_t i_data_rdata[DC_BANKS][DC_WAYS],

    // Fill beats, checked against lines still being read
    input logic i_fill_data,
    input dc_set_t i_fill_set,
    input dc_way_t i_fill_way,
    input logic i_fill_beat,
    input logic i_fill_last,

    // Results
    output logic o_victim_data_valid,
    output wbb_id_t o_victim_data_wbb_id,
    output dc_tag_t o_victim_data_tag,
    output line_data_t o_victim_data,
    output logic o_snp_rsp_valid,
    output line_state_e o_snp_rsp_state,
    output logic o_snp_rsp_has_data,
    output line_data_t o_snp_rsp_data,
    output line_left_t o_line_left,
    output logic o_leave_pending
);

  localparam int HALF_DATA_WIDTH = HALF_BANKS * XLEN;

  // Snoop in flight from acceptance to response
  logic snoop_busy_r;
  logic snp_accept;
  logic evict_pending;

  assign snp_accept = i_snp_valid && i_snp_ready;
  assign o_snp_set = line_set(i_snp_line, i_snp_colour);

  // A snoop waits while a dirty eviction of its set is still being read, so the
  // write-back entry knows its address before the snoop can miss here
  assign o_snp_allowed = !snoop_busy_r && !evict_pending;

  // Snoop compare stage
  logic sn1_valid_r;
  l2_snp_op_e sn1_op_r;
  line_addr_t sn1_line_r;
  dc_set_t sn1_set_r;
  set_state_t sn1_state_r;
  way_mask_t sn1_hit_ways;
  logic sn1_hit;
  dc_way_t sn1_way;
  line_state_e sn1_found;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sn1_valid_r <= 1'b0;
    end else begin
      sn1_valid_r <= snp_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (snp_accept) begin
      sn1_op_r <= i_snp_op;
      sn1_line_r <= i_snp_line;
      sn1_set_r <= o_snp_set;
      sn1_state_r <= i_snp_state;
    end
  end

  always_comb begin
    for (int w = 0; w < DC_WAYS; w++) begin
      sn1_hit_ways[w] = sn1_state_r.valid[w] && i_tag_rdata[w] == line_tag(sn1_line_r);
    end
  end

  assign sn1_hit = sn1_valid_r && (sn1_hit_ways != '0);
  assign sn1_way = way_encode(sn1_hit_ways);
  assign sn1_found = sn1_hit ? way_state(sn1_state_r, sn1_way) : LINE_I;

  assign o_snoop_change.valid = sn1_hit;
  assign o_snoop_change.set = sn1_set_r;
  assign o_snoop_change.way = sn1_way;
  assign o_snoop_invalidate = (sn1_op_r == L2_SNP_INVALID);

  assign o_drain_hold = (snp_accept && o_snp_set == i_drain_set) ||
      (sn1_valid_r && sn1_set_r == i_drain_set);

  // Snoop waiting for the engine, and what its response will say
  logic snoop_op_valid_r;
  line_op_t snoop_op_r;
  line_state_e snoop_found_r;
  logic snoop_left_r;
  line_addr_t snoop_line_r;
  logic take_snoop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snoop_op_valid_r <= 1'b0;
    end else if (sn1_valid_r) begin
      snoop_op_valid_r <= 1'b1;
    end else if (take_snoop) begin
      snoop_op_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sn1_valid_r) begin
      snoop_op_r <= '{
          snoop: 1'b1,
          set: sn1_set_r,
          way: sn1_way,
          need_tag: 1'b0,
          need_half: {DC_HALVES{sn1_found == LINE_M}},
          writeback: 1'b0,
          wbb_id: '0
      };
      snoop_found_r <= sn1_found;
      snoop_left_r <= sn1_hit && o_snoop_invalidate;
      snoop_line_r <= sn1_line_r;
    end
  end

  // Eviction queue, one entry per allocation of a valid way. An MSHR keeps its
  // way until the fill, which comes after the eviction read, so the queue never
  // holds more than one entry per MSHR.
  localparam int QUEUE_DEPTH = MSHR_NUM;
  localparam int QUEUE_PTR_WIDTH = $clog2(QUEUE_DEPTH);

  line_op_t queue_r[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_valid_r;
  logic [QUEUE_PTR_WIDTH-1:0] queue_head_r;
  logic [QUEUE_PTR_WIDTH-1:0] queue_tail_r;
  logic evict_head_valid;
  line_op_t evict_head;
  line_op_t evict_new;
  logic take_evict;

  assign evict_new = '{
          snoop: 1'b0,
          set: i_evict_set,
          way: i_evict_way,
          need_tag: 1'b1,
          need_half: {DC_HALVES{i_evict_writeback}},
          writeback: i_evict_writeback,
          wbb_id: i_evict_wbb_id
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
    end else begin
      if (take_evict) begin
        queue_valid_r[queue_head_r] <= 1'b0;
        queue_head_r <= queue_head_r + 1'b1;
      end
      if (i_evict_valid) begin
        queue_valid_r[queue_tail_r] <= 1'b1;
        queue_tail_r <= queue_tail_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_evict_valid) begin
      queue_r[queue_tail_r] <= evict_new;
    end
  end

  // The pointers wrap by overflow
  if (QUEUE_DEPTH != (1 << QUEUE_PTR_WIDTH)) begin : g_bad_depth
    $error("gl_dc_snoop: eviction queue depth must be a power of two");
  end

  assign evict_head_valid = queue_valid_r[queue_head_r];
  assign evict_head = queue_r[queue_head_r];

  // The engine takes the op in progress, else the snoop, else the oldest
  // eviction
  logic active_valid_r;
  line_op_t active_r;
  logic done_tag_r;
  half_mask_t done_half_r;
  line_op_t op;
  logic op_valid;
  logic want_tag;
  half_mask_t want_half;
  logic op_complete;

  always_comb begin
    if (active_valid_r) begin
      op = active_r;
    end else if (snoop_op_valid_r) begin
      op = snoop_op_r;
    end else begin
      op = evict_head;
    end
  end

  assign op_valid = active_valid_r || snoop_op_valid_r || evict_head_valid;
  assign take_snoop = !active_valid_r && snoop_op_valid_r;
  assign take_evict = !active_valid_r && !snoop_op_valid_r && evict_head_valid;
  assign want_tag = op.need_tag && !(active_valid_r && done_tag_r);
  assign want_half = op.need_half & ~(active_valid_r ? done_half_r : '0);
  assign op_complete = op_valid && !(want_tag && !i_op_tag_grant) &&
      (want_half & ~i_op_half_grant) == '0;

  assign o_op_valid = op_valid;
  assign o_op_set = op.set;
  assign o_op_way = op.way;
  assign o_op_need_tag = want_tag;
  assign o_op_need_half = want_half;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_valid_r <= 1'b0;
      done_tag_r <= 1'b0;
      done_half_r <= '0;
    end else begin
      active_valid_r <= op_valid && !op_complete;
      if (op_complete) begin
        done_tag_r  <= 1'b0;
        done_half_r <= '0;
      end else if (op_valid) begin
        done_tag_r  <= (active_valid_r && done_tag_r) || i_op_tag_grant;
        done_half_r <= (active_valid_r ? done_half_r : '0) | i_op_half_grant;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!active_valid_r) begin
      active_r <= op;
    end
  end

  // Macro outputs of the reads made in the previous cycle
  logic capture_tag_r;
  half_mask_t capture_half_r;
  dc_way_t capture_way_r;
  logic finish_valid_r;
  line_op_t finish_r;
  logic [HALF_DATA_WIDTH-1:0] line_half_r[DC_HALVES];
  dc_tag_t line_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_tag_r  <= 1'b0;
      capture_half_r <= '0;
      finish_valid_r <= 1'b0;
    end else begin
      capture_tag_r  <= i_op_tag_grant;
      capture_half_r <= i_op_half_grant;
      finish_valid_r <= op_complete;
    end
  end

  always_ff @(posedge i_clk) begin
    capture_way_r <= op.way;
    finish_r <= op;
  end

  always_ff @(posedge i_clk) begin
    if (capture_tag_r) begin
      line_tag_r <= i_tag_rdata[capture_way_r];
    end
    for (int h = 0; h < DC_HALVES; h++) begin
      if (capture_half_r[h]) begin
        for (int b = 0; b < HALF_BANKS; b++) begin
          line_half_r[h][b*XLEN+:XLEN] <= i_data_rdata[h*HALF_BANKS+b][capture_way_r];
        end
      end
    end
  end

  // Output stage
  logic out_valid_r;
  line_op_t out_r;
  line_data_t line_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= finish_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= finish_r;
  end

  always_comb begin
    for (int h = 0; h < DC_HALVES; h++) begin
      line_data[h*HALF_DATA_WIDTH+:HALF_DATA_WIDTH] = line_half_r[h];
    end
  end

  assign o_victim_data_valid = out_valid_r && !out_r.snoop && out_r.writeback;
  assign o_victim_data_wbb_id = out_r.wbb_id;
  assign o_victim_data_tag = line_tag_r;
  assign o_victim_data = line_data;

  assign o_snp_rsp_valid = out_valid_r && out_r.snoop;
  assign o_snp_rsp_state = snoop_found_r;
  assign o_snp_rsp_has_data = (snoop_found_r == LINE_M);
  assign o_snp_rsp_data = line_data;

  always_comb begin
    o_line_left.valid = out_valid_r && (out_r.need_tag || (out_r.snoop && snoop_left_r));
    o_line_left.set   = out_r.set;
    o_line_left.way   = out_r.way;
    o_line_left.line  = out_r.snoop ? snoop_line_r : {line_tag_r, out_r.set[SET_LOW_WIDTH-1:0]};
  end

  // From a line's invalidation to its line_left event the line is in one of
  // these stages. The load queue needs this to know the loads that were
  // exposed when the line went.
  assign o_leave_pending = sn1_valid_r || snoop_op_valid_r || (queue_valid_r != '0) ||
      active_valid_r || finish_valid_r || out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snoop_busy_r <= 1'b0;
    end else if (snp_accept) begin
      snoop_busy_r <= 1'b1;
    end else if (o_snp_rsp_valid) begin
      snoop_busy_r <= 1'b0;
    end
  end

  // Dirty evictions of the snoop's set not yet delivered
  always_comb begin
    evict_pending = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (queue_valid_r[i] && queue_r[i].writeback && queue_r[i].set == o_snp_set) begin
        evict_pending = 1'b1;
      end
    end
    if (active_valid_r && active_r.writeback && active_r.set == o_snp_set) begin
      evict_pending = 1'b1;
    end
    if (finish_valid_r && finish_r.writeback && finish_r.set == o_snp_set) begin
      evict_pending = 1'b1;
    end
    if (out_valid_r && out_r.writeback && out_r.set == o_snp_set) begin
      evict_pending = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Reads the engine still owes: the tag of every queued eviction and both halves of a dirty
  // victim or of a line that a snoop found in M. A fill beat may write a half, and the last beat
  // the tag, from the cycle after that read is granted.
  way_mask_t tag_unread_r[DC_SETS];
  way_mask_t half_unread_r[DC_SETS][DC_HALVES];
  logic snoop_reads;

  assign snoop_reads = sn1_hit && sn1_found == LINE_M;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_unread_r  <= '{default: '0};
      half_unread_r <= '{default: '0};
    end else begin
      if (i_op_tag_grant) begin
        tag_unread_r[op.set][op.way] <= 1'b0;
      end
      for (int h = 0; h < DC_HALVES; h++) begin
        if (i_op_half_grant[h]) begin
          half_unread_r[op.set][h][op.way] <= 1'b0;
        end
      end

      if (i_evict_valid) begin
        tag_unread_r[i_evict_set][i_evict_way] <= 1'b1;
        for (int h = 0; h < DC_HALVES; h++) begin
          if (i_evict_writeback) begin
            half_unread_r[i_evict_set][h][i_evict_way] <= 1'b1;
          end
        end
      end
      if (snoop_reads) begin
        for (int h = 0; h < DC_HALVES; h++) begin
          half_unread_r[sn1_set_r][h][sn1_way] <= 1'b1;
        end
      end
    end
  end

  a_evict_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evict_valid |-> !queue_valid_r[queue_tail_r]);
  a_fill_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_data |-> !half_unread_r[i_fill_set][i_fill_beat][i_fill_way] &&
        !(i_fill_last && tag_unread_r[i_fill_set][i_fill_way]));
  a_snoop_accept_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snp_accept |-> o_snp_allowed);
  a_snoop_hit_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sn1_hit |-> $onehot(sn1_hit_ways));
  a_snoop_data_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_snp_rsp_valid |-> o_snp_rsp_has_data == (out_r.need_half == '1));
  a_snoop_response_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snp_rsp_valid |-> snoop_busy_r);
  a_snoop_op_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sn1_valid_r |-> !snoop_op_valid_r);
`endif

endmodule
