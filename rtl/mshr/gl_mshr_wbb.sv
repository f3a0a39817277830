// Write-back buffer. A dirty victim takes an entry when its MSHR is allocated,
// and the line with its tag arrives from the cache a few cycles later. Until
// then only the set is known, so misses and snoops to that set wait. The entry
// sends its WriteBack request and two data beats once the line is in, and the
// WriteBackAck frees it. A snoop that finds the line here is answered from it,
// unless the entry already answered one or its line has been filled again.
module gl_mshr_wbb
  import gl_pkg::*;
  import gl_mshr_pkg::*;
#(
    parameter int ENTRIES = WBB_NUM
) (
    input logic i_clk,
    input logic i_rst_n,

    // New entry and its victim data
    input wbb_new_t i_new,
    input logic i_victim_data_valid,
    input wbb_id_t i_victim_data_wbb_id,
    input dc_tag_t i_victim_data_tag,
    input line_data_t i_victim_data,

    // Entry state
    output logic [WBB_NUM-1:0] o_valid,
    output logic [WBB_NUM-1:0] o_known,
    output line_addr_t o_line[WBB_NUM],
    output dc_set_t o_set[WBB_NUM],

    // WriteBack request
    output logic o_req_valid,
    output wbb_id_t o_req_id,
    output line_addr_t o_req_line,
    output colour_t o_req_colour,
    input logic i_req_taken,

    // Data beats
    output logic o_beat_valid,
    output wbb_id_t o_beat_id,
    output logic o_beat,
    output beat_data_t o_beat_data,
    input logic i_beat_taken,

    // WriteBackAck
    input logic i_ack_valid,
    input wbb_id_t i_ack_id,
    input logic i_ack_error,
    output logic o_ack_unexpected,
    output logic o_freed,
    output logic o_err_valid,
    output paddr_t o_err_addr,

    // Lines installed by fills
    input logic i_install_valid,
    input line_addr_t i_install_line,

    // Snoop check
    input line_addr_t i_snoop_line,
    input dc_set_t i_snoop_set,
    output logic o_snoop_hit,
    output logic o_snoop_pending,
    output line_data_t o_snoop_data,
    input logic i_snoop_taken
);

  logic [WBB_NUM-1:0] valid_r;
  logic [WBB_NUM-1:0] data_valid_r;
  logic [WBB_NUM-1:0] req_sent_r;
  logic [WBB_NUM-1:0] beat0_sent_r;
  logic [WBB_NUM-1:0] beat1_sent_r;
  logic [WBB_NUM-1:0] answered_r;
  dc_set_t set_r[ENTRIES];
  dc_tag_t tag_r[ENTRIES];
  line_data_t data_r[ENTRIES];
  dc_set_t set[WBB_NUM];
  line_addr_t line[WBB_NUM];

  // Entries from ENTRIES up hold nothing
  localparam int ENTRY_WIDTH = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  // A reduced build reads only the id bits that name its entries
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ENTRY_WIDTH-1:0] held_id(input wbb_id_t id);
    return ENTRY_WIDTH'(id);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar j = 0; j < WBB_NUM; j++) begin : g_line
    if (j < ENTRIES) begin : g_held
      assign set[j]  = set_r[j];
      assign line[j] = {tag_r[j], set_r[j][SET_LINE_BITS-1:0]};
    end else begin : g_empty
      assign set[j]  = '0;
      assign line[j] = '0;
    end
  end

  assign o_valid = valid_r;
  assign o_known = data_valid_r;
  assign o_line  = line;
  assign o_set   = set;

  // WriteBack request once the line is in
  logic [WBB_NUM-1:0] req_pending;

  assign req_pending = valid_r & data_valid_r & ~req_sent_r;
  assign o_req_valid = (req_pending != '0);
  assign o_req_id = wbb_first(req_pending);
  assign o_req_line = line[o_req_id];
  assign o_req_colour = set[o_req_id][DC_SET_WIDTH-1-:COLOUR_WIDTH];

  // Beats follow the accepted request
  logic [WBB_NUM-1:0] beat_pending;

  assign beat_pending = valid_r & req_sent_r & ~beat1_sent_r;
  assign o_beat_valid = (beat_pending != '0);
  assign o_beat_id = wbb_first(beat_pending);
  assign o_beat = beat0_sent_r[o_beat_id];
  assign o_beat_data = o_beat ? data_r[held_id(
      o_beat_id
  )][L2_DATA_WIDTH+:L2_DATA_WIDTH] : data_r[held_id(
      o_beat_id
  )][L2_DATA_WIDTH-1:0];

  // WriteBackAck
  logic ack_expected;

  assign ack_expected = valid_r[i_ack_id] && req_sent_r[i_ack_id] && beat1_sent_r[i_ack_id];
  assign o_ack_unexpected = i_ack_valid && !ack_expected;
  assign o_freed = i_ack_valid && ack_expected;
  assign o_err_valid = o_freed && i_ack_error;
  assign o_err_addr = line_base(line[i_ack_id]);

  // An entry still waiting for its tag holds snoops to its set. An entry stops
  // answering snoops once a snoop has taken its data or a fill has installed its
  // line again, under any colour. The L2 or the cache then holds a newer copy,
  // and the line can even be evicted into a second entry before the first one's
  // WriteBackAck, so later snoops of the line go to the cache or to that entry.
  logic [WBB_NUM-1:0] line_match;
  logic [WBB_NUM-1:0] snoop_match;
  logic [WBB_NUM-1:0] snoop_set_match;

  always_comb begin
    for (int j = 0; j < WBB_NUM; j++) begin
      line_match[j] = valid_r[j] && data_valid_r[j] && (line[j] == i_snoop_line);
      snoop_match[j] = line_match[j] && !answered_r[j];
      snoop_set_match[j] = valid_r[j] && !data_valid_r[j] && (set[j] == i_snoop_set);
    end
  end

  assign o_snoop_hit = (snoop_match != '0);
  assign o_snoop_pending = (snoop_set_match != '0);
  assign o_snoop_data = data_r[held_id(wbb_first(snoop_match))];

  // Entry state. An entry from ENTRIES up holds no flops and reads as free.
  for (genvar j = 0; j < WBB_NUM; j++) begin : g_entry
    if (j < ENTRIES) begin : g_held
      logic new_here;
      logic data_here;
      logic req_here;
      logic beat_here;
      logic freed_here;
      logic install_here;

      assign new_here = i_new.valid && (i_new.id == wbb_id_t'(j));
      assign data_here = i_victim_data_valid && (i_victim_data_wbb_id == wbb_id_t'(j));
      assign req_here = o_req_valid && i_req_taken && (o_req_id == wbb_id_t'(j));
      assign beat_here = o_beat_valid && i_beat_taken && (o_beat_id == wbb_id_t'(j));
      assign freed_here = o_freed && (i_ack_id == wbb_id_t'(j));
      assign install_here = i_install_valid && valid_r[j] && data_valid_r[j] &&
          (line[j] == i_install_line);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          valid_r[j] <= 1'b0;
          data_valid_r[j] <= 1'b0;
          req_sent_r[j] <= 1'b0;
          beat0_sent_r[j] <= 1'b0;
          beat1_sent_r[j] <= 1'b0;
          answered_r[j] <= 1'b0;
        end else begin
          if ((i_snoop_taken && snoop_match[j]) || install_here) begin
            answered_r[j] <= 1'b1;
          end
          if (new_here) begin
            valid_r[j] <= 1'b1;
            data_valid_r[j] <= 1'b0;
            req_sent_r[j] <= 1'b0;
            beat0_sent_r[j] <= 1'b0;
            beat1_sent_r[j] <= 1'b0;
            answered_r[j] <= 1'b0;
          end
          if (data_here) begin
            data_valid_r[j] <= 1'b1;
          end
          if (req_here) begin
            req_sent_r[j] <= 1'b1;
          end
          if (beat_here) begin
            if (o_beat) begin
              beat1_sent_r[j] <= 1'b1;
            end else begin
              beat0_sent_r[j] <= 1'b1;
            end
          end
          if (freed_here) begin
            valid_r[j] <= 1'b0;
          end
        end
      end
    end else begin : g_empty
      assign valid_r[j] = 1'b0;
      assign data_valid_r[j] = 1'b0;
      assign req_sent_r[j] = 1'b0;
      assign beat0_sent_r[j] = 1'b0;
      assign beat1_sent_r[j] = 1'b0;
      assign answered_r[j] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_new.valid) begin
      set_r[held_id(i_new.id)] <= i_new.set;
    end
    if (i_victim_data_valid) begin
      tag_r[held_id(i_victim_data_wbb_id)]  <= i_victim_data_tag;
      data_r[held_id(i_victim_data_wbb_id)] <= i_victim_data;
    end
  end

`ifndef SYNTHESIS
  // Tracked entry, from its allocation to its WriteBackAck. Simulation
  // follows the next allocation whenever no entry is followed, and the
  // formal run lets the solver pick any allocation.
  logic track_pick;  // driven by the formal environment in formal runs
  logic track_start;
  logic track_valid_r;
  wbb_id_t track_id_r;
  dc_set_t track_set_r;
  logic track_known_r;
  line_addr_t track_line_r;
  line_data_t track_data_r;
  logic track_req_r;
  logic [1:0] track_beats_r;

`ifndef FORMAL
  assign track_pick = 1'b1;
`endif

  logic track_data_in;
  logic track_req_taken;
  logic track_beat_taken;
  logic track_freed;

  assign track_start = i_new.valid && track_pick && !track_valid_r;
  assign track_data_in = track_valid_r && i_victim_data_valid &&
      (i_victim_data_wbb_id == track_id_r);
  assign track_req_taken = track_valid_r && o_req_valid && i_req_taken && (o_req_id == track_id_r);
  assign track_beat_taken = track_valid_r && o_beat_valid && i_beat_taken &&
      (o_beat_id == track_id_r);
  assign track_freed = track_valid_r && o_freed && (i_ack_id == track_id_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_valid_r <= 1'b0;
    end else if (track_start) begin
      track_valid_r <= 1'b1;
      track_id_r <= i_new.id;
      track_set_r <= i_new.set;
      track_known_r <= 1'b0;
      track_req_r <= 1'b0;
      track_beats_r <= '0;
    end else if (track_freed) begin
      track_valid_r <= 1'b0;
    end else begin
      if (track_data_in) begin
        track_known_r <= 1'b1;
        track_line_r  <= {i_victim_data_tag, track_set_r[SET_LINE_BITS-1:0]};
        track_data_r  <= i_victim_data;
      end
      if (track_req_taken) begin
        track_req_r <= 1'b1;
      end
      if (track_beat_taken) begin
        track_beats_r <= track_beats_r + 1'b1;
      end
    end
  end

  // The entry keeps its line and data until it is freed, sends one request
  // once the data is in, then beat 0 and beat 1 of that data, and is freed
  // only after both beats. A step that is due is always offered.
  logic track_held;
  logic track_request_once;
  logic track_beats_in_order;
  logic track_freed_complete;
  logic track_offered;
  beat_data_t track_beat_data;

  assign track_beat_data = track_beats_r[0] ? track_data_r[L2_DATA_WIDTH+:L2_DATA_WIDTH] :
      track_data_r[L2_DATA_WIDTH-1:0];
  assign track_held = !track_valid_r || (valid_r[track_id_r] && (set[track_id_r] == track_set_r) &&
      (data_valid_r[track_id_r] == track_known_r) && (req_sent_r[track_id_r] == track_req_r) &&
      ({beat1_sent_r[track_id_r], beat0_sent_r[track_id_r]} ==
       {track_beats_r[1], track_beats_r != '0}) && (track_beats_r != 2'd3) &&
      ((track_beats_r == '0) || track_req_r) && (!track_req_r || track_known_r) &&
      (!track_known_r || ((line[track_id_r] == track_line_r) &&
                          (data_r[held_id(
      track_id_r
  )] == track_data_r))));
  assign track_request_once = !track_req_taken ||
      (track_known_r && !track_req_r && (o_req_line == track_line_r));
  assign track_beats_in_order = !track_beat_taken ||
      (track_req_r && (track_beats_r != 2'd2) && (o_beat == track_beats_r[0]) &&
       (o_beat_data == track_beat_data));
  assign track_freed_complete = !track_freed || (track_req_r && (track_beats_r == 2'd2));
  assign track_offered = !track_valid_r ||
      (!(track_known_r && !track_req_r && !o_req_valid) &&
       !(track_req_r && (track_beats_r != 2'd2) && !o_beat_valid));

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_track_held : assert (track_held);
      f_request_once : assert (track_request_once);
      f_beats_in_order : assert (track_beats_in_order);
      f_freed_complete : assert (track_freed_complete);
      f_offered : assert (track_offered);
    end
  end
`else
  a_new_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_new.valid |-> !valid_r[i_new.id]);
  a_victim_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_victim_data_valid |-> valid_r[i_victim_data_wbb_id] && !data_valid_r[i_victim_data_wbb_id]);
  a_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack_valid |-> ack_expected);
  a_snoop_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(snoop_match));

  // Entries that still answer snoops hold distinct lines. Answered entries may share a line with
  // a newer entry.
  for (genvar j = 0; j < WBB_NUM; j++) begin : g_entry_checks
    for (genvar i = j + 1; i < WBB_NUM; i++) begin : g_pair
      a_unique_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(valid_r[j] && valid_r[i] && data_valid_r[j] && data_valid_r[i] && !answered_r[j] &&
          !answered_r[i] && (line[j] == line[i])));
    end
  end

  // No snoop is answered from an entry whose line a fill has installed since the entry was made,
  // including a fill in the snoop's own cycle. An install that meets an entry still waiting for
  // its tag is kept, and the tag must not name that line.
  logic [WBB_NUM-1:0] check_refilled_r;
  logic [WBB_NUM-1:0] check_early_r;
  line_addr_t check_early_line_r[WBB_NUM];
  logic [WBB_NUM-1:0] check_refilled;
  logic [WBB_NUM-1:0] check_early_match;
  logic [WBB_NUM-1:0] check_tag_refilled;
  line_addr_t check_tag_line;

  assign check_tag_line = {i_victim_data_tag, set[i_victim_data_wbb_id][SET_LINE_BITS-1:0]};

  always_comb begin
    for (int j = 0; j < WBB_NUM; j++) begin
      check_refilled[j] = check_refilled_r[j] ||
          (i_install_valid && data_valid_r[j] && (line[j] == i_install_line));
      check_early_match[j] = i_install_valid && !data_valid_r[j] &&
          (i_install_line[SET_LINE_BITS-1:0] == set[j][SET_LINE_BITS-1:0]);
      check_tag_refilled[j] = i_victim_data_valid && (i_victim_data_wbb_id == wbb_id_t'(j)) &&
          ((check_early_r[j] && (check_early_line_r[j] == check_tag_line)) ||
           (i_install_valid && (i_install_line == check_tag_line)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_refilled_r <= '0;
      check_early_r <= '0;
    end else begin
      for (int j = 0; j < WBB_NUM; j++) begin
        if (i_new.valid && (i_new.id == wbb_id_t'(j))) begin
          check_refilled_r[j] <= 1'b0;
          check_early_r[j] <= 1'b0;
        end else if (valid_r[j]) begin
          check_refilled_r[j] <= check_refilled[j];
          if (check_early_match[j]) begin
            check_early_r[j] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < WBB_NUM; j++) begin
      if (check_early_match[j]) begin
        check_early_line_r[j] <= i_install_line;
      end
    end
  end

  a_answer_not_refilled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snoop_taken |-> (snoop_match & check_refilled) == '0);
  a_no_fill_before_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_tag_refilled == '0);

  a_track_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_held);
  a_request_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_request_once);
  a_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_beats_in_order);
  a_freed_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_freed_complete);
  a_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_offered);
`endif
`endif

  // Size
  if ((ENTRIES < 1) || (ENTRIES > WBB_NUM)) begin : g_entries_check
    $error("gl_mshr_wbb: ENTRIES must be from 1 to WBB_NUM");
  end

endmodule
