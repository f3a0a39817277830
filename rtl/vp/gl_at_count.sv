// We count the older instances of each decode lookup's load that are still in flight. The
// lookup's PC key is compared with every LDQ entry, window slot and queued update, and in lane 1
// also with lane 0, and an adder tree sums the matches.
module gl_at_count
  import gl_pkg::*;
  import gl_at_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [DEC_LOADS-1:0] i_lookup_valid,
    input pc_key_t i_lookup_key[DEC_LOADS],

    input logic [LDQ_DEPTH-1:0] i_ldq_valid,
    input pc_key_t i_ldq_key[LDQ_DEPTH],
    input logic [LDQ_DEPTH-1:0] i_ldq_hold,
    input logic [WINDOW_DEPTH-1:0] i_window_valid,
    input pc_key_t i_window_key[WINDOW_DEPTH],
    input logic [UPDATE_QUEUE_DEPTH-1:0] i_update_valid,
    input pc_key_t i_update_key[UPDATE_QUEUE_DEPTH],
    input logic [UPDATE_QUEUE_DEPTH-1:0] i_update_hold,

    output at_count_t o_count[DEC_LOADS],
    output logic [DEC_LOADS-1:0] o_hold
);

  // Match vector: LDQ entries, window slots, queued updates, then the older lanes
  localparam int WINDOW_BASE = LDQ_DEPTH;
  localparam int UPDATE_BASE = LDQ_DEPTH + WINDOW_DEPTH;
  localparam int OLDER_LANE = IN_FLIGHT_SOURCES;
  localparam int SOURCES = OLDER_LANE + 1;
  localparam int TREE_LEAVES = 1 << $clog2(SOURCES);
  localparam int TREE_LEVELS = $clog2(TREE_LEAVES);

  logic [SOURCES-1:0] match[DEC_LOADS];

  // Key compares
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      match[lane] = '0;
      for (int i = 0; i < LDQ_DEPTH; i++) begin
        match[lane][i] = i_ldq_valid[i] && (i_ldq_key[i] == i_lookup_key[lane]);
      end
      for (int i = 0; i < WINDOW_DEPTH; i++) begin
        match[lane][WINDOW_BASE+i] = i_window_valid[i] && (i_window_key[i] == i_lookup_key[lane]);
      end
      for (int i = 0; i < UPDATE_QUEUE_DEPTH; i++) begin
        match[lane][UPDATE_BASE+i] = i_update_valid[i] && (i_update_key[i] == i_lookup_key[lane]);
      end
    end
    for (int lane = 1; lane < DEC_LOADS; lane++) begin
      for (int older = 0; older < lane; older++) begin
        match[lane][OLDER_LANE] = match[lane][OLDER_LANE] ||
            (i_lookup_valid[older] && (i_lookup_key[older] == i_lookup_key[lane]));
      end
    end
  end

  // Hold by a flagged older instance
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      o_hold[lane] = 1'b0;
      for (int i = 0; i < LDQ_DEPTH; i++) begin
        o_hold[lane] = o_hold[lane] || (match[lane][i] && i_ldq_hold[i]);
      end
      for (int i = 0; i < UPDATE_QUEUE_DEPTH; i++) begin
        o_hold[lane] = o_hold[lane] || (match[lane][UPDATE_BASE+i] && i_update_hold[i]);
      end
    end
  end

  // Adder tree
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      at_count_t sum[TREE_LEAVES];
      for (int i = 0; i < TREE_LEAVES; i++) begin
        sum[i] = (i < SOURCES) ? at_count_t'(match[lane][i]) : '0;
      end
      for (int level = 0; level < TREE_LEVELS; level++) begin
        for (int i = 0; i < (TREE_LEAVES >> (level + 1)); i++) begin
          sum[i] = sum[2*i] + sum[2*i+1];
        end
      end
      o_count[lane] = sum[0];
    end
  end

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_checks
    a_count_matches_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lookup_valid[lane] |-> (o_count[lane] == at_count_t'($countones(
        match[lane]
    ))));
  end
`endif

endmodule
