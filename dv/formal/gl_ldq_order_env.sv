// Formal environment of gl_ldq_order. STQ positions name real slots, and the
// solver picks the cycle from which the exposed-load window runs. Slots from
// ENTRIES up are left free, so a reduced check also sees what they carry.
module gl_ldq_order_env
  import gl_pkg::*;
  import gl_ldq_pkg::*;
#(
    parameter int ENTRIES = LDQ_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,
    input st_search_t i_st_search,
    input line_left_t i_line_left,
    input logic i_line_leave_pending,
    input logic [LD_PIPES-1:0] i_ls2_live,
    input logic [LD_PIPES-1:0] i_ls2_st_wait,
    input dw_addr_t i_ls2_dw[LD_PIPES],
    input byte_mask_t i_ls2_mask[LD_PIPES],
    input stq_ptr_t i_ls2_stq_ptr[LD_PIPES],
    input ldq_idx_t i_ls3_idx[LD_PIPES],
    input ldq_idx_t i_head,
    input logic [LDQ_DEPTH-1:0] i_valid,
    input logic [LDQ_DEPTH-1:0] i_performed,
    input logic [LDQ_DEPTH-1:0] i_exec,
    input logic [LDQ_DEPTH-1:0] i_free,
    input dw_addr_t i_dw[LDQ_DEPTH],
    input byte_mask_t i_mask[LDQ_DEPTH],
    input stq_ptr_t i_stq_ptr[LDQ_DEPTH],
    input rob_id_t i_rob_id[LDQ_DEPTH],
    input logic i_exposed_pick
);

  logic line_prev_valid;
  line_addr_t line_prev_line;
  logic [LD_PIPES-1:0] ls2_stale;
  logic flush_req_valid;
  rob_id_t flush_req_rob_id;
  logic violation_valid;
  ldq_idx_t violation_ldq_idx;
  logic [STQ_IDX_WIDTH-1:0] violation_stq_idx;
  logic exposed_flush;

  gl_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  gl_ldq_order #(
      .ENTRIES(ENTRIES)
  ) u_order (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_st_search(i_st_search),
      .i_line_left(i_line_left),
      .i_line_leave_pending(i_line_leave_pending),
      .o_line_prev_valid(line_prev_valid),
      .o_line_prev_line(line_prev_line),
      .i_ls2_live(i_ls2_live),
      .i_ls2_st_wait(i_ls2_st_wait),
      .i_ls2_dw(i_ls2_dw),
      .i_ls2_mask(i_ls2_mask),
      .i_ls2_stq_ptr(i_ls2_stq_ptr),
      .o_ls2_stale(ls2_stale),
      .i_ls3_idx(i_ls3_idx),
      .i_head(i_head),
      .i_valid(i_valid),
      .i_performed(i_performed),
      .i_exec(i_exec),
      .i_free(i_free),
      .i_dw(i_dw),
      .i_mask(i_mask),
      .i_stq_ptr(i_stq_ptr),
      .i_rob_id(i_rob_id),
      .o_flush_req_valid(flush_req_valid),
      .o_flush_req_rob_id(flush_req_rob_id),
      .o_violation_valid(violation_valid),
      .o_violation_ldq_idx(violation_ldq_idx),
      .o_violation_stq_idx(violation_stq_idx),
      .o_exposed_flush(exposed_flush)
  );

  assign u_order.exposed_pick = i_exposed_pick;

  // STQ positions
  logic [LDQ_DEPTH-1:0] slot_real;
  logic [ LD_PIPES-1:0] ls2_slot_real;

  always_comb begin
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      slot_real[i] = (i_stq_ptr[i].idx < STQ_IDX_WIDTH'(STQ_DEPTH));
    end
    for (int p = 0; p < LD_PIPES; p++) begin
      ls2_slot_real[p] = (i_ls2_stq_ptr[p].idx < STQ_IDX_WIDTH'(STQ_DEPTH));
    end
  end

  always_comb begin
    f_search_slot : assume (i_st_search.stq_ptr.idx < STQ_IDX_WIDTH'(STQ_DEPTH));
    f_load_slots : assume (slot_real == '1);
    f_ls2_slots : assume (ls2_slot_real == '1);
  end

endmodule
