// Cover points of the test plan in the store queue and its forwarding

module gl_stq_cover #(
    parameter int STQ_DEPTH = 48
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic data_accept,
    input logic data_placed,
    input logic place_old_data,
    input logic o_st_replay_valid,
    input logic i_st_replay_ready,
    input logic [STQ_DEPTH-1:0] valid_r,
    input logic cmpl_sel_valid_r,
    input logic [STQ_DEPTH-1:0] cmpl_sel_r,
    input logic [STQ_DEPTH-1:0] atomic_vec,
    input logic [STQ_DEPTH-1:0] exc_r,
    input logic [4:0] cause_r[STQ_DEPTH]
);

  localparam logic [4:0] CAUSE_LD_ACCESS = 5'd5;
  localparam logic [4:0] CAUSE_ST_ACCESS = 5'd7;

  default clocking @(posedge i_clk);
  endclocking

  // An atomic leaves the STQ's completion port only with an exception
  logic atomic_access_fault;
  always_comb begin
    atomic_access_fault = 1'b0;
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      if (cmpl_sel_valid_r && cmpl_sel_r[entry] && atomic_vec[entry] && exc_r[entry] &&
          (cause_r[entry] == CAUSE_LD_ACCESS || cause_r[entry] == CAUSE_ST_ACCESS)) begin
        atomic_access_fault = 1'b1;
      end
    end
  end

  c_store_data_before_address: cover property (disable iff (!i_rst_n) data_accept && !data_placed);
  c_store_data_after_address: cover property (disable iff (!i_rst_n) data_accept && data_placed);
  c_store_address_after_data: cover property (disable iff (!i_rst_n) place_old_data);
  c_store_replay: cover property (disable iff (!i_rst_n) o_st_replay_valid && i_st_replay_ready);
  c_store_queue_full: cover property (disable iff (!i_rst_n) valid_r == '1);
  c_atomic_access_fault: cover property (disable iff (!i_rst_n) atomic_access_fault);

endmodule

// Forwarding, one instance per load pipe
module gl_stq_fwd_cover #(
    parameter int STQ_DEPTH = 48,
    parameter int DW_BYTES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_ls2_valid,
    input logic [DW_BYTES-1:0] load_mask_r,
    input logic [DW_BYTES-1:0] ls2_fwd_mask,
    input logic [STQ_DEPTH-1:0] ls2_pick[DW_BYTES],
    input logic data_pending
);

  default clocking @(posedge i_clk);
  endclocking

  logic several_stores;
  always_comb begin
    several_stores = 1'b0;
    for (int b = 0; b < DW_BYTES; b++) begin
      for (int c = 0; c < DW_BYTES; c++) begin
        if (ls2_pick[b] != '0 && ls2_pick[c] != '0 && ls2_pick[b] != ls2_pick[c]) several_stores = 1'b1;
      end
    end
  end

  c_forward_several_stores: cover property (disable iff (!i_rst_n) i_ls2_valid && several_stores);
  c_forward_partial: cover property (disable iff (!i_rst_n)
      i_ls2_valid && ls2_fwd_mask != '0 && ls2_fwd_mask != load_mask_r);
  c_forward_whole: cover property (disable iff (!i_rst_n) i_ls2_valid && ls2_fwd_mask != '0 && ls2_fwd_mask == load_mask_r);
  c_load_waits_store_data: cover property (disable iff (!i_rst_n) data_pending);

endmodule

bind gl_stq gl_stq_cover #(.STQ_DEPTH(STQ_DEPTH)) u_cover (.*);

bind gl_stq_fwd gl_stq_fwd_cover #(
    .STQ_DEPTH(STQ_DEPTH),
    .DW_BYTES(DW_BYTES)
) u_cover (
    .*,
    .data_pending(o_ls3_fwd.data_pending)
);
