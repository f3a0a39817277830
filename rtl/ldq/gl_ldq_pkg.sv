// Load queue local types and helpers
package gl_ldq_pkg;
  import gl_pkg::*;

  localparam int WAIT_ID_WIDTH = (STQ_IDX_WIDTH > MSHR_ID_WIDTH) ? STQ_IDX_WIDTH : MSHR_ID_WIDTH;

  // Entries parked per cycle: LS3 and LS4 of each pipe
  localparam int PARK_PORTS = 2 * LD_PIPES;

  typedef logic [LDQ_IDX_WIDTH-1:0] ldq_idx_t;
  typedef logic [WAIT_ID_WIDTH-1:0] wait_id_t;

  typedef enum logic [1:0] {
    ENTRY_ISSUE  = 2'd0,
    ENTRY_PIPE   = 2'd1,
    ENTRY_PARKED = 2'd2,
    ENTRY_DONE   = 2'd3
  } entry_state_e;

  // Entry fields read in LS2 for the LS3 stage
  typedef struct packed {
    rob_id_t rob_id;
    logic has_dest;
    ptag_t ptag;
    mem_size_e size;
    logic is_signed;
    atomic_kind_e atomic;
    logic pred_used;
    xlen_t pred_value;
  } ldq_info_t;

  // Load pipe op in LS1 and LS2
  typedef struct packed {
    logic valid;
    logic killed;
    logic woke;
    logic fault;
    ldq_idx_t idx;
    stq_ptr_t stq_ptr;
  } ldq_op_t;

  typedef struct packed {
    logic found;
    ldq_idx_t idx;
  } ldq_pick_t;

  // Lowest requesting slot, as a tree of log2(depth) levels
  function automatic ldq_pick_t first_set(input logic [LDQ_DEPTH-1:0] req);
    logic [LDQ_DEPTH-1:0] found;
    ldq_idx_t idx[LDQ_DEPTH];
    found = req;
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      idx[i] = ldq_idx_t'(i);
    end
    for (int span = 1; span < LDQ_DEPTH; span = span * 2) begin
      for (int i = 0; i < LDQ_DEPTH; i = i + 2 * span) begin
        if (!found[i]) begin
          idx[i] = idx[i+span];
        end
        found[i] = found[i] || found[i+span];
      end
    end
    return '{found: found[0], idx: idx[0]};
  endfunction

  // Oldest requesting slot, counting from the head slot with wrap
  function automatic ldq_pick_t pick_oldest(input logic [LDQ_DEPTH-1:0] req, input ldq_idx_t head);
    logic [LDQ_DEPTH-1:0] upper;
    ldq_pick_t upper_pick;
    ldq_pick_t any_pick;
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      upper[i] = req[i] && (ldq_idx_t'(i) >= head);
    end
    upper_pick = first_set(upper);
    any_pick   = first_set(req);
    return upper_pick.found ? upper_pick : any_pick;
  endfunction

  // A flush squashes ROB ids younger than the flush point, and the point itself when inclusive
  function automatic logic flush_hits(input logic valid, input rob_id_t flush_rob_id,
                                      input logic inclusive, input rob_id_t head,
                                      input rob_id_t rob_id);
    return valid &&
        (rob_older(flush_rob_id, rob_id, head) || (inclusive && (rob_id == flush_rob_id)));
  endfunction

  // Slots below a reduced size, which hold entries
  function automatic logic [LDQ_DEPTH-1:0] held_entries(input int entries);
    logic [LDQ_DEPTH-1:0] held;
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      held[i] = i < entries;
    end
    return held;
  endfunction

  // The two oldest requesting slots as one-hot vectors. Each slot counts the
  // requests ahead of it from the head, saturated at two, with a prefix tree,
  // so that both picks are made in parallel rather than one after the other.
  typedef struct packed {
    logic [LDQ_DEPTH-1:0] first;
    logic [LDQ_DEPTH-1:0] second;
  } ldq_pick_two_t;

  typedef logic [1:0] count_sat_t;

  localparam count_sat_t COUNT_NONE = 2'd0;
  localparam count_sat_t COUNT_ONE = 2'd1;

  function automatic count_sat_t add_sat(input count_sat_t a, input count_sat_t b);
    logic two;
    two = a[1] || b[1] || (a[0] && b[0]);
    return {two, !two && (a[0] || b[0])};
  endfunction

  // Requests at or below each slot, saturated at two
  function automatic count_sat_t [LDQ_DEPTH-1:0] count_upto(input logic [LDQ_DEPTH-1:0] req);
    count_sat_t [LDQ_DEPTH-1:0] count;
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      count[i] = req[i] ? COUNT_ONE : COUNT_NONE;
    end
    for (int span = 1; span < LDQ_DEPTH; span = span * 2) begin
      for (int i = LDQ_DEPTH - 1; i >= span; i--) begin
        count[i] = add_sat(count[i], count[i-span]);
      end
    end
    return count;
  endfunction

  function automatic ldq_pick_two_t pick_two_oldest(input logic [LDQ_DEPTH-1:0] req,
                                                    input ldq_idx_t head);
    logic [LDQ_DEPTH-1:0] at_or_after_head;
    count_sat_t [LDQ_DEPTH-1:0] upper_count;
    count_sat_t [LDQ_DEPTH-1:0] all_count;
    count_sat_t ahead;
    ldq_pick_two_t pick;
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      at_or_after_head[i] = ldq_idx_t'(i) >= head;
    end
    upper_count = count_upto(req & at_or_after_head);
    all_count   = count_upto(req);
    for (int i = 0; i < LDQ_DEPTH; i++) begin
      if (at_or_after_head[i]) begin
        ahead = (i == 0) ? COUNT_NONE : upper_count[i-1];
      end else begin
        ahead = add_sat(upper_count[LDQ_DEPTH-1], (i == 0) ? COUNT_NONE : all_count[i-1]);
      end
      pick.first[i]  = req[i] && (ahead == COUNT_NONE);
      pick.second[i] = req[i] && (ahead == COUNT_ONE);
    end
    return pick;
  endfunction

  // Index of a one-hot vector, one OR tree per index bit
  function automatic ldq_idx_t onehot_idx(input logic [LDQ_DEPTH-1:0] onehot);
    ldq_idx_t idx;
    for (int b = 0; b < LDQ_IDX_WIDTH; b++) begin
      logic [LDQ_DEPTH-1:0] with_bit;
      for (int i = 0; i < LDQ_DEPTH; i++) begin
        with_bit[i] = onehot[i] && ((i >> b) & 1) == 1;
      end
      idx[b] = |with_bit;
    end
    return idx;
  endfunction

endpackage
