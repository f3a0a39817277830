// The update queue trains the address table at commit. Its two oldest records leave together when
// they can, read their entries in U0 and write the trained entries back in U1. A write-through
// buffer of the last two writes saves most bank reads of a loop load, and two records of one entry
// are chained in U1. A record that finds the queue full is discarded and marks the queued records
// of its load as wrong.
module gl_at_update
  import gl_pkg::*;
  import gl_at_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Committed loads
    input at_train_t i_train[TRAIN_LANES],

    // Bank read ports, shared with lookups
    input logic [AT_BANKS-1:0] i_lookup_banks,
    output logic [AT_BANKS-1:0] o_read_en,
    output at_row_t o_read_row[AT_BANKS],
    input at_entry_t i_read_data[AT_BANKS],
    input logic [AT_BANKS-1:0] i_read_valid,

    // Bank write ports
    output logic [AT_BANKS-1:0] o_write_en,
    output at_row_t o_write_row[AT_BANKS],
    output at_entry_t o_write_data[AT_BANKS],
    output wtb_slot_t o_write_slot[AT_BANKS],

    // Write-through buffer, for the lookup bypass
    output at_entry_t o_wtb_entry[WTB_DEPTH],

    // Queued updates, for the lookup count
    output logic [UPDATE_QUEUE_DEPTH-1:0] o_key_valid,
    output pc_key_t o_key[UPDATE_QUEUE_DEPTH],
    output logic [UPDATE_QUEUE_DEPTH-1:0] o_key_hold
);

  localparam int OCCUPANCY_WIDTH = $clog2(UPDATE_QUEUE_DEPTH + 1);

  typedef logic [UPDATE_QUEUE_PTR_WIDTH-1:0] queue_ptr_t;
  typedef logic [OCCUPANCY_WIDTH-1:0] occupancy_t;

  // Queue
  at_train_t queue_r[UPDATE_QUEUE_DEPTH];
  queue_ptr_t read_ptr_r;
  queue_ptr_t write_ptr_r;
  occupancy_t occupancy_r;
  occupancy_t push_count;
  occupancy_t pop_count;
  logic urgent;

  // Records taken and discarded
  occupancy_t room;
  logic [TRAIN_LANES-1:0] push;
  logic [TRAIN_LANES-1:0] discard;
  pc_key_t train_key[TRAIN_LANES];
  at_train_t push_rec[TRAIN_LANES];
  logic [UPDATE_QUEUE_DEPTH-1:0] mark_wrong;
  logic [UPDATE_QUEUE_DEPTH-1:0] mark_stq;
  logic [UPDATE_LANES-1:0] head_mark_wrong;
  logic [UPDATE_LANES-1:0] head_mark_stq;

  // U0
  at_train_t head[UPDATE_LANES];
  logic [UPDATE_LANES-1:0] head_valid;
  logic [UPDATE_LANES-1:0] need_read;
  logic [UPDATE_LANES-1:0] pop;
  logic same_index;
  logic pair_ok;

  // U1
  logic [UPDATE_LANES-1:0] u1_valid_r;
  at_train_t u1_rec_r[UPDATE_LANES];
  logic u1_chain_r;
  logic u1_chain_fits_r;
  stride_t u1_chain_stride_r;
  vaddr_t chain_diff;
  at_entry_t base[UPDATE_LANES];
  logic [UPDATE_LANES-1:0] base_valid;
  at_entry_t result[UPDATE_LANES];
  logic [UPDATE_LANES-1:0] write;

  // Write-through buffer, newest first
  logic [WTB_DEPTH-1:0] wtb_valid_r;
  logic [WTB_DEPTH-1:0] wtb_keep;
  at_index_t wtb_index_r[WTB_DEPTH];
  at_entry_t wtb_entry_r[WTB_DEPTH];

  // Queue heads
  always_comb begin
    for (int lane = 0; lane < UPDATE_LANES; lane++) begin
      head[lane] = queue_r[read_ptr_r+queue_ptr_t'(lane)];
      head_valid[lane] = occupancy_r > occupancy_t'(lane);
      head_mark_wrong[lane] = mark_wrong[read_ptr_r+queue_ptr_t'(lane)];
      head_mark_stq[lane] = mark_stq[read_ptr_r+queue_ptr_t'(lane)];
    end
  end

  assign urgent = occupancy_r >= occupancy_t'(UPDATE_WATERMARK);

  // U0 bank reads
  // A buffer entry saves the read only if the writes of this cycle leave it in the buffer for U1.
  always_comb begin
    wtb_keep = wtb_valid_r;
    for (int i = 0; i < WTB_DEPTH; i++) begin
      if ((write[0] && write[1] && (i >= WTB_DEPTH - 2)) ||
          ((write[0] || write[1]) && (i >= WTB_DEPTH - 1))) begin
        wtb_keep[i] = 1'b0;
      end
    end
  end

  always_comb begin
    same_index = head[1].index == head[0].index;
    pair_ok = same_index || (index_bank(head[1].index) != index_bank(head[0].index));
    for (int lane = 0; lane < UPDATE_LANES; lane++) begin
      logic held;
      held = 1'b0;
      for (int slot = 0; slot < UPDATE_LANES; slot++) begin
        held = held || (u1_valid_r[slot] && (u1_rec_r[slot].index == head[lane].index));
      end
      for (int i = 0; i < WTB_DEPTH; i++) begin
        held = held || (wtb_keep[i] && (wtb_index_r[i] == head[lane].index));
      end
      need_read[lane] = !held;
    end
    need_read[1] = need_read[1] && !same_index;

    pop[0] = head_valid[0] &&
        (!need_read[0] || urgent || !i_lookup_banks[index_bank(head[0].index)]);
    pop[1] = head_valid[1] && pop[0] && pair_ok &&
        (!need_read[1] || urgent || !i_lookup_banks[index_bank(head[1].index)]);
  end

  always_comb begin
    for (int bank = 0; bank < AT_BANKS; bank++) begin
      o_read_en[bank]  = 1'b0;
      o_read_row[bank] = '0;
      for (int lane = 0; lane < UPDATE_LANES; lane++) begin
        if (pop[lane] && need_read[lane] && (index_bank(
                head[lane].index
            ) == at_bank_t'(bank))) begin
          o_read_en[bank]  = 1'b1;
          o_read_row[bank] = index_row(head[lane].index);
        end
      end
    end
  end

  // Records taken
  // The room counts the record that leaves from the watermark up, so a full queue still takes one
  // record. It comes from flops alone, to keep the decode lookups off the push.
  assign room = occupancy_t'(UPDATE_QUEUE_DEPTH) - occupancy_r + occupancy_t'(urgent);

  always_comb begin
    for (int lane = 0; lane < TRAIN_LANES; lane++) begin
      train_key[lane] = pc_key(i_train[lane].index, i_train[lane].tag);
      push[lane] = i_train[lane].valid && ((lane == 0) || (occupancy_t'(lane) < room));
      discard[lane] = i_train[lane].valid && !push[lane];
    end
  end

  // Mark every queued record of a discarded record's load, and the older record of its cycle, as
  // wrong. The discarded instance is neither counted nor in the entry, and without the mark a
  // lookup before the entry's next write would be predicted one stride short.
  always_comb begin
    for (int i = 0; i < UPDATE_QUEUE_DEPTH; i++) begin
      mark_wrong[i] = 1'b0;
      mark_stq[i]   = 1'b0;
      for (int lane = 0; lane < TRAIN_LANES; lane++) begin
        if (discard[lane] && o_key_valid[i] && (o_key[i] == train_key[lane])) begin
          mark_wrong[i] = 1'b1;
          mark_stq[i]   = mark_stq[i] || i_train[lane].from_stq;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < TRAIN_LANES; lane++) begin
      push_rec[lane] = i_train[lane];
      for (int younger = lane + 1; younger < TRAIN_LANES; younger++) begin
        if (discard[younger] && (train_key[younger] == train_key[lane])) begin
          push_rec[lane].used_wrong = 1'b1;
          push_rec[lane].from_stq   = push_rec[lane].from_stq || i_train[younger].from_stq;
        end
      end
    end
  end

  // Queue pointers
  always_comb begin
    push_count = '0;
    pop_count  = '0;
    for (int lane = 0; lane < TRAIN_LANES; lane++) begin
      push_count = push_count + occupancy_t'(push[lane]);
    end
    for (int lane = 0; lane < UPDATE_LANES; lane++) begin
      pop_count = pop_count + occupancy_t'(pop[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ptr_r  <= '0;
      write_ptr_r <= '0;
      occupancy_r <= '0;
    end else begin
      read_ptr_r  <= read_ptr_r + queue_ptr_t'(pop_count);
      write_ptr_r <= write_ptr_r + queue_ptr_t'(push_count);
      occupancy_r <= occupancy_r + push_count - pop_count;
    end
  end

  // A slot that leaves and is filled again in one cycle takes the new record
  always_ff @(posedge i_clk) begin
    queue_ptr_t slot;
    for (int i = 0; i < UPDATE_QUEUE_DEPTH; i++) begin
      if (mark_wrong[i]) begin
        queue_r[i].used_wrong <= 1'b1;
        queue_r[i].from_stq   <= queue_r[i].from_stq || mark_stq[i];
      end
    end
    slot = write_ptr_r;
    for (int lane = 0; lane < TRAIN_LANES; lane++) begin
      if (push[lane]) begin
        queue_r[slot] <= push_rec[lane];
        slot = slot + 1'b1;
      end
    end
  end

  // U0 to U1, with the chained pair's difference
  assign chain_diff = head[1].va - head[0].va;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u1_valid_r <= '0;
    end else begin
      u1_valid_r <= pop;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < UPDATE_LANES; lane++) begin
      u1_rec_r[lane] <= head[lane];
      if (head_mark_wrong[lane]) begin
        u1_rec_r[lane].used_wrong <= 1'b1;
        u1_rec_r[lane].from_stq   <= head[lane].from_stq || head_mark_stq[lane];
      end
    end
    u1_chain_r <= pop[1] && same_index;
    u1_chain_fits_r <= stride_fits(chain_diff);
    u1_chain_stride_r <= chain_diff[STRIDE_WIDTH-1:0];
  end

  // U1 base entries, newest buffer copy first
  always_comb begin
    for (int lane = 0; lane < UPDATE_LANES; lane++) begin
      at_index_t index;
      index = u1_rec_r[lane].index;
      base[lane] = i_read_data[index_bank(index)];
      base_valid[lane] = i_read_valid[index_bank(index)];
      for (int i = WTB_DEPTH - 1; i >= 0; i--) begin
        if (wtb_valid_r[i] && (wtb_index_r[i] == index)) begin
          base[lane] = wtb_entry_r[i];
          base_valid[lane] = 1'b1;
        end
      end
    end
  end

  // U1 training
  // The second record of a chained pair trains on the first one's result, and its difference comes
  // from U0. We compare its stride with the three that the first result can hold, to keep the
  // chain off the first subtraction.
  always_comb begin
    at_train_t first;
    at_train_t second;
    logic first_hit;
    vaddr_t first_diff;
    logic first_same;
    logic second_hit;
    vaddr_t second_diff;
    logic second_fits;
    stride_t second_stride;
    logic second_stride_match;
    logic second_same;
    stride_t second_base_stride;
    conf_t second_base_conf;
    dist_t second_base_distance;
    logic second_base_store_dep;

    first = u1_rec_r[0];
    second = u1_rec_r[1];

    first_hit = base_valid[0] && (base[0].tag == first.tag);
    first_diff = first.va - base[0].last;
    first_same = first_hit && stride_fits(first_diff) &&
        (first_diff[STRIDE_WIDTH-1:0] == base[0].stride);
    if (first_hit) begin
      result[0] = '{
          valid: 1'b1,
          tag: first.tag,
          last: first.va,
          stride: first_same ? base[0].stride : first_diff[STRIDE_WIDTH-1:0],
          conf: train_conf(first_same, base[0].conf, first),
          distance: train_dist(first_same, base[0].distance, first),
          store_dep: base[0].store_dep || first.from_stq
      };
    end else begin
      result[0] = entry_new(first);
    end

    second_diff = second.va - base[1].last;
    if (u1_chain_r) begin
      second_base_stride = result[0].stride;
      second_base_conf = result[0].conf;
      second_base_distance = result[0].distance;
      second_base_store_dep = result[0].store_dep;
      second_hit = second.tag == first.tag;
      second_fits = u1_chain_fits_r;
      second_stride = u1_chain_stride_r;
      if (!first_hit) begin
        second_stride_match = second_stride == '0;
      end else if (first_same) begin
        second_stride_match = second_stride == base[0].stride;
      end else begin
        second_stride_match = second_stride == first_diff[STRIDE_WIDTH-1:0];
      end
    end else begin
      second_base_stride = base[1].stride;
      second_base_conf = base[1].conf;
      second_base_distance = base[1].distance;
      second_base_store_dep = base[1].store_dep;
      second_hit = base_valid[1] && (base[1].tag == second.tag);
      second_fits = stride_fits(second_diff);
      second_stride = second_diff[STRIDE_WIDTH-1:0];
      second_stride_match = second_stride == base[1].stride;
    end
    second_same = second_hit && second_fits && second_stride_match;
    if (second_hit) begin
      result[1] = '{
          valid: 1'b1,
          tag: second.tag,
          last: second.va,
          stride: second_same ? second_base_stride : second_stride,
          conf: train_conf(second_same, second_base_conf, second),
          distance: train_dist(second_same, second_base_distance, second),
          store_dep: second_base_store_dep || second.from_stq
      };
    end else begin
      result[1] = entry_new(second);
    end

    write[0] = u1_valid_r[0] && !u1_chain_r;
    write[1] = u1_valid_r[1];
  end

  // Bank writes, each with its buffer slot
  always_comb begin
    for (int bank = 0; bank < AT_BANKS; bank++) begin
      o_write_en[bank]   = 1'b0;
      o_write_row[bank]  = '0;
      o_write_data[bank] = '0;
      o_write_slot[bank] = '0;
      for (int lane = 0; lane < UPDATE_LANES; lane++) begin
        if (write[lane] && (index_bank(u1_rec_r[lane].index) == at_bank_t'(bank))) begin
          o_write_en[bank]   = 1'b1;
          o_write_row[bank]  = index_row(u1_rec_r[lane].index);
          o_write_data[bank] = result[lane];
          o_write_slot[bank] = wtb_slot_t'((lane == 0) && write[1]);
        end
      end
    end
  end

  // Write-through buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wtb_valid_r <= '0;
    end else if (write[0] && write[1]) begin
      wtb_valid_r <= '1;
    end else if (write[0] || write[1]) begin
      wtb_valid_r <= {wtb_valid_r[0], 1'b1};
    end
  end

  always_ff @(posedge i_clk) begin
    if (write[0] && write[1]) begin
      wtb_index_r[0] <= u1_rec_r[1].index;
      wtb_entry_r[0] <= result[1];
      wtb_index_r[1] <= u1_rec_r[0].index;
      wtb_entry_r[1] <= result[0];
    end else if (write[0] || write[1]) begin
      wtb_index_r[0] <= write[1] ? u1_rec_r[1].index : u1_rec_r[0].index;
      wtb_entry_r[0] <= write[1] ? result[1] : result[0];
      wtb_index_r[1] <= wtb_index_r[0];
      wtb_entry_r[1] <= wtb_entry_r[0];
    end
  end

  assign o_wtb_entry = wtb_entry_r;

  // Queued updates
  // A record in U1 is left out of the count, because a lookup in that cycle takes the written
  // entry.
  always_comb begin
    for (int i = 0; i < UPDATE_QUEUE_DEPTH; i++) begin
      queue_ptr_t age;
      age = queue_ptr_t'(i) - read_ptr_r;
      o_key_valid[i] = occupancy_t'(age) < occupancy_r;
      o_key[i] = pc_key(queue_r[i].index, queue_r[i].tag);
      o_key_hold[i] = o_key_valid[i] && (queue_r[i].used_wrong || queue_r[i].from_stq);
    end
  end

  // Queue payload fields that are not training inputs
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  always_comb begin
    unused_fields = 1'b0;
    for (int i = 0; i < UPDATE_QUEUE_DEPTH; i++) begin
      unused_fields = unused_fields ^ queue_r[i].valid;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Simulation report
  longint stat_trained;
  longint stat_confident;
  longint stat_right;
  longint stat_chained;
  longint stat_discarded;
  longint stat_unmarked;
  int stat_most_queued;
  logic [TRAIN_LANES-1:0] unmarked;

  // Discards that marked nothing
  always_comb begin
    for (int lane = 0; lane < TRAIN_LANES; lane++) begin
      unmarked[lane] = discard[lane];
      for (int i = 0; i < UPDATE_QUEUE_DEPTH; i++) begin
        if (o_key_valid[i] && (o_key[i] == train_key[lane])) begin
          unmarked[lane] = 1'b0;
        end
      end
      for (int older = 0; older < lane; older++) begin
        if (push[older] && (train_key[older] == train_key[lane])) begin
          unmarked[lane] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_trained <= 0;
      stat_confident <= 0;
      stat_right <= 0;
      stat_chained <= 0;
      stat_discarded <= 0;
      stat_unmarked <= 0;
      stat_most_queued <= 0;
    end else begin
      if (int'(occupancy_r) > stat_most_queued) begin
        stat_most_queued <= int'(occupancy_r);
      end
      stat_trained <= stat_trained + longint'(push_count) + longint'($countones(discard));
      stat_discarded <= stat_discarded + longint'($countones(discard));
      stat_unmarked <= stat_unmarked + longint'($countones(unmarked));
      stat_confident <= stat_confident + longint'(i_train[0].valid && i_train[0].confident) +
          longint'(i_train[1].valid && i_train[1].confident);
      stat_right <= stat_right +
          longint'(i_train[0].valid && i_train[0].confident && i_train[0].pred_right) +
          longint'(i_train[1].valid && i_train[1].confident && i_train[1].pred_right);
      stat_chained <= stat_chained + longint'(u1_chain_r);
    end
  end

  final begin
    $display(
        "gl_at: trained %0d confident %0d address right %0d chained pairs %0d most queued %0d discarded %0d unmarked %0d",
        stat_trained, stat_confident, stat_right, stat_chained, stat_most_queued, stat_discarded,
        stat_unmarked);
  end

  if (UPDATE_QUEUE_DEPTH != (1 << UPDATE_QUEUE_PTR_WIDTH)) begin : g_depth_check
    $error("gl_at_update: pointer arithmetic needs a power-of-two depth");
  end

  a_queue_within_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (occupancy_r + push_count - pop_count) <= occupancy_t'(UPDATE_QUEUE_DEPTH));
  a_discard_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (discard != '0) |-> (occupancy_r == occupancy_t'(UPDATE_QUEUE_DEPTH)));
  a_discard_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push[1] |-> push[0]);

  // Records marked by a discard
  logic [TRAIN_LANES-1:0] discard_r;
  pc_key_t discard_key_r[TRAIN_LANES];
  logic [TRAIN_LANES-1:0] discard_stq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
    end else begin
      discard_r <= discard;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < TRAIN_LANES; lane++) begin
      discard_key_r[lane] <= train_key[lane];
      discard_stq_r[lane] <= i_train[lane].from_stq;
    end
  end

  for (genvar lane = 0; lane < TRAIN_LANES; lane++) begin : g_discard_checks
    for (genvar i = 0; i < UPDATE_QUEUE_DEPTH + UPDATE_LANES; i++) begin : g_record
      logic record_valid;
      pc_key_t record_key;
      logic used_wrong;
      logic from_stq;
      if (i < UPDATE_QUEUE_DEPTH) begin : g_queue
        assign record_valid = o_key_valid[i];
        assign record_key   = o_key[i];
        assign used_wrong   = queue_r[i].used_wrong;
        assign from_stq     = queue_r[i].from_stq;
      end else begin : g_u1
        assign record_valid = u1_valid_r[i-UPDATE_QUEUE_DEPTH];
        assign record_key = pc_key(
            u1_rec_r[i-UPDATE_QUEUE_DEPTH].index, u1_rec_r[i-UPDATE_QUEUE_DEPTH].tag
        );
        assign used_wrong = u1_rec_r[i-UPDATE_QUEUE_DEPTH].used_wrong;
        assign from_stq = u1_rec_r[i-UPDATE_QUEUE_DEPTH].from_stq;
      end
      a_discard_marks_load :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        discard_r[lane] && record_valid && (record_key == discard_key_r[lane]) |->
          used_wrong && (from_stq || !discard_stq_r[lane]));
    end
  end
  a_train_lanes_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_train[1].valid |-> i_train[0].valid);
  a_pop_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop[1] |-> pop[0]);
  a_pop_only_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_count <= occupancy_r);
  a_chain_same_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u1_chain_r |-> u1_valid_r[1] && (u1_rec_r[0].index == u1_rec_r[1].index));
  a_pair_banks_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write[0] && write[1] |-> (index_bank(
      u1_rec_r[0].index
  ) != index_bank(
      u1_rec_r[1].index
  )));

  logic [UPDATE_LANES-1:0] u1_read_r;

  always_ff @(posedge i_clk) begin
    u1_read_r <= pop & need_read;
  end

  for (genvar lane = 0; lane < UPDATE_LANES; lane++) begin : g_lane_checks
    logic in_buffer;
    always_comb begin
      in_buffer = 1'b0;
      for (int i = 0; i < WTB_DEPTH; i++) begin
        in_buffer = in_buffer || (wtb_valid_r[i] && (wtb_index_r[i] == u1_rec_r[lane].index));
      end
    end
    a_base_without_read_buffered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u1_valid_r[lane] && !u1_read_r[lane] && !((lane == 1) && u1_chain_r) |-> in_buffer);
  end

  // Bank writes in their named slots
  logic [AT_BANKS-1:0] written_r;
  wtb_slot_t written_slot_r[AT_BANKS];
  at_entry_t written_data_r[AT_BANKS];

  always_ff @(posedge i_clk) begin
    written_r <= i_rst_n ? o_write_en : '0;
    written_slot_r <= o_write_slot;
    written_data_r <= o_write_data;
  end

  for (genvar bank = 0; bank < AT_BANKS; bank++) begin : g_bank_checks
    a_write_in_named_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      written_r[bank] |-> wtb_valid_r[written_slot_r[bank]] &&
      (wtb_entry_r[written_slot_r[bank]] == written_data_r[bank]));
  end

  a_urgent_updates_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) urgent |-> pop[0]);

  if (WTB_DEPTH != UPDATE_LANES) begin : g_buffer_depth_check
    $error("gl_at_update: the write-through buffer holds one slot per update lane");
  end
`endif

endmodule
