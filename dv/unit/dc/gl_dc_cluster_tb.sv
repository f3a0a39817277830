// Cache cluster for the unit testbench: gl_dc, gl_mshr and gl_l2if with the pipe, drain and link ports brought out
module gl_dc_cluster_tb
  import gl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Load pipe 0
    input  logic                           i_ls0_valid_0,
    input  logic                           i_ls0_from_fill_0,
    input  dc_set_t                        i_ls0_set_0,
    input  dc_bank_t                       i_ls0_bank_0,
    input  logic                           i_ls2_valid_0,
    input  logic                           i_ls2_prefetch_0,
    input  logic       [LDQ_IDX_WIDTH-1:0] i_ls2_ldq_idx_0,
    input  vaddr_t                         i_ls2_va_0,
    input  paddr_t                         i_ls2_pa_0,
    input  logic       [              1:0] i_ls2_size_0,
    output logic                           o_ls3_valid_0,
    output logic                           o_ls3_granted_0,
    output logic                           o_ls3_hit_0,
    output logic                           o_ls3_fill_race_0,
    output dc_way_t                        o_ls3_way_0,
    output logic       [              1:0] o_ls3_state_0,
    output xlen_t                          o_ls3_data_0,
    input  logic                           i_miss_valid_0,
    input  logic                           i_miss_prefetch_0,
    input  line_addr_t                     i_miss_line_0,
    input  colour_t                        i_miss_colour_0,
    input  dc_set_t                        i_miss_set_0,
    output logic                           o_miss_rsp_valid_0,
    output logic       [              2:0] o_miss_result_0,
    output mshr_id_t                       o_miss_id_0,

    // Load pipe 1
    input  logic                           i_ls0_valid_1,
    input  logic                           i_ls0_from_fill_1,
    input  dc_set_t                        i_ls0_set_1,
    input  dc_bank_t                       i_ls0_bank_1,
    input  logic                           i_ls2_valid_1,
    input  logic                           i_ls2_prefetch_1,
    input  logic       [LDQ_IDX_WIDTH-1:0] i_ls2_ldq_idx_1,
    input  vaddr_t                         i_ls2_va_1,
    input  paddr_t                         i_ls2_pa_1,
    input  logic       [              1:0] i_ls2_size_1,
    output logic                           o_ls3_valid_1,
    output logic                           o_ls3_granted_1,
    output logic                           o_ls3_hit_1,
    output logic                           o_ls3_fill_race_1,
    output dc_way_t                        o_ls3_way_1,
    output logic       [              1:0] o_ls3_state_1,
    output xlen_t                          o_ls3_data_1,
    input  logic                           i_miss_valid_1,
    input  logic                           i_miss_prefetch_1,
    input  line_addr_t                     i_miss_line_1,
    input  colour_t                        i_miss_colour_1,
    input  dc_set_t                        i_miss_set_1,
    output logic                           o_miss_rsp_valid_1,
    output logic       [              2:0] o_miss_result_1,
    output mshr_id_t                       o_miss_id_1,

    // Store-buffer drain
    input  logic             i_drain_lookup_valid,
    input  line_addr_t       i_drain_lookup_line,
    input  colour_t          i_drain_lookup_colour,
    output logic             o_drain_lookup_grant,
    output logic             o_drain_lookup_rsp_valid,
    output logic             o_drain_lookup_rsp_hit,
    output dc_way_t          o_drain_lookup_rsp_way,
    output logic       [1:0] o_drain_lookup_rsp_state,
    input  logic             i_drain_bank_valid,
    input  logic             i_drain_bank_write,
    input  logic             i_drain_bank_urgent,
    input  dc_set_t          i_drain_bank_set,
    input  dc_way_t          i_drain_bank_way,
    input  dc_bank_t         i_drain_bank_bank,
    input  xlen_t            i_drain_bank_wdata,
    output logic             o_drain_bank_grant,
    output logic             o_drain_bank_wr_ok,
    output logic             o_drain_rdata_valid,
    output xlen_t            o_drain_rdata,

    // Pins, packed by store-buffer line
    input logic [SBUF_LINES-1:0] i_pin_valid,
    input logic [SBUF_LINES-1:0][DC_SET_WIDTH-1:0] i_pin_set,
    input logic [SBUF_LINES-1:0][DC_WAY_WIDTH-1:0] i_pin_way,

    // Ownership requests
    input  logic       i_own_valid,
    input  line_addr_t i_own_line,
    input  colour_t    i_own_colour,
    input  logic       i_own_upgrade,
    input  dc_way_t    i_own_way,
    input  logic       i_own_held,
    output logic       o_own_ready,
    output mshr_id_t   o_own_mshr_id,
    input  logic       i_own_next_valid,
    input  line_addr_t i_own_next_line,
    input  colour_t    i_own_next_colour,
    input  logic       i_own_next_upgrade,
    input  dc_way_t    i_own_next_way,

    // Fill beat notice, completion and wakes
    output logic                         o_fill_next_valid,
    output mshr_id_t                     o_fill_next_mshr_id,
    output logic                         o_fill_next_beat,
    output logic                         o_fill_next_last,
    output logic                         o_fill_next_no_data,
    output logic                         o_fill_done_valid,
    output mshr_id_t                     o_fill_done_id,
    output logic                         o_fill_done_error,
    output logic                         o_miss_wake,
    output logic       [MSHR_ID_WIDTH:0] o_busy_count,
    output logic                         o_line_left_valid,
    output line_addr_t                   o_line_left_line,
    output dc_set_t                      o_line_left_set,
    output dc_way_t                      o_line_left_way,

    // Errors
    output logic         o_err_valid,
    output paddr_t       o_err_addr,
    output logic   [2:0] o_err_op,
    output logic         o_mshr_protocol_err,
    output logic         o_l2if_protocol_err,

    // L2 request channel
    output logic                          o_l2_req_valid,
    output logic    [                2:0] o_l2_req_op,
    output logic    [L2_TXN_ID_WIDTH-1:0] o_l2_req_id,
    output paddr_t                        o_l2_req_addr,
    output colour_t                       o_l2_req_colour,
    input  logic                          i_l2_req_credit,

    // L2 response channel
    input  logic                             i_l2_rsp_valid,
    input  logic       [                2:0] i_l2_rsp_op,
    input  logic       [L2_TXN_ID_WIDTH-1:0] i_l2_rsp_id,
    input  logic       [                1:0] i_l2_rsp_state,
    input  logic                             i_l2_rsp_error,
    input  logic                             i_l2_rsp_beat,
    input  beat_data_t                       i_l2_rsp_data,
    output logic                             o_l2_rsp_credit,

    // L2 snoop channel
    input  logic                          i_l2_snp_valid,
    input  logic                          i_l2_snp_op,
    input  logic       [SNP_ID_WIDTH-1:0] i_l2_snp_id,
    input  line_addr_t                    i_l2_snp_line,
    input  colour_t                       i_l2_snp_colour,
    output logic                          o_l2_snp_credit,

    // L2 data channel
    output logic                             o_l2_dat_valid,
    output logic       [                1:0] o_l2_dat_op,
    output logic       [L2_TXN_ID_WIDTH-1:0] o_l2_dat_id,
    output logic       [                1:0] o_l2_dat_state,
    output logic                             o_l2_dat_beat,
    output beat_data_t                       o_l2_dat_data,
    input  logic                             i_l2_dat_wb_credit,
    input  logic                             i_l2_dat_snp_credit
);

  // Pipe bundles
  dc_ls0_req_t ls0_req[LD_PIPES];
  ls2_t ls2[LD_PIPES];
  dc_ls3_t ls3[LD_PIPES];
  miss_req_t ls3_miss[LD_PIPES];
  logic [LD_PIPES-1:0] miss_rsp_valid;
  miss_rsp_t miss_rsp[LD_PIPES];
  logic [LD_PIPES-1:0] ls0_from_fill;

  assign ls0_from_fill = {i_ls0_from_fill_1, i_ls0_from_fill_0};

  always_comb begin
    ls0_req[0] = '{valid: i_ls0_valid_0, set: i_ls0_set_0, bank: i_ls0_bank_0};
    ls0_req[1] = '{valid: i_ls0_valid_1, set: i_ls0_set_1, bank: i_ls0_bank_1};

    ls2[0] = '0;
    ls2[0].valid = i_ls2_valid_0;
    ls2[0].prefetch = i_ls2_prefetch_0;
    ls2[0].ldq_idx = i_ls2_ldq_idx_0;
    ls2[0].va = i_ls2_va_0;
    ls2[0].pa = i_ls2_pa_0;
    ls2[0].size = mem_size_e'(i_ls2_size_0);
    ls2[0].exc_cause = EXC_NONE;
    ls2[1] = '0;
    ls2[1].valid = i_ls2_valid_1;
    ls2[1].prefetch = i_ls2_prefetch_1;
    ls2[1].ldq_idx = i_ls2_ldq_idx_1;
    ls2[1].va = i_ls2_va_1;
    ls2[1].pa = i_ls2_pa_1;
    ls2[1].size = mem_size_e'(i_ls2_size_1);
    ls2[1].exc_cause = EXC_NONE;

    ls3_miss[0] = '{
        valid: i_miss_valid_0,
        prefetch: i_miss_prefetch_0,
        line: i_miss_line_0,
        colour: i_miss_colour_0,
        set: i_miss_set_0
    };
    ls3_miss[1] = '{
        valid: i_miss_valid_1,
        prefetch: i_miss_prefetch_1,
        line: i_miss_line_1,
        colour: i_miss_colour_1,
        set: i_miss_set_1
    };
  end

  assign o_ls3_valid_0 = ls3[0].valid;
  assign o_ls3_granted_0 = ls3[0].granted;
  assign o_ls3_hit_0 = ls3[0].hit;
  assign o_ls3_fill_race_0 = ls3[0].fill_race;
  assign o_ls3_way_0 = ls3[0].way;
  assign o_ls3_state_0 = ls3[0].state;
  assign o_ls3_data_0 = ls3[0].data;
  assign o_miss_rsp_valid_0 = miss_rsp_valid[0];
  assign o_miss_result_0 = miss_rsp[0].result;
  assign o_miss_id_0 = miss_rsp[0].mshr_id;
  assign o_ls3_valid_1 = ls3[1].valid;
  assign o_ls3_granted_1 = ls3[1].granted;
  assign o_ls3_hit_1 = ls3[1].hit;
  assign o_ls3_fill_race_1 = ls3[1].fill_race;
  assign o_ls3_way_1 = ls3[1].way;
  assign o_ls3_state_1 = ls3[1].state;
  assign o_ls3_data_1 = ls3[1].data;
  assign o_miss_rsp_valid_1 = miss_rsp_valid[1];
  assign o_miss_result_1 = miss_rsp[1].result;
  assign o_miss_id_1 = miss_rsp[1].mshr_id;

  // Pins
  dc_set_t pin_set[SBUF_LINES];
  dc_way_t pin_way[SBUF_LINES];
  for (genvar line = 0; line < SBUF_LINES; line++) begin : g_pin
    assign pin_set[line] = i_pin_set[line];
    assign pin_way[line] = i_pin_way[line];
  end

  // Victim and allocation path
  dc_set_t victim_set[VICTIM_REQS];
  logic [VICTIM_REQS-1:0] victim_valid;
  dc_way_t victim_way[VICTIM_REQS];
  line_state_e victim_state[VICTIM_REQS];
  logic alloc_valid;
  dc_set_t alloc_set;
  dc_way_t alloc_way;
  logic alloc_writeback;
  wbb_id_t alloc_wbb_id;
  logic victim_data_valid;
  wbb_id_t victim_data_wbb_id;
  dc_tag_t victim_data_tag;
  line_data_t victim_data;

  // Reserved ways
  logic [MSHR_NUM-1:0] mshr_way_valid;
  dc_set_t mshr_way_set[MSHR_NUM];
  dc_way_t mshr_way_way[MSHR_NUM];

  // Fills
  fill_t fill;
  logic fill_no_data;
  fill_done_t fill_done;

  // Snoop lookup
  logic snp_valid;
  l2_snp_op_e snp_op;
  line_addr_t snp_line;
  colour_t snp_colour;
  logic snp_ready;
  logic snp_rsp_valid;
  line_state_e snp_rsp_state;
  logic snp_rsp_has_data;
  line_data_t snp_rsp_data;

  line_left_t line_left;
  line_state_e drain_lookup_rsp_state;
  l2_req_op_e err_op;

  // MSHR to link
  logic req_valid;
  l2_req_t req;
  logic req_ready;
  logic rsp_next_valid;
  l2_rsp_op_e rsp_next_op;
  logic [L2_TXN_ID_WIDTH-1:0] rsp_next_id;
  logic rsp_next_beat;
  logic rsp_next_error;
  logic rsp_valid;
  l2_rsp_t rsp;
  logic snp_msg_valid;
  l2_snp_t snp_msg;
  logic snp_msg_ready;
  logic dat_valid;
  l2_dat_t dat;
  logic dat_ready;

  // Link messages; the uncached fields of a request stay idle in this bench
  /* verilator lint_off UNUSEDSIGNAL */
  l2_req_t l2_req;
  l2_rsp_t l2_rsp;
  l2_snp_t l2_snp;
  l2_dat_t l2_dat;

  // Uncached port, idle in this bench
  logic nc_ready;
  logic nc_rsp_valid;
  logic nc_rsp_error;
  xlen_t nc_rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */

  gl_dc u_dc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ls0_req(ls0_req),
      .i_ls0_from_fill(ls0_from_fill),
      .i_ls2(ls2),
      .o_ls3(ls3),
      .i_drain_lookup_valid(i_drain_lookup_valid),
      .i_drain_lookup_line(i_drain_lookup_line),
      .i_drain_lookup_colour(i_drain_lookup_colour),
      .o_drain_lookup_grant(o_drain_lookup_grant),
      .o_drain_lookup_rsp_valid(o_drain_lookup_rsp_valid),
      .o_drain_lookup_rsp_hit(o_drain_lookup_rsp_hit),
      .o_drain_lookup_rsp_way(o_drain_lookup_rsp_way),
      .o_drain_lookup_rsp_state(drain_lookup_rsp_state),
      .i_drain_bank_valid(i_drain_bank_valid),
      .i_drain_bank_write(i_drain_bank_write),
      .i_drain_bank_urgent(i_drain_bank_urgent),
      .i_drain_bank_set(i_drain_bank_set),
      .i_drain_bank_way(i_drain_bank_way),
      .i_drain_bank_bank(i_drain_bank_bank),
      .i_drain_bank_wdata(i_drain_bank_wdata),
      .o_drain_bank_grant(o_drain_bank_grant),
      .o_drain_bank_wr_ok(o_drain_bank_wr_ok),
      .o_drain_rdata_valid(o_drain_rdata_valid),
      .o_drain_rdata(o_drain_rdata),
      .i_pin_valid(i_pin_valid),
      .i_pin_set(pin_set),
      .i_pin_way(pin_way),
      .i_resv_hold(1'b0),
      .i_resv_set('0),
      .i_resv_way('0),
      .i_victim_set(victim_set),
      .o_victim_valid(victim_valid),
      .o_victim_way(victim_way),
      .o_victim_state(victim_state),
      .i_alloc_valid(alloc_valid),
      .i_alloc_set(alloc_set),
      .i_alloc_way(alloc_way),
      .i_alloc_writeback(alloc_writeback),
      .i_alloc_wbb_id(alloc_wbb_id),
      .o_victim_data_valid(victim_data_valid),
      .o_victim_data_wbb_id(victim_data_wbb_id),
      .o_victim_data_tag(victim_data_tag),
      .o_victim_data(victim_data),
      .i_mshr_way_valid(mshr_way_valid),
      .i_mshr_way_set(mshr_way_set),
      .i_mshr_way_way(mshr_way_way),
      .i_fill(fill),
      .i_fill_no_data(fill_no_data),
      .i_snp_valid(snp_valid),
      .i_snp_op(snp_op),
      .i_snp_line(snp_line),
      .i_snp_colour(snp_colour),
      .o_snp_ready(snp_ready),
      .o_snp_rsp_valid(snp_rsp_valid),
      .o_snp_rsp_state(snp_rsp_state),
      .o_snp_rsp_has_data(snp_rsp_has_data),
      .o_snp_rsp_data(snp_rsp_data),
      .o_line_left(line_left),
      .o_line_leave_pending()
  );

  gl_mshr u_mshr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ls2(ls2),
      .i_ls3_miss(ls3_miss),
      .o_miss_rsp_valid(miss_rsp_valid),
      .o_miss_rsp(miss_rsp),
      .i_own_valid(i_own_valid),
      .i_own_line(i_own_line),
      .i_own_colour(i_own_colour),
      .i_own_upgrade(i_own_upgrade),
      .i_own_way(i_own_way),
      .i_own_held(i_own_held),
      .i_own_atomic(1'b0),
      .i_own_error_taken(1'b0),
      .o_own_ready(o_own_ready),
      .o_own_mshr_id(o_own_mshr_id),
      .i_own_claim_live(1'b0),
      .i_own_next_valid(i_own_next_valid),
      .i_own_next_line(i_own_next_line),
      .i_own_next_colour(i_own_next_colour),
      .i_own_next_upgrade(i_own_next_upgrade),
      .i_own_next_way(i_own_next_way),
      .i_nc_valid(1'b0),
      .i_nc_write(1'b0),
      .i_nc_addr('0),
      .i_nc_size(SIZE_B),
      .i_nc_wdata('0),
      .i_nc_wmask('0),
      .o_nc_ready(nc_ready),
      .o_nc_rsp_valid(nc_rsp_valid),
      .o_nc_rsp_error(nc_rsp_error),
      .o_nc_rsp_data(nc_rsp_data),
      .o_victim_set(victim_set),
      .i_victim_valid(victim_valid),
      .i_victim_way(victim_way),
      .i_victim_state(victim_state),
      .o_alloc_valid(alloc_valid),
      .o_alloc_set(alloc_set),
      .o_alloc_way(alloc_way),
      .o_alloc_writeback(alloc_writeback),
      .o_alloc_wbb_id(alloc_wbb_id),
      .i_victim_data_valid(victim_data_valid),
      .i_victim_data_wbb_id(victim_data_wbb_id),
      .i_victim_data_tag(victim_data_tag),
      .i_victim_data(victim_data),
      .o_mshr_way_valid(mshr_way_valid),
      .o_mshr_way_set(mshr_way_set),
      .o_mshr_way_way(mshr_way_way),
      .o_fill(fill),
      .o_fill_no_data(fill_no_data),
      .o_fill_next_valid(o_fill_next_valid),
      .o_fill_next_mshr_id(o_fill_next_mshr_id),
      .o_fill_next_beat(o_fill_next_beat),
      .o_fill_next_last(o_fill_next_last),
      .o_fill_next_no_data(o_fill_next_no_data),
      .o_fill_done(fill_done),
      .o_miss_wake(o_miss_wake),
      .o_busy_count(o_busy_count),
      .o_snp_valid(snp_valid),
      .o_snp_op(snp_op),
      .o_snp_line(snp_line),
      .o_snp_colour(snp_colour),
      .i_snp_ready(snp_ready),
      .i_snp_rsp_valid(snp_rsp_valid),
      .i_snp_rsp_state(snp_rsp_state),
      .i_snp_rsp_has_data(snp_rsp_has_data),
      .i_snp_rsp_data(snp_rsp_data),
      .i_resv_hold(1'b0),
      .i_resv_line('0),
      .i_head_hold(1'b0),
      .i_head_line('0),
      .o_req_valid(req_valid),
      .o_req(req),
      .i_req_ready(req_ready),
      .i_rsp_next_valid(rsp_next_valid),
      .i_rsp_next_op(rsp_next_op),
      .i_rsp_next_id(rsp_next_id),
      .i_rsp_next_beat(rsp_next_beat),
      .i_rsp_next_error(rsp_next_error),
      .i_rsp_valid(rsp_valid),
      .i_rsp(rsp),
      .i_snp_msg_valid(snp_msg_valid),
      .i_snp_msg(snp_msg),
      .o_snp_msg_ready(snp_msg_ready),
      .o_dat_valid(dat_valid),
      .o_dat(dat),
      .i_dat_ready(dat_ready),
      .o_err_valid(o_err_valid),
      .o_err_addr(o_err_addr),
      .o_err_op(err_op),
      .o_protocol_err(o_mshr_protocol_err)
  );

  gl_l2if u_l2if (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req_valid(req_valid),
      .i_req(req),
      .o_req_ready(req_ready),
      .o_rsp_next_valid(rsp_next_valid),
      .o_rsp_next_op(rsp_next_op),
      .o_rsp_next_id(rsp_next_id),
      .o_rsp_next_beat(rsp_next_beat),
      .o_rsp_next_error(rsp_next_error),
      .o_rsp_valid(rsp_valid),
      .o_rsp(rsp),
      .o_snp_valid(snp_msg_valid),
      .o_snp(snp_msg),
      .i_snp_ready(snp_msg_ready),
      .i_dat_valid(dat_valid),
      .i_dat(dat),
      .o_dat_ready(dat_ready),
      .o_l2_req_valid(o_l2_req_valid),
      .o_l2_req(l2_req),
      .i_l2_req_credit(i_l2_req_credit),
      .i_l2_rsp_valid(i_l2_rsp_valid),
      .i_l2_rsp(l2_rsp),
      .o_l2_rsp_credit(o_l2_rsp_credit),
      .i_l2_snp_valid(i_l2_snp_valid),
      .i_l2_snp(l2_snp),
      .o_l2_snp_credit(o_l2_snp_credit),
      .o_l2_dat_valid(o_l2_dat_valid),
      .o_l2_dat(l2_dat),
      .i_l2_dat_wb_credit(i_l2_dat_wb_credit),
      .i_l2_dat_snp_credit(i_l2_dat_snp_credit),
      .o_protocol_err(o_l2if_protocol_err)
  );

  // Flattened results and link fields
  assign o_fill_done_valid = fill_done.valid;
  assign o_fill_done_id = fill_done.mshr_id;
  assign o_fill_done_error = fill_done.error;
  assign o_line_left_valid = line_left.valid;
  assign o_line_left_line = line_left.line;
  assign o_line_left_set = line_left.set;
  assign o_line_left_way = line_left.way;
  assign o_drain_lookup_rsp_state = drain_lookup_rsp_state;
  assign o_err_op = err_op;

  assign o_l2_req_op = l2_req.op;
  assign o_l2_req_id = l2_req.id;
  assign o_l2_req_addr = l2_req.addr;
  assign o_l2_req_colour = l2_req.colour;

  always_comb begin
    l2_rsp = '{
        op: l2_rsp_op_e'(i_l2_rsp_op),
        id: i_l2_rsp_id,
        state: line_state_e'(i_l2_rsp_state),
        error: i_l2_rsp_error,
        beat: i_l2_rsp_beat,
        data: i_l2_rsp_data
    };
    l2_snp = '{
        op: l2_snp_op_e'(i_l2_snp_op),
        id: i_l2_snp_id,
        line: i_l2_snp_line,
        colour: i_l2_snp_colour
    };
  end

  assign o_l2_dat_op = l2_dat.op;
  assign o_l2_dat_id = l2_dat.id;
  assign o_l2_dat_state = l2_dat.state;
  assign o_l2_dat_beat = l2_dat.beat;
  assign o_l2_dat_data = l2_dat.data;

endmodule
