// Cover points of the test plan in the store-set predictor

module gl_mdp_cover #(
    parameter int DEC_LOADS = 2,
    parameter int STQ_DEPTH = 48,
    parameter int STQ_SLOTS = 48,
    parameter int SSID_WIDTH = 6,
    parameter int STQ_IDX_WIDTH = 6,
    parameter int LFST_ENTRIES = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_enable,
    input logic [DEC_LOADS-1:0] o_ld_block,
    input logic [DEC_LOADS-1:0] o_disp_ld_wait,
    input logic [STQ_IDX_WIDTH-1:0] o_disp_ld_wait_idx[DEC_LOADS],
    input logic i_st_addr_wake_valid,
    input logic [STQ_IDX_WIDTH-1:0] i_st_addr_wake_idx,
    input logic [LFST_ENTRIES-1:0] lfst_valid_r,
    input logic [LFST_ENTRIES-1:0] lfst_live,
    input logic [LFST_ENTRIES-1:0] lfst_valid_nxt,
    input logic i_violation_valid,
    input logic i_flush_valid,
    input logic train_accept,
    input logic [2:0] train_state_r,
    input logic train_store_valid_r,
    input logic train_load_valid_r,
    input logic [SSID_WIDTH-1:0] train_store_id,
    input logic [SSID_WIDTH-1:0] train_load_id,
    input logic disp_st_fire,
    input logic disp_st_pred_valid,
    input logic [STQ_IDX_WIDTH-1:0] i_disp_stq_idx,
    input logic [STQ_IDX_WIDTH-1:0] pred_idx_r[STQ_DEPTH],
    input logic [STQ_SLOTS-1:0] addressed_r,
    input logic [STQ_DEPTH-1:0] resolved_r,
    input logic [STQ_DEPTH-1:0] relink_r,
    input logic relink_write,
    input logic [DEC_LOADS:0] disp_relink_hit,
    input logic clear_now,
    input logic [DEC_LOADS:0] read_valid_r,
    input logic [DEC_LOADS:0] read_row_written_r
);

  // Training states of gl_mdp_pkg
  localparam logic [2:0] TRAIN_IDLE = 3'd0;
  localparam logic [2:0] TRAIN_WRITE_STORE = 3'd3;

  default clocking @(posedge i_clk);
  endclocking

  // Cleared since the last training
  logic cleared_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || train_accept) cleared_r <= 1'b0;
    else if (clear_now) cleared_r <= 1'b1;
  end

  logic train_write;
  assign train_write = train_state_r == TRAIN_WRITE_STORE;

  // A load that names the store whose address arrives in its dispatch cycle
  logic wait_in_address_cycle;
  always_comb begin
    wait_in_address_cycle = 1'b0;
    for (int l = 0; l < DEC_LOADS; l++) begin
      if (o_disp_ld_wait[l] && i_st_addr_wake_valid && o_disp_ld_wait_idx[l] == i_st_addr_wake_idx) begin
        wait_in_address_cycle = 1'b1;
      end
    end
  end

  // Stores dispatched behind a predecessor. The design drops the link once the predecessor
  // resolves, so we keep our own copy to see the predecessor's slot taken by a new store.
  logic [STQ_SLOTS-1:0] chained_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chained_r <= '0;
    else if (disp_st_fire) chained_r[i_disp_stq_idx] <= disp_st_pred_valid;
  end

  logic predecessor_slot_reused;
  always_comb begin
    predecessor_slot_reused = 1'b0;
    for (int s = 0; s < STQ_SLOTS; s++) begin
      if (disp_st_fire && chained_r[s] && !resolved_r[s] && !addressed_r[s] &&
          pred_idx_r[s] == i_disp_stq_idx) begin
        predecessor_slot_reused = 1'b1;
      end
    end
  end

  // Training
  c_train_new_set: cover property (disable iff (!i_rst_n) train_write && !train_store_valid_r && !train_load_valid_r);
  c_train_join_set: cover property (disable iff (!i_rst_n) train_write && (train_store_valid_r != train_load_valid_r));
  c_train_merge_sets: cover property (disable iff (!i_rst_n)
      train_write && train_store_valid_r && train_load_valid_r && train_store_id != train_load_id);
  c_violation_during_training: cover property (disable iff (!i_rst_n) i_violation_valid && train_state_r != TRAIN_IDLE);
  c_flush_during_training: cover property (disable iff (!i_rst_n) i_flush_valid && train_state_r != TRAIN_IDLE);
  c_train_after_clear: cover property (disable iff (!i_rst_n) train_accept && cleared_r);
  c_periodic_clear: cover property (disable iff (!i_rst_n) clear_now);
  c_lookup_meets_training_write: cover property (disable iff (!i_rst_n) (read_valid_r & read_row_written_r) != '0);

  // Dispatch and chains
  c_load_waits_for_store: cover property (disable iff (!i_rst_n) o_disp_ld_wait != '0);
  c_prediction_gate: cover property (disable iff (!i_rst_n) o_ld_block != '0);
  c_store_chains: cover property (disable iff (!i_rst_n) disp_st_fire && disp_st_pred_valid);
  c_store_chains_disabled: cover property (disable iff (!i_rst_n) disp_st_fire && disp_st_pred_valid && !i_enable);
  c_load_waits_in_address_cycle: cover property (disable iff (!i_rst_n) wait_in_address_cycle);
  c_lfst_cleared_by_address: cover property (disable iff (!i_rst_n) (lfst_valid_r & ~lfst_live) != '0);
  c_lfst_cleared_by_flush: cover property (disable iff (!i_rst_n) i_flush_valid && (lfst_live & ~lfst_valid_nxt) != '0);
  c_predecessor_slot_reused: cover property (disable iff (!i_rst_n) predecessor_slot_reused);

  // Rewind after a flush
  c_rewind: cover property (disable iff (!i_rst_n) relink_write);
  c_rewind_two_sets: cover property (disable iff (!i_rst_n) $countones(relink_r) >= 2);
  c_dispatch_before_rewind: cover property (disable iff (!i_rst_n) disp_relink_hit != '0);

endmodule

bind gl_mdp gl_mdp_cover #(
    .DEC_LOADS(DEC_LOADS),
    .STQ_DEPTH(STQ_DEPTH),
    .STQ_SLOTS(STQ_SLOTS),
    .SSID_WIDTH(SSID_WIDTH),
    .STQ_IDX_WIDTH(STQ_IDX_WIDTH),
    .LFST_ENTRIES(LFST_ENTRIES)
) u_cover (
    .*
);
