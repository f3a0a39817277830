// Snoop resolution, one snoop at a time. A snoop whose line sits in a write-back
// entry that still holds the latest copy is answered from there with data; any
// other goes to the cache's write-side lookup, and the answer goes out on the
// data channel as an acknowledgement or as two data beats. While a snoop is
// checked or in the cache, no victim is taken from its set, so a line cannot
// slip from the cache into the write-back buffer behind the lookup.
module gl_mshr_snoop
  import gl_pkg::*;
  import gl_mshr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Snoops from the link
    input logic i_snp_msg_valid,
    input l2_snp_t i_snp_msg,
    output logic o_snp_msg_ready,

    // LR reservation hold-off and head hold
    input logic i_resv_hold,
    input line_addr_t i_resv_line,
    input logic i_head_hold,
    input line_addr_t i_head_line,

    // Write-back buffer check
    output line_addr_t o_wbb_line,
    output dc_set_t o_wbb_set,
    input logic i_wbb_hit,
    input logic i_wbb_pending,
    input line_data_t i_wbb_data,
    output logic o_wbb_taken,

    // Cache lookup
    output logic o_snp_valid,
    output l2_snp_op_e o_snp_op,
    output line_addr_t o_snp_line,
    output colour_t o_snp_colour,
    input logic i_snp_ready,
    input logic i_snp_rsp_valid,
    input line_state_e i_snp_rsp_state,
    input logic i_snp_rsp_has_data,
    input line_data_t i_snp_rsp_data,

    // Snoop response on the data channel
    output logic o_dat_valid,
    output l2_dat_t o_dat,
    input logic i_dat_taken,

    // Allocation hold on the snooped set
    output logic o_busy,
    output dc_set_t o_busy_set,

    // Current snoop, for the checks against MSHRs
    output logic o_check_valid,
    output line_addr_t o_snoop_line,
    output colour_t o_snoop_colour,
    output logic o_line_lost
);

  typedef enum logic [2:0] {
    SNOOP_IDLE   = 3'd0,
    SNOOP_CHECK  = 3'd1,
    SNOOP_LOOKUP = 3'd2,
    SNOOP_WAIT   = 3'd3,
    SNOOP_SEND   = 3'd4
  } snoop_state_e;

  snoop_state_e state_r;
  snoop_state_e state_nxt;
  l2_snp_t snoop_r;
  line_state_e found_r;
  logic has_data_r;
  logic beat_r;
  line_data_t data_r;

  logic held;
  logic take;
  logic from_wbb;
  logic from_cache;

  assign held = (i_resv_hold && (i_resv_line == snoop_r.line)) ||
      (i_head_hold && (i_head_line == snoop_r.line));
  assign o_snp_msg_ready = (state_r == SNOOP_IDLE);
  assign take = i_snp_msg_valid && o_snp_msg_ready;
  assign o_wbb_line = snoop_r.line;
  assign o_wbb_set = o_busy_set;
  assign from_wbb = (state_r == SNOOP_CHECK) && !held && i_wbb_hit;
  assign o_wbb_taken = from_wbb;

  // The write-back check and the cache request are made in the same cycle. A
  // write-back entry of this set that still waits for its tag could be this
  // line, so the snoop waits for it.
  assign o_snp_valid = ((state_r == SNOOP_CHECK) && !held && !i_wbb_hit && !i_wbb_pending) ||
      (state_r == SNOOP_LOOKUP);
  assign o_snp_op = snoop_r.op;
  assign o_snp_line = snoop_r.line;
  assign o_snp_colour = snoop_r.colour;
  assign from_cache = (state_r == SNOOP_WAIT) && i_snp_rsp_valid;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      SNOOP_IDLE: begin
        if (take) begin
          state_nxt = SNOOP_CHECK;
        end
      end
      SNOOP_CHECK: begin
        if (from_wbb) begin
          state_nxt = SNOOP_SEND;
        end else if (o_snp_valid) begin
          state_nxt = i_snp_ready ? SNOOP_WAIT : SNOOP_LOOKUP;
        end
      end
      SNOOP_LOOKUP: begin
        if (i_snp_ready) begin
          state_nxt = SNOOP_WAIT;
        end
      end
      SNOOP_WAIT: begin
        if (i_snp_rsp_valid) begin
          state_nxt = SNOOP_SEND;
        end
      end
      SNOOP_SEND: begin
        if (i_dat_taken && (!has_data_r || beat_r)) begin
          state_nxt = SNOOP_IDLE;
        end
      end
      default: state_nxt = SNOOP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SNOOP_IDLE;
      beat_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (state_r == SNOOP_SEND && i_dat_taken) begin
        beat_r <= has_data_r && !beat_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      snoop_r <= i_snp_msg;
    end
    if (from_wbb) begin
      found_r <= WBB_SNOOP_STATE;
      has_data_r <= 1'b1;
      data_r <= i_wbb_data;
    end
    if (from_cache) begin
      found_r <= i_snp_rsp_state;
      has_data_r <= i_snp_rsp_has_data;
      data_r <= i_snp_rsp_data;
    end
  end

  // Response
  assign o_dat_valid = (state_r == SNOOP_SEND);

  always_comb begin
    o_dat.op = has_data_r ? L2_DAT_SNP_DATA : L2_DAT_SNP_ACK;
    o_dat.id = L2_TXN_ID_WIDTH'(snoop_r.id);
    o_dat.state = found_r;
    o_dat.beat = beat_r;
    o_dat.data = beat_r ? data_r[L2_DATA_WIDTH+:L2_DATA_WIDTH] : data_r[L2_DATA_WIDTH-1:0];
  end

  // Victims stay out of the set from the check until the cache has answered
  assign o_busy = ((state_r == SNOOP_CHECK) && !held) || (state_r == SNOOP_LOOKUP) ||
      (state_r == SNOOP_WAIT);
  assign o_busy_set = set_of(snoop_r.line[SET_LINE_BITS-1:0], snoop_r.colour);

  assign o_check_valid = (state_r == SNOOP_CHECK);
  assign o_snoop_line = snoop_r.line;
  assign o_snoop_colour = snoop_r.colour;
  assign o_line_lost = from_cache && (snoop_r.op == L2_SNP_INVALID) && (i_snp_rsp_state != LINE_I);

`ifndef SYNTHESIS
  a_lookup_clear_of_wbb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_snp_valid |-> !i_wbb_hit && !i_wbb_pending);
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snp_rsp_valid |-> state_r == SNOOP_WAIT);
  a_lookup_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_snp_valid && !i_snp_ready |=> o_snp_valid && $stable(
      o_snp_line
  ));
  a_send_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dat_valid && !i_dat_taken |=> o_dat_valid && $stable(
      o_dat
  ));
`endif

endmodule
