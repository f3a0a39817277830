// Entry vectors and pickers of the store queue
package gl_stq_pkg;

  import gl_pkg::*;

  typedef logic [STQ_DEPTH-1:0] stq_vec_t;
  typedef logic [PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH] page_dw_t;

  // The prefix ORs are written as doubling steps so that they stay log-deep
  // even where synthesis does not restructure a linear chain.
  function automatic stq_vec_t stq_lowest(input stq_vec_t vec);
    stq_vec_t below;
    below = vec << 1;
    for (int step = 1; step < STQ_DEPTH; step = step * 2) begin
      below = below | (below << step);
    end
    return vec & ~below;
  endfunction

  function automatic stq_vec_t stq_highest(input stq_vec_t vec);
    stq_vec_t above;
    above = vec >> 1;
    for (int step = 1; step < STQ_DEPTH; step = step * 2) begin
      above = above | (above >> step);
    end
    return vec & ~above;
  endfunction

  function automatic logic [STQ_IDX_WIDTH-1:0] stq_encode(input stq_vec_t onehot);
    logic [STQ_IDX_WIDTH-1:0] idx;
    logic [STQ_IDX_WIDTH-1:0] entry_idx;
    stq_vec_t column;
    for (int bit_pos = 0; bit_pos < STQ_IDX_WIDTH; bit_pos++) begin
      for (int entry = 0; entry < STQ_DEPTH; entry++) begin
        entry_idx = STQ_IDX_WIDTH'(entry);
        column[entry] = onehot[entry] & entry_idx[bit_pos];
      end
      idx[bit_pos] = |column;
    end
    return idx;
  endfunction

  // One-hot read of up to 64 bits per entry, as a reduction per bit
  function automatic logic [XLEN-1:0] stq_select(input stq_vec_t onehot,
                                                 input logic [XLEN-1:0] field[STQ_DEPTH]);
    logic [XLEN-1:0] result;
    stq_vec_t column;
    for (int bit_pos = 0; bit_pos < XLEN; bit_pos++) begin
      for (int entry = 0; entry < STQ_DEPTH; entry++) begin
        column[entry] = field[entry][bit_pos];
      end
      result[bit_pos] = |(onehot & column);
    end
    return result;
  endfunction

  function automatic stq_vec_t stq_decode(input logic [STQ_IDX_WIDTH-1:0] idx);
    stq_vec_t onehot;
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      onehot[entry] = (idx == STQ_IDX_WIDTH'(entry));
    end
    return onehot;
  endfunction

  // Slots at or above idx
  function automatic stq_vec_t stq_at_or_above(input logic [STQ_IDX_WIDTH-1:0] idx);
    stq_vec_t mask;
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      mask[entry] = (STQ_IDX_WIDTH'(entry) >= idx);
    end
    return mask;
  endfunction

  // Slots from head up to, not including, ptr
  function automatic stq_vec_t stq_range(input stq_ptr_t head, input stq_ptr_t ptr);
    stq_vec_t from_head;
    stq_vec_t below_ptr;
    from_head = stq_at_or_above(head.idx);
    below_ptr = ~stq_at_or_above(ptr.idx);
    return (head.wrap == ptr.wrap) ? (from_head & below_ptr) : (from_head | below_ptr);
  endfunction

endpackage
