// Cover points of the test plan in the address table and its update pipe

module gl_at_cover #(
    parameter int DEC_LOADS = 2,
    parameter int COUNT_WIDTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [DEC_LOADS-1:0] i_dec_valid,
    input logic [COUNT_WIDTH-1:0] p0_count[DEC_LOADS],
    input logic i_flush_valid,
    input logic [DEC_LOADS-1:0] p2_store_match,
    input logic [DEC_LOADS-1:0] p2_vt_hit,
    input logic [DEC_LOADS-1:0] i_mdp_block,
    input logic [DEC_LOADS-1:0] o_pred_valid,
    input logic [DEC_LOADS-1:0] o_pf_cand_valid,
    input logic [DEC_LOADS-1:0] p1_valid_r,
    input logic [DEC_LOADS-1:0] p1_granted_r,
    input logic [DEC_LOADS-1:0] p1_bypass_r,
    input logic sweep_r,
    input logic training_written
);

  default clocking @(posedge i_clk);
  endclocking

  // A lookup that counted two or more instances of its load in flight, in the last 16 cycles
  logic several_lookup;
  logic [4:0] several_age_r;
  always_comb begin
    several_lookup = 1'b0;
    for (int l = 0; l < DEC_LOADS; l++) begin
      if (i_dec_valid[l] && p0_count[l] >= COUNT_WIDTH'(2)) several_lookup = 1'b1;
    end
  end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) several_age_r <= '0;
    else if (several_lookup) several_age_r <= 5'd16;
    else if (several_age_r != '0) several_age_r <= several_age_r - 1'b1;
  end

  c_several_instances: cover property (disable iff (!i_rst_n) several_lookup);
  c_flush_with_instances: cover property (disable iff (!i_rst_n) i_flush_valid && several_age_r != '0);
  c_prediction_made: cover property (disable iff (!i_rst_n) o_pred_valid != '0);
  c_prediction_withheld_store: cover property (disable iff (!i_rst_n) (p2_vt_hit & p2_store_match) != '0);
  c_prediction_withheld_store_set: cover property (disable iff (!i_rst_n) (p2_vt_hit & i_mdp_block) != '0);
  c_prefetch_candidate: cover property (disable iff (!i_rst_n) o_pf_cand_valid != '0);
  c_training_in_sweep: cover property (disable iff (!i_rst_n) sweep_r && training_written);
  c_lookup_takes_written_entry: cover property (disable iff (!i_rst_n) (p1_valid_r & p1_granted_r & p1_bypass_r) != '0);

endmodule

// Training: the update queue and its write-through buffer
module gl_at_update_cover #(
    parameter int LANES = 2,
    parameter int WTB_DEPTH = 4,
    parameter int INDEX_WIDTH = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [LANES-1:0] pop,
    input logic [LANES-1:0] need_read,
    input logic same_index,
    input logic urgent,
    input logic [INDEX_WIDTH-1:0] head_index[LANES],
    input logic [WTB_DEPTH-1:0] wtb_valid_r,
    input logic [WTB_DEPTH-1:0] wtb_keep,
    input logic [INDEX_WIDTH-1:0] wtb_index_r[WTB_DEPTH]
);

  default clocking @(posedge i_clk);
  endclocking

  logic pushed_out;
  always_comb begin
    pushed_out = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int i = 0; i < WTB_DEPTH; i++) begin
        if (pop[lane] && need_read[lane] && wtb_valid_r[i] && !wtb_keep[i] && wtb_index_r[i] == head_index[lane]) begin
          pushed_out = 1'b1;
        end
      end
    end
  end

  c_update_pair: cover property (disable iff (!i_rst_n) pop == '1 && !same_index);
  c_update_chain: cover property (disable iff (!i_rst_n) pop == '1 && same_index);
  c_update_entry_pushed_out: cover property (disable iff (!i_rst_n) pushed_out);
  c_update_urgent: cover property (disable iff (!i_rst_n) urgent);

endmodule

bind gl_at gl_at_cover #(
    .DEC_LOADS(DEC_LOADS),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_cover (
    .*,
    .training_written(update_we != '0)
);

bind gl_at_update gl_at_update_cover #(
    .LANES(UPDATE_LANES),
    .WTB_DEPTH(WTB_DEPTH),
    .INDEX_WIDTH(AT_INDEX_WIDTH)
) u_cover (
    .*,
    .head_index('{head[0].index, head[1].index})
);
