// LS4 of both load pipes, where a miss parks with the allocator's outcome
module gl_ldq_ls4
  import gl_pkg::*;
  import gl_ldq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Misses leaving LS3
    input logic [LD_PIPES-1:0] i_ls3_miss_live,
    input ldq_idx_t i_ls3_idx[LD_PIPES],

    // Allocator outcome and squash in LS4
    input logic [LD_PIPES-1:0] i_miss_rsp_valid,
    input miss_rsp_t i_miss_rsp[LD_PIPES],
    input logic [LDQ_DEPTH-1:0] i_squash,

    // Entry update
    output logic [LD_PIPES-1:0] o_park,
    output ldq_idx_t o_park_idx[LD_PIPES],
    output wait_reason_e o_park_reason[LD_PIPES],
    output wait_id_t o_park_id[LD_PIPES]
);

  logic [LD_PIPES-1:0] valid_r;
  ldq_idx_t idx_r[LD_PIPES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= i_ls3_miss_live;
    end
  end

  always_ff @(posedge i_clk) begin
    idx_r <= i_ls3_idx;
  end

  // A load squashed since LS3 is dropped, because its slot may already hold a
  // new load. An MSHR that it allocated still fills, like a prefetch.
  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      o_park[p] = valid_r[p] && !i_squash[idx_r[p]];
      o_park_idx[p] = idx_r[p];
      o_park_id[p] = wait_id_t'(i_miss_rsp[p].mshr_id);
      case (i_miss_rsp[p].result)
        MISS_ALLOC, MISS_MERGE: o_park_reason[p] = WAIT_FILL;
        MISS_LINE_BUSY: o_park_reason[p] = WAIT_LINE_BUSY;
        MISS_FULL: o_park_reason[p] = WAIT_MSHR_FULL;
        default: begin
          o_park_reason[p] = WAIT_REPLAY;
          o_park_id[p] = '0;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_pipe_checks
    a_outcome_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[p] |-> i_miss_rsp_valid[p] && (i_miss_rsp[p].result != MISS_NONE));
  end
`endif

endmodule
