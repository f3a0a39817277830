// Miss handling of the data cache. The allocator gives every missing line one
// MSHR, which reserves the victim way, sends ReadShared, ReadUnique or Upgrade
// and hands the GrantData beats to the cache as fills. Completion goes out by
// MSHR id in the cycle after the last beat, and dirty victims leave through the
// write-back buffer, against which snoops are also resolved.
module gl_mshr
  import gl_pkg::*;
  import gl_mshr_pkg::*;
#(
    parameter int MSHRS = MSHR_NUM,
    parameter int WBB_ENTRIES = WBB_NUM
) (
    input logic i_clk,
    input logic i_rst_n,

    // Load pipes: LS2 line, LS3 miss, LS4 outcome
    input ls2_t i_ls2[LD_PIPES],
    input miss_req_t i_ls3_miss[LD_PIPES],
    output logic [LD_PIPES-1:0] o_miss_rsp_valid,
    output miss_rsp_t o_miss_rsp[LD_PIPES],

    // Store-buffer ownership requests
    input logic i_own_valid,
    input line_addr_t i_own_line,
    input colour_t i_own_colour,
    input logic i_own_upgrade,
    input dc_way_t i_own_way,
    input logic i_own_held,
    input logic i_own_atomic,
    input logic i_own_error_taken,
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

    // Uncached accesses, one at a time in order
    input logic i_nc_valid,
    input logic i_nc_write,
    input paddr_t i_nc_addr,
    input mem_size_e i_nc_size,
    input xlen_t i_nc_wdata,
    input byte_mask_t i_nc_wmask,
    output logic o_nc_ready,
    output logic o_nc_rsp_valid,
    output logic o_nc_rsp_error,
    output xlen_t o_nc_rsp_data,

    // Victim proposal and eviction in the cache
    output dc_set_t o_victim_set[VICTIM_REQS],
    input logic [VICTIM_REQS-1:0] i_victim_valid,
    input dc_way_t i_victim_way[VICTIM_REQS],
    input line_state_e i_victim_state[VICTIM_REQS],
    output logic o_alloc_valid,
    output dc_set_t o_alloc_set,
    output dc_way_t o_alloc_way,
    output logic o_alloc_writeback,
    output wbb_id_t o_alloc_wbb_id,
    input logic i_victim_data_valid,
    input wbb_id_t i_victim_data_wbb_id,
    input dc_tag_t i_victim_data_tag,
    input line_data_t i_victim_data,

    // Ways reserved by MSHRs
    output logic [MSHR_NUM-1:0] o_mshr_way_valid,
    output dc_set_t o_mshr_way_set[MSHR_NUM],
    output dc_way_t o_mshr_way_way[MSHR_NUM],

    // Fills and their completion by MSHR id
    output fill_t o_fill,
    output logic o_fill_no_data,
    output logic o_fill_next_valid,
    output mshr_id_t o_fill_next_mshr_id,
    output logic o_fill_next_beat,
    output logic o_fill_next_last,
    output logic o_fill_next_no_data,
    output fill_done_t o_fill_done,
    output logic o_miss_wake,
    output logic [MSHR_ID_WIDTH:0] o_busy_count,

    // Snoop lookup in the cache
    output logic o_snp_valid,
    output l2_snp_op_e o_snp_op,
    output line_addr_t o_snp_line,
    output colour_t o_snp_colour,
    input logic i_snp_ready,
    input logic i_snp_rsp_valid,
    input line_state_e i_snp_rsp_state,
    input logic i_snp_rsp_has_data,
    input line_data_t i_snp_rsp_data,

    // LR reservation hold-off and head hold
    input logic i_resv_hold,
    input line_addr_t i_resv_line,
    input logic i_head_hold,
    input line_addr_t i_head_line,
    output logic o_snoop_check_valid,
    output line_addr_t o_snoop_check_line,

    // Link channels
    output logic o_req_valid,
    output l2_req_t o_req,
    input logic i_req_ready,
    input logic i_rsp_next_valid,
    input l2_rsp_op_e i_rsp_next_op,
    input logic [L2_TXN_ID_WIDTH-1:0] i_rsp_next_id,
    input logic i_rsp_next_beat,
    input logic i_rsp_next_error,
    input logic i_rsp_valid,
    input l2_rsp_t i_rsp,
    input logic i_snp_msg_valid,
    input l2_snp_t i_snp_msg,
    output logic o_snp_msg_ready,
    output logic o_dat_valid,
    output l2_dat_t o_dat,
    input logic i_dat_ready,

    // Imprecise errors and protocol faults
    output logic o_err_valid,
    output paddr_t o_err_addr,
    output l2_req_op_e o_err_op,
    output logic o_protocol_err
);

  // MSHR entries
  logic [MSHR_NUM-1:0] valid_r;
  mshr_phase_e phase_r[MSHR_NUM];
  line_addr_t line_r[MSHR_NUM];
  colour_t colour_r[MSHR_NUM];
  dc_way_t way_r[MSHR_NUM];
  l2_req_op_e op_r[MSHR_NUM];
  wbb_id_t wbb_id_r[MSHR_NUM];
  logic [SECONDARY_WIDTH-1:0] count_r[MSHR_NUM];
  logic [MSHR_NUM-1:0] imprecise_r;
  logic [MSHR_NUM-1:0] atomic_r;
  logic [MSHR_NUM-1:0] error_r;
  logic [MSHR_NUM-1:0] lost_r;
  logic [MSHR_NUM-1:0] wbb_wait_r;
  logic [MSHR_NUM-1:0] ack_pending_r;
  logic [MSHR_ID_WIDTH:0] busy_count_r;

  logic [MSHR_NUM-1:0] done;
  logic [MSHR_NUM-1:0] filling;
  logic [MSHR_NUM-1:0] slots_left;
  logic [MSHR_NUM-1:0] two_slots_left;

  always_comb begin
    for (int k = 0; k < MSHR_NUM; k++) begin
      done[k] = (phase_r[k] == MSHR_DONE);
      filling[k] = (phase_r[k] == MSHR_FILL) || (phase_r[k] == MSHR_DONE);
      slots_left[k] = (count_r[k] < SECONDARY_WIDTH'(MSHR_SECONDARY));
      two_slots_left[k] = (count_r[k] < SECONDARY_WIDTH'(MSHR_SECONDARY - 1));
    end
  end

  assign o_busy_count = busy_count_r;
  assign o_mshr_way_valid = valid_r;
  assign o_mshr_way_way = way_r;

  always_comb begin
    for (int k = 0; k < MSHR_NUM; k++) begin
      o_mshr_way_set[k] = set_of(line_r[k][SET_LINE_BITS-1:0], colour_r[k]);
    end
  end

  // Write-back buffer state
  logic [WBB_NUM-1:0] wbb_valid;
  logic [WBB_NUM-1:0] wbb_known;
  line_addr_t wbb_line[WBB_NUM];
  dc_set_t wbb_set[WBB_NUM];

  // Snoop state
  logic snoop_busy;
  dc_set_t snoop_set;
  logic snoop_check;
  line_addr_t snoop_line;

  // A snoop in its check stage, which the LR hold-off may be holding
  assign o_snoop_check_valid = snoop_check;
  assign o_snoop_check_line  = snoop_line;
  colour_t snoop_colour;
  logic snoop_line_lost;

  // Completion
  fill_done_t fill_done_r;
  logic stale_done_valid;
  logic stale_done_taken;

  // Fill beat register
  fill_t fill_r;
  logic fill_no_data_r;
  logic install_valid;

  assign install_valid = fill_r.valid && fill_r.last;

  // Allocation
  mshr_new_t alloc_new;
  wbb_new_t wbb_new;
  logic [MSHR_NUM-1:0] merge[LD_PIPES];
  logic own_waits;
  logic claim_wake;

  gl_mshr_alloc #(
      .MSHRS(MSHRS),
      .WBB_ENTRIES(WBB_ENTRIES)
  ) u_alloc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ls2(i_ls2),
      .i_ls3_miss(i_ls3_miss),
      .o_miss_rsp_valid(o_miss_rsp_valid),
      .o_miss_rsp(o_miss_rsp),
      .i_own_valid(i_own_valid),
      .i_own_line(i_own_line),
      .i_own_colour(i_own_colour),
      .i_own_upgrade(i_own_upgrade),
      .i_own_way(i_own_way),
      .i_own_held(i_own_held),
      .o_own_ready(o_own_ready),
      .o_own_mshr_id(o_own_mshr_id),
      .o_own_waits(own_waits),
      .o_own_claimed(o_own_claimed),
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
      .i_busy_count(busy_count_r),
      .i_install_valid(install_valid),
      .i_install_line({fill_r.tag, fill_r.set[SET_LINE_BITS-1:0]}),
      .i_install_colour(fill_r.set[DC_SET_WIDTH-1-:COLOUR_WIDTH]),
      .i_install_way(fill_r.way),
      .i_lost_valid(snoop_line_lost),
      .i_lost_line(snoop_line),
      .i_lost_colour(snoop_colour),
      .i_wbb_valid(wbb_valid),
      .i_wbb_known(wbb_known),
      .i_wbb_line(wbb_line),
      .i_wbb_set(wbb_set),
      .i_snoop_busy(snoop_busy),
      .i_snoop_set(snoop_set),
      .o_victim_set(o_victim_set),
      .i_victim_valid(i_victim_valid),
      .i_victim_way(i_victim_way),
      .i_victim_state(i_victim_state),
      .o_alloc_valid(o_alloc_valid),
      .o_alloc_set(o_alloc_set),
      .o_alloc_way(o_alloc_way),
      .o_alloc_writeback(o_alloc_writeback),
      .o_alloc_wbb_id(o_alloc_wbb_id),
      .o_new(alloc_new),
      .o_wbb_new(wbb_new),
      .o_merge(merge),
      .o_stale_done_valid(stale_done_valid),
      .i_stale_done_taken(stale_done_taken),
      .o_claim_wake(claim_wake)
  );

  // Fill errors that are not the ownership request's own
  // A request that waits on another MSHR of its line takes that fill's error as its own only if the
  // MSHR also asked for ownership. A stale request is told MSHR id 0, so the fill of a real MSHR 0,
  // which another request allocated, can reach it before the stale completion does.
  assign o_own_waits = own_waits ? (op_r[o_own_mshr_id] == L2_REQ_READ_SHARED) :
      !(alloc_new.valid && alloc_new.own);

  // Response decode
  logic rsp_is_mshr;
  logic rsp_is_wbb;
  logic rsp_is_nc;
  mshr_id_t rsp_id;
  logic data_expected;
  logic grant_expected;
  logic beat0_take;
  logic last_take;
  logic last_error;
  logic grant_lost;
  logic [MSHR_NUM-1:0] upgrade;
  logic [MSHR_NUM-1:0] upgrade_lost;
  logic wbb_ack_valid;
  logic wbb_ack_unexpected;
  logic nc_expected;
  logic rsp_unexpected;

  typedef enum logic [1:0] {
    NC_IDLE = 2'd0,
    NC_SEND = 2'd1,
    NC_WAIT = 2'd2
  } nc_state_e;

  nc_state_e nc_state_r;
  logic nc_write_r;
  paddr_t nc_addr_r;
  mem_size_e nc_size_r;
  xlen_t nc_wdata_r;
  byte_mask_t nc_wmask_r;

  assign rsp_is_mshr = (i_rsp.id < L2_TXN_ID_WIDTH'(L2_ID_WBB_BASE));
  assign rsp_is_wbb = !rsp_is_mshr && (i_rsp.id < L2_TXN_ID_WIDTH'(L2_ID_NC));
  assign rsp_is_nc = (i_rsp.id == L2_TXN_ID_WIDTH'(L2_ID_NC));
  assign rsp_id = i_rsp.id[MSHR_ID_WIDTH-1:0];

  always_comb begin
    for (int k = 0; k < MSHR_NUM; k++) begin
      upgrade[k] = (op_r[k] == L2_REQ_UPGRADE);
    end
  end

  // The fill notice leaves a flop, because the load queue builds its replay
  // pick on it in the same cycle. A Grant without data cannot complete an
  // Upgrade whose S copy a snoop took (grant_lost).
  gl_mshr_rsp u_rsp (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_next_valid(i_rsp_next_valid),
      .i_next_op(i_rsp_next_op),
      .i_next_id(i_rsp_next_id),
      .i_next_beat(i_rsp_next_beat),
      .i_next_error(i_rsp_next_error),
      .i_mshr_valid(valid_r),
      .i_mshr_phase(phase_r),
      .i_mshr_upgrade(upgrade),
      .i_mshr_error(error_r),
      .i_mshr_lost(lost_r),
      .i_mshr_lost_set(upgrade_lost),
      .o_data_expected(data_expected),
      .o_grant_expected(grant_expected),
      .o_grant_lost(grant_lost),
      .o_beat0_take(beat0_take),
      .o_last_take(last_take),
      .o_last_error(last_error),
      .o_fill_next_valid(o_fill_next_valid),
      .o_fill_next_mshr_id(o_fill_next_mshr_id),
      .o_fill_next_beat(o_fill_next_beat),
      .o_fill_next_last(o_fill_next_last),
      .o_fill_next_no_data(o_fill_next_no_data)
  );

  assign wbb_ack_valid = i_rsp_valid && (i_rsp.op == L2_RSP_WB_ACK) && rsp_is_wbb;
  assign nc_expected = rsp_is_nc && (nc_state_r == NC_WAIT) &&
      (((i_rsp.op == L2_RSP_NC_DATA) && !nc_write_r) || ((i_rsp.op == L2_RSP_NC_ACK) && nc_write_r));

  always_comb begin
    rsp_unexpected = 1'b0;
    if (i_rsp_valid) begin
      unique case (i_rsp.op)
        L2_RSP_GRANT_DATA: rsp_unexpected = !data_expected;
        L2_RSP_GRANT: rsp_unexpected = !grant_expected || grant_lost;
        L2_RSP_WB_ACK: rsp_unexpected = !rsp_is_wbb || wbb_ack_unexpected;
        L2_RSP_NC_DATA, L2_RSP_NC_ACK: rsp_unexpected = !nc_expected;
        default: rsp_unexpected = 1'b1;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r.valid <= 1'b0;
    end else begin
      fill_r.valid <= o_fill_next_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    fill_r.set <= set_of(line_r[rsp_id][SET_LINE_BITS-1:0], colour_r[rsp_id]);
    fill_r.way <= way_r[rsp_id];
    fill_r.beat <= o_fill_next_beat;
    fill_r.last <= o_fill_next_last;
    fill_r.tag <= tag_of(line_r[rsp_id]);
    fill_r.state <= i_rsp.state;
    fill_r.data <= i_rsp.data;
    fill_no_data_r <= o_fill_next_no_data;
  end

  assign o_fill = fill_r;
  assign o_fill_no_data = fill_no_data_r;

  // Completion
  fill_done_t done1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done1_r <= '0;
      fill_done_r <= '0;
    end else begin
      done1_r.valid <= last_take;
      done1_r.mshr_id <= rsp_id;
      done1_r.error <= last_error;
      fill_done_r <= done1_r;
    end
  end

  assign stale_done_taken = stale_done_valid && !fill_done_r.valid;

  always_comb begin
    if (fill_done_r.valid) begin
      o_fill_done = fill_done_r;
    end else begin
      o_fill_done.valid   = stale_done_valid;
      o_fill_done.mshr_id = STALE_MSHR_ID;
      o_fill_done.error   = 1'b0;
    end
  end

  // Write-back buffer
  logic wbb_req_valid;
  wbb_id_t wbb_req_id;
  line_addr_t wbb_req_line;
  colour_t wbb_req_colour;
  logic wbb_req_taken;
  logic wbb_beat_valid;
  wbb_id_t wbb_beat_id;
  logic wbb_beat;
  beat_data_t wbb_beat_data;
  logic wbb_beat_taken;
  logic wbb_freed;
  logic wbb_err_valid;
  paddr_t wbb_err_addr;
  line_addr_t snoop_wbb_line;
  dc_set_t snoop_wbb_set;
  logic snoop_wbb_hit;
  logic snoop_wbb_pending;
  line_data_t snoop_wbb_data;
  logic snoop_wbb_taken;

  gl_mshr_wbb #(
      .ENTRIES(WBB_ENTRIES)
  ) u_wbb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_new(wbb_new),
      .i_victim_data_valid(i_victim_data_valid),
      .i_victim_data_wbb_id(i_victim_data_wbb_id),
      .i_victim_data_tag(i_victim_data_tag),
      .i_victim_data(i_victim_data),
      .o_valid(wbb_valid),
      .o_known(wbb_known),
      .o_line(wbb_line),
      .o_set(wbb_set),
      .o_req_valid(wbb_req_valid),
      .o_req_id(wbb_req_id),
      .o_req_line(wbb_req_line),
      .o_req_colour(wbb_req_colour),
      .i_req_taken(wbb_req_taken),
      .o_beat_valid(wbb_beat_valid),
      .o_beat_id(wbb_beat_id),
      .o_beat(wbb_beat),
      .o_beat_data(wbb_beat_data),
      .i_beat_taken(wbb_beat_taken),
      .i_ack_valid(wbb_ack_valid),
      .i_ack_id(i_rsp.id[WBB_ID_WIDTH-1:0]),
      .i_ack_error(i_rsp.error),
      .o_ack_unexpected(wbb_ack_unexpected),
      .o_freed(wbb_freed),
      .o_err_valid(wbb_err_valid),
      .o_err_addr(wbb_err_addr),
      .i_install_valid(install_valid),
      .i_install_line({fill_r.tag, fill_r.set[SET_LINE_BITS-1:0]}),
      .i_snoop_line(snoop_wbb_line),
      .i_snoop_set(snoop_wbb_set),
      .o_snoop_hit(snoop_wbb_hit),
      .o_snoop_pending(snoop_wbb_pending),
      .o_snoop_data(snoop_wbb_data),
      .i_snoop_taken(snoop_wbb_taken)
  );

  // Snoops
  logic snoop_dat_valid;
  l2_dat_t snoop_dat;
  logic snoop_dat_taken;

  gl_mshr_snoop u_snoop (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_snp_msg_valid(i_snp_msg_valid),
      .i_snp_msg(i_snp_msg),
      .o_snp_msg_ready(o_snp_msg_ready),
      .i_resv_hold(i_resv_hold),
      .i_resv_line(i_resv_line),
      .i_head_hold(i_head_hold),
      .i_head_line(i_head_line),
      .o_wbb_line(snoop_wbb_line),
      .o_wbb_set(snoop_wbb_set),
      .i_wbb_hit(snoop_wbb_hit),
      .i_wbb_pending(snoop_wbb_pending),
      .i_wbb_data(snoop_wbb_data),
      .o_wbb_taken(snoop_wbb_taken),
      .o_snp_valid(o_snp_valid),
      .o_snp_op(o_snp_op),
      .o_snp_line(o_snp_line),
      .o_snp_colour(o_snp_colour),
      .i_snp_ready(i_snp_ready),
      .i_snp_rsp_valid(i_snp_rsp_valid),
      .i_snp_rsp_state(i_snp_rsp_state),
      .i_snp_rsp_has_data(i_snp_rsp_has_data),
      .i_snp_rsp_data(i_snp_rsp_data),
      .o_dat_valid(snoop_dat_valid),
      .o_dat(snoop_dat),
      .i_dat_taken(snoop_dat_taken),
      .o_busy(snoop_busy),
      .o_busy_set(snoop_set),
      .o_check_valid(snoop_check),
      .o_snoop_line(snoop_line),
      .o_snoop_colour(snoop_colour),
      .o_line_lost(snoop_line_lost)
  );

  // The L2 sends no snoop between a grant and its GrantAck. A SnpInvalid that
  // found the line ends any Upgrade still waiting on it.
  logic [MSHR_NUM-1:0] snoop_line_match;
  logic [MSHR_NUM-1:0] snoop_in_grant;

  always_comb begin
    for (int k = 0; k < MSHR_NUM; k++) begin
      snoop_line_match[k] = (line_r[k] == snoop_line);
      snoop_in_grant[k] = snoop_check && snoop_line_match[k] &&
          ((valid_r[k] && ((phase_r[k] == MSHR_FILL) || (phase_r[k] == MSHR_DONE))) ||
           (!valid_r[k] && ack_pending_r[k]));
      upgrade_lost[k] = snoop_line_lost && valid_r[k] && snoop_line_match[k] &&
          (colour_r[k] == snoop_colour) && upgrade[k] &&
          ((phase_r[k] == MSHR_SEND) || (phase_r[k] == MSHR_WAIT));
    end
  end

  // Uncached port
  logic nc_take;
  logic nc_req_taken;

  assign o_nc_ready = (nc_state_r == NC_IDLE);
  assign nc_take = i_nc_valid && o_nc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nc_state_r <= NC_IDLE;
      o_nc_rsp_valid <= 1'b0;
    end else begin
      o_nc_rsp_valid <= i_rsp_valid && nc_expected;
      unique case (nc_state_r)
        NC_IDLE: begin
          if (nc_take) begin
            nc_state_r <= NC_SEND;
          end
        end
        NC_SEND: begin
          if (nc_req_taken) begin
            nc_state_r <= NC_WAIT;
          end
        end
        NC_WAIT: begin
          if (i_rsp_valid && nc_expected) begin
            nc_state_r <= NC_IDLE;
          end
        end
        default: nc_state_r <= NC_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (nc_take) begin
      nc_write_r <= i_nc_write;
      nc_addr_r  <= i_nc_addr;
      nc_size_r  <= i_nc_size;
      nc_wdata_r <= i_nc_wdata;
      nc_wmask_r <= i_nc_wmask;
    end
    o_nc_rsp_error <= i_rsp.error;
    o_nc_rsp_data  <= i_rsp.data[XLEN-1:0];
  end

  // Write-back entries of each MSHR's line. A read waits for the WriteBackAck of every entry of
  // its line, and an entry can be made after the MSHR, when another miss evicts the line from
  // under another colour. So each MSHR holds one bit per entry, set by one compare per MSHR in the
  // cycle after the later of the two is made. Until an entry's tag arrives we compare only the
  // line bits below the colour, and the tag then clears the bits of other lines.
  logic [WBB_NUM-1:0] wbb_hold_r[MSHR_NUM];
  logic [MSHR_NUM-1:0] fresh_r;
  line_addr_t fresh_line_r;
  logic wbb_made_r;
  wbb_id_t wbb_made_id_r;
  logic [SET_LINE_BITS-1:0] wbb_made_low_r;
  logic wbb_tag_in_r;
  wbb_id_t wbb_tag_in_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
      wbb_made_r <= 1'b0;
      wbb_tag_in_r <= 1'b0;
    end else begin
      fresh_r <= alloc_new.valid ? (MSHR_NUM'(1) << alloc_new.id) : '0;
      wbb_made_r <= wbb_new.valid;
      wbb_tag_in_r <= i_victim_data_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    fresh_line_r <= alloc_new.line;
    wbb_made_id_r <= wbb_new.id;
    wbb_made_low_r <= wbb_new.set[SET_LINE_BITS-1:0];
    wbb_tag_in_id_r <= i_victim_data_wbb_id;
  end

  // Compares of the new MSHR and the new entry
  logic [ WBB_NUM-1:0] fresh_low_match;
  logic [ WBB_NUM-1:0] fresh_match;
  logic [MSHR_NUM-1:0] made_low_match;
  logic [ WBB_NUM-1:0] wbb_ack_onehot;
  logic [MSHR_NUM-1:0] wbb_hold;

  always_comb begin
    for (int j = 0; j < WBB_NUM; j++) begin
      fresh_low_match[j] = wbb_valid[j] &&
          (wbb_set[j][SET_LINE_BITS-1:0] == fresh_line_r[SET_LINE_BITS-1:0]);
      fresh_match[j] = fresh_low_match[j] && (!wbb_known[j] || (wbb_line[j] == fresh_line_r));
    end
    for (int k = 0; k < MSHR_NUM; k++) begin
      made_low_match[k] = wbb_made_r && (line_r[k][SET_LINE_BITS-1:0] == wbb_made_low_r);
    end
    wbb_ack_onehot = wbb_freed ? (WBB_NUM'(1) << i_rsp.id[WBB_ID_WIDTH-1:0]) : '0;
  end

  // In the cycle after a new MSHR or entry is made, reads are held on PA[11:6] alone, which keeps
  // the full line compare off the request path
  always_comb begin
    for (int k = 0; k < MSHR_NUM; k++) begin
      wbb_hold[k] = (wbb_hold_r[k] != '0) || (fresh_r[k] && (fresh_low_match != '0)) ||
          made_low_match[k];
    end
  end

  // Requests to the L2 in the order GrantAck, WriteBack, uncached, then reads
  // round-robin
  logic [MSHR_NUM-1:0] read_pending;
  logic [MSHR_NUM-1:0] read_grant;
  mshr_id_t read_id;
  mshr_id_t ack_id;
  logic req_taken;
  logic ack_taken;
  logic read_taken;

  always_comb begin
    for (int k = 0; k < MSHR_NUM; k++) begin
      read_pending[k] = valid_r[k] && (phase_r[k] == MSHR_SEND) && !wbb_wait_r[k] && !wbb_hold[k];
    end
  end

  logic [MSHRS-1:0] read_grant_held;

  gl_rr_arb #(
      .N(MSHRS)
  ) u_read_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(read_pending[MSHRS-1:0]),
      .i_advance(read_taken),
      .o_grant(read_grant_held)
  );

  assign read_grant = MSHR_NUM'(read_grant_held);
  assign read_id = mshr_first(read_grant);
  assign ack_id = mshr_first(ack_pending_r);
  assign req_taken = o_req_valid && i_req_ready;

  always_comb begin
    o_req = '0;
    o_req.size = SIZE_D;
    o_req_valid = 1'b1;
    ack_taken = 1'b0;
    wbb_req_taken = 1'b0;
    nc_req_taken = 1'b0;
    read_taken = 1'b0;
    if (ack_pending_r != '0) begin
      o_req.op  = L2_REQ_GRANT_ACK;
      o_req.id  = L2_TXN_ID_WIDTH'(ack_id);
      ack_taken = req_taken;
    end else if (wbb_req_valid) begin
      o_req.op = L2_REQ_WRITEBACK;
      o_req.id = L2_TXN_ID_WIDTH'(L2_ID_WBB_BASE) + L2_TXN_ID_WIDTH'(wbb_req_id);
      o_req.addr = line_base(wbb_req_line);
      o_req.colour = wbb_req_colour;
      wbb_req_taken = req_taken;
    end else if (nc_state_r == NC_SEND) begin
      o_req.op = nc_write_r ? L2_REQ_WRITE_NC : L2_REQ_READ_NC;
      o_req.id = L2_TXN_ID_WIDTH'(L2_ID_NC);
      o_req.addr = nc_addr_r;
      o_req.size = nc_size_r;
      o_req.wdata = nc_wdata_r;
      o_req.wmask = nc_wmask_r;
      nc_req_taken = req_taken;
    end else if (read_pending != '0) begin
      o_req.op = op_r[read_id];
      o_req.id = L2_TXN_ID_WIDTH'(read_id);
      o_req.addr = line_base(line_r[read_id]);
      o_req.colour = colour_r[read_id];
      read_taken = req_taken;
    end else begin
      o_req_valid = 1'b0;
    end
  end

  // Snoop responses go ahead of write-back beats
  assign o_dat_valid = snoop_dat_valid || wbb_beat_valid;
  assign snoop_dat_taken = snoop_dat_valid && i_dat_ready;
  assign wbb_beat_taken = !snoop_dat_valid && wbb_beat_valid && i_dat_ready;

  always_comb begin
    if (snoop_dat_valid) begin
      o_dat = snoop_dat;
    end else begin
      o_dat.op = L2_DAT_WB;
      o_dat.id = L2_TXN_ID_WIDTH'(L2_ID_WBB_BASE) + L2_TXN_ID_WIDTH'(wbb_beat_id);
      o_dat.state = LINE_M;
      o_dat.beat = wbb_beat;
      o_dat.data = wbb_beat_data;
    end
  end

  // MSHR state. An entry from MSHRS up holds no flops and reads as free and
  // idle, so a reduced build keeps the ports of the full one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_count_r <= '0;
    end else begin
      busy_count_r <= busy_count_r + (MSHR_ID_WIDTH + 1)'(alloc_new.valid) -
          (MSHR_ID_WIDTH + 1)'(fill_done_r.valid);
    end
  end

  for (genvar k = 0; k < MSHR_NUM; k++) begin : g_entry
    if (k < MSHRS) begin : g_held
      logic alloc_here;
      logic read_here;
      logic rsp_here;
      logic ack_here;
      logic done1_here;
      logic free_here;

      assign alloc_here = alloc_new.valid && (alloc_new.id == mshr_id_t'(k));
      assign read_here  = read_taken && (read_id == mshr_id_t'(k));
      assign rsp_here   = (rsp_id == mshr_id_t'(k));
      assign ack_here   = ack_taken && (ack_id == mshr_id_t'(k));
      assign done1_here = done1_r.valid && (done1_r.mshr_id == mshr_id_t'(k));
      assign free_here  = fill_done_r.valid && (fill_done_r.mshr_id == mshr_id_t'(k));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          valid_r[k] <= 1'b0;
          phase_r[k] <= MSHR_SEND;
          count_r[k] <= '0;
          imprecise_r[k] <= 1'b0;
          atomic_r[k] <= 1'b0;
          error_r[k] <= 1'b0;
          lost_r[k] <= 1'b0;
          wbb_wait_r[k] <= 1'b0;
          ack_pending_r[k] <= 1'b0;
        end else begin
          count_r[k] <= count_r[k] + SECONDARY_WIDTH'(merge[0][k]) + SECONDARY_WIDTH'(merge[1][k]);
          if (wbb_wait_r[k] && i_victim_data_valid && (wbb_id_r[k] == i_victim_data_wbb_id)) begin
            wbb_wait_r[k] <= 1'b0;
          end
          if (upgrade_lost[k]) begin
            lost_r[k] <= 1'b1;
          end

          if (alloc_here) begin
            valid_r[k] <= 1'b1;
            phase_r[k] <= MSHR_SEND;
            count_r[k] <= alloc_new.count;
            imprecise_r[k] <= alloc_new.own && !i_own_atomic;
            atomic_r[k] <= alloc_new.own && i_own_atomic;
            error_r[k] <= 1'b0;
            lost_r[k] <= 1'b0;
            wbb_wait_r[k] <= alloc_new.writeback;
          end

          if (read_here) begin
            phase_r[k] <= MSHR_WAIT;
          end

          if (beat0_take && rsp_here) begin
            phase_r[k] <= MSHR_FILL;
            error_r[k] <= i_rsp.error;
          end
          if (last_take && rsp_here) begin
            phase_r[k] <= MSHR_DONE;
          end

          if (ack_here) begin
            ack_pending_r[k] <= 1'b0;
          end
          if (done1_here) begin
            ack_pending_r[k] <= 1'b1;
          end

          if (free_here) begin
            valid_r[k] <= 1'b0;
          end
        end
      end

      // The MSHR's own victim is another line and is waited for by wbb_wait_r
      logic [WBB_NUM-1:0] own_victim;
      logic tag_line_match;
      logic [WBB_NUM-1:0] hold_nxt;

      assign own_victim = wbb_wait_r[k] ? (WBB_NUM'(1) << wbb_id_r[k]) : '0;
      assign tag_line_match = (line_r[k] == wbb_line[wbb_tag_in_id_r]);

      always_comb begin
        if (fresh_r[k]) begin
          hold_nxt = fresh_match;
        end else begin
          hold_nxt = wbb_hold_r[k];
          if (made_low_match[k]) begin
            hold_nxt[wbb_made_id_r] = 1'b1;
          end
          if (wbb_tag_in_r && !tag_line_match) begin
            hold_nxt[wbb_tag_in_id_r] = 1'b0;
          end
        end
        hold_nxt = hold_nxt & ~own_victim & ~wbb_ack_onehot;
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          wbb_hold_r[k] <= '0;
        end else begin
          wbb_hold_r[k] <= hold_nxt;
        end
      end

      always_ff @(posedge i_clk) begin
        if (alloc_here) begin
          line_r[k] <= alloc_new.line;
          colour_r[k] <= alloc_new.colour;
          way_r[k] <= alloc_new.way;
          op_r[k] <= alloc_new.op;
          wbb_id_r[k] <= alloc_new.wbb_id;
        end
      end
    end else begin : g_empty
      assign valid_r[k] = 1'b0;
      assign phase_r[k] = MSHR_SEND;
      assign count_r[k] = '0;
      assign imprecise_r[k] = 1'b0;
      assign atomic_r[k] = 1'b0;
      assign error_r[k] = 1'b0;
      assign lost_r[k] = 1'b0;
      assign wbb_wait_r[k] = 1'b0;
      assign wbb_hold_r[k] = '0;
      assign ack_pending_r[k] = 1'b0;
      assign line_r[k] = '0;
      assign colour_r[k] = '0;
      assign way_r[k] = '0;
      assign op_r[k] = L2_REQ_READ_SHARED;
      assign wbb_id_r[k] = '0;
    end
  end

  // Ownership errors of the atomic engine. The port still shows a request in
  // the cycle that allocates its MSHR, so the flags above take the engine's
  // bit from it. The drain's errors are logged with the last response, but an
  // atomic's error is logged only if no access took it, because a flush can
  // cancel the atomic up to its fill_done. The engine tells us a cycle later.
  logic atomic_error_r;
  line_addr_t atomic_error_line_r;
  l2_req_op_e atomic_error_op_r;
  logic atomic_error_lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      atomic_error_r <= 1'b0;
    end else begin
      atomic_error_r <= fill_done_r.valid && fill_done_r.error && atomic_r[fill_done_r.mshr_id];
    end
  end

  always_ff @(posedge i_clk) begin
    atomic_error_line_r <= line_r[fill_done_r.mshr_id];
    atomic_error_op_r   <= op_r[fill_done_r.mshr_id];
  end

  assign atomic_error_lost = atomic_error_r && !i_own_error_taken;

  // Wake, errors and protocol faults. Loads refused an MSHR wake with the
  // last beat's arrival, two cycles before the MSHR is free, so that their
  // replay reaches LS4 about when it can be allocated again.
  logic protocol_err_nxt;
  logic wbb_wake_r;

  assign protocol_err_nxt = rsp_unexpected || (snoop_in_grant != '0);
  assign o_miss_wake = last_take || wbb_wake_r || claim_wake;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbb_wake_r <= 1'b0;
      o_err_valid <= 1'b0;
      o_protocol_err <= 1'b0;
    end else begin
      wbb_wake_r <= wbb_freed;
      o_err_valid <= (last_take && last_error && imprecise_r[rsp_id]) || wbb_err_valid ||
          (i_rsp_valid && nc_expected && nc_write_r && i_rsp.error) || atomic_error_lost;
      o_protocol_err <= protocol_err_nxt;
    end
  end

  // A lost atomic error goes first, because its response came earlier
  always_ff @(posedge i_clk) begin
    if (atomic_error_lost) begin
      o_err_addr <= line_base(atomic_error_line_r);
      o_err_op   <= atomic_error_op_r;
    end else if (wbb_err_valid) begin
      o_err_addr <= wbb_err_addr;
      o_err_op   <= L2_REQ_WRITEBACK;
    end else if (rsp_is_nc) begin
      o_err_addr <= nc_addr_r;
      o_err_op   <= L2_REQ_WRITE_NC;
    end else begin
      o_err_addr <= line_base(line_r[rsp_id]);
      o_err_op   <= op_r[rsp_id];
    end
  end

`ifndef SYNTHESIS
  logic [MSHR_ID_WIDTH:0] valid_count;

  always_comb begin
    valid_count = '0;
    for (int k = 0; k < MSHR_NUM; k++) begin
      valid_count += (MSHR_ID_WIDTH + 1)'(valid_r[k]);
    end
  end

  a_busy_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_count_r == valid_count);
  a_expected_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !protocol_err_nxt);
  a_fill_for_live_mshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done1_r.valid |-> valid_r[done1_r.mshr_id] && (phase_r[done1_r.mshr_id] == MSHR_DONE));
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {ack_taken, wbb_req_taken, nc_req_taken, read_taken}
  ));
  a_read_after_victim_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_taken |-> !wbb_wait_r[read_id]);

  // No victim is taken from a set while its snoop is checked or in the cache, so a line is never
  // evicted in the cycle the cache takes its snoop, and the cache and a write-back entry never both
  // answer for one copy
  a_no_victim_under_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid && snoop_busy |-> o_alloc_set != snoop_set);

  // No read leaves while a write-back entry of its line waits for its WriteBackAck. An entry whose
  // tag is still to come is checked when the tag arrives, against the reads sent since the entry
  // was made.
  logic read_meets_wbb;
  logic [MSHR_NUM-1:0] check_sent_r[WBB_NUM];
  logic [WBB_NUM-1:0] check_known_r;
  logic [WBB_NUM-1:0] tag_meets_read;

  always_comb begin
    read_meets_wbb = 1'b0;
    for (int j = 0; j < WBB_NUM; j++) begin
      read_meets_wbb |= wbb_valid[j] && wbb_known[j] && (wbb_line[j] == line_r[read_id]);
      tag_meets_read[j] = 1'b0;
      for (int k = 0; k < MSHR_NUM; k++) begin
        tag_meets_read[j] |= wbb_valid[j] && wbb_known[j] && !check_known_r[j] &&
            check_sent_r[j][k] && valid_r[k] && (line_r[k] == wbb_line[j]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_known_r <= '0;
    end else begin
      check_known_r <= wbb_valid & wbb_known;
    end
    for (int j = 0; j < WBB_NUM; j++) begin
      if (wbb_new.valid && (wbb_new.id == wbb_id_t'(j))) begin
        check_sent_r[j] <= '0;
      end else begin
        if (read_taken && wbb_valid[j] && !wbb_known[j]) begin
          check_sent_r[j][read_id] <= 1'b1;
        end
        if (alloc_new.valid) begin
          check_sent_r[j][alloc_new.id] <= 1'b0;
        end
      end
    end
  end

  a_read_clear_of_wbb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_taken |-> !read_meets_wbb);
  a_read_clear_of_new_wbb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_meets_read == '0);

  // The decode made a cycle ahead agrees with the state the response meets
  logic check_data_expected;
  logic check_grant_expected;
  logic check_last_error;

  assign check_data_expected = rsp_is_mshr && valid_r[rsp_id] &&
      (phase_r[rsp_id] == (i_rsp.beat ? MSHR_FILL : MSHR_WAIT));
  assign check_grant_expected = rsp_is_mshr && valid_r[rsp_id] && (phase_r[rsp_id] == MSHR_WAIT) &&
      upgrade[rsp_id];
  assign check_last_error = i_rsp.error ||
      ((i_rsp.op == L2_RSP_GRANT_DATA) ? error_r[rsp_id] : lost_r[rsp_id]);

  a_decode_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_valid |-> (data_expected == check_data_expected) &&
                    (grant_expected == check_grant_expected) &&
                    (grant_lost == ((i_rsp.op == L2_RSP_GRANT) && check_grant_expected &&
                                    lost_r[rsp_id] && !i_rsp.error)) &&
                    (!last_take || (last_error == check_last_error)));
  a_notice_from_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_next_valid |-> i_rsp_valid && (o_fill_next_mshr_id == rsp_id));

  // Last cycle's allocation and fill notice
  logic check_new_valid_r;
  mshr_id_t check_new_id_r;
  dc_way_t check_new_way_r;
  dc_set_t check_set_r;
  logic check_next_valid_r;
  dc_way_t check_next_way_r;
  logic check_next_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_new_valid_r  <= 1'b0;
      check_next_valid_r <= 1'b0;
    end else begin
      check_new_valid_r  <= alloc_new.valid;
      check_next_valid_r <= o_fill_next_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    check_new_id_r <= alloc_new.id;
    check_new_way_r <= alloc_new.way;
    check_set_r <= set_of(alloc_new.line[SET_LINE_BITS-1:0], alloc_new.colour);
    check_next_way_r <= way_r[rsp_id];
    check_next_last_r <= o_fill_next_last;
  end

  a_reservation_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_new_valid_r |-> o_mshr_way_valid[check_new_id_r] &&
                          (o_mshr_way_way[check_new_id_r] == check_new_way_r) &&
                          (o_mshr_way_set[check_new_id_r] == check_set_r));
  a_fill_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_next_valid_r |-> o_fill.valid && (o_fill.way == check_next_way_r) &&
                           (o_fill.last == check_next_last_r));

  for (genvar k = 0; k < MSHR_NUM; k++) begin : g_mshr_checks
    a_count_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r[k] <= SECONDARY_WIDTH'(MSHR_SECONDARY));
    for (genvar i = k + 1; i < MSHR_NUM; i++) begin : g_pair
      a_unique_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(valid_r[k] && valid_r[i] && (line_r[k] == line_r[i])));
    end
  end

  // Ownership errors of the atomic engine
  a_own_alloc_on_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_new.valid && alloc_new.own |-> i_own_valid && o_own_ready);
  a_atomic_not_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (atomic_r & imprecise_r) == '0);
  a_error_taken_after_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_own_error_taken |-> $past(
      fill_done_r.valid && fill_done_r.error
  ));
`endif

  // Size
  if ((MSHRS < 2) || (MSHRS > MSHR_NUM)) begin : g_mshrs_check
    $error("gl_mshr: MSHRS must be from 2 to MSHR_NUM");
  end
  if ((WBB_ENTRIES < 1) || (WBB_ENTRIES > WBB_NUM)) begin : g_wbb_entries_check
    $error("gl_mshr: WBB_ENTRIES must be from 1 to WBB_NUM");
  end

endmodule
