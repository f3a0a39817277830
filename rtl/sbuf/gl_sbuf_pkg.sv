// Line vectors, drain states and pickers of the store buffer
package gl_sbuf_pkg;

  import gl_pkg::*;

  typedef logic [SBUF_LINES-1:0] sbuf_vec_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [LINE_DWS-1:0] dw_vec_t;

  // Where a line stands on its way into the cache
  typedef enum logic [2:0] {
    DRAIN_IDLE = 3'd0,
    DRAIN_LOOKUP = 3'd1,
    DRAIN_OWN = 3'd2,
    DRAIN_WAIT = 3'd3,
    DRAIN_READY = 3'd4
  } drain_state_e;

  // Oldest line among the requesters, from the age matrix (older[i][j] is set
  // when line i was allocated before line j)
  function automatic sbuf_vec_t sbuf_oldest(input sbuf_vec_t req,
                                            input sbuf_vec_t older[SBUF_LINES]);
    sbuf_vec_t pick;
    sbuf_vec_t older_than_me;
    for (int line = 0; line < SBUF_LINES; line++) begin
      for (int other = 0; other < SBUF_LINES; other++) begin
        older_than_me[other] = older[other][line];
      end
      pick[line] = req[line] && ((req & older_than_me) == '0);
    end
    return pick;
  endfunction

  function automatic sbuf_vec_t sbuf_lowest(input sbuf_vec_t vec);
    sbuf_vec_t below;
    below = vec << 1;
    for (int step = 1; step < SBUF_LINES; step = step * 2) begin
      below = below | (below << step);
    end
    return vec & ~below;
  endfunction

  function automatic sbuf_id_t sbuf_encode(input sbuf_vec_t onehot);
    sbuf_id_t  idx;
    sbuf_id_t  line_idx;
    sbuf_vec_t column;
    for (int bit_pos = 0; bit_pos < SBUF_ID_WIDTH; bit_pos++) begin
      for (int line = 0; line < SBUF_LINES; line++) begin
        line_idx = SBUF_ID_WIDTH'(line);
        column[line] = onehot[line] & line_idx[bit_pos];
      end
      idx[bit_pos] = |column;
    end
    return idx;
  endfunction

  function automatic dw_vec_t dw_lowest(input dw_vec_t vec);
    return vec & ~(vec - 1'b1);
  endfunction

  function automatic dc_bank_t dw_encode(input dw_vec_t onehot);
    dc_bank_t idx;
    dc_bank_t dw_idx;
    dw_vec_t  column;
    for (int bit_pos = 0; bit_pos < DC_BANK_WIDTH; bit_pos++) begin
      for (int dw = 0; dw < LINE_DWS; dw++) begin
        dw_idx = DC_BANK_WIDTH'(dw);
        column[dw] = onehot[dw] & dw_idx[bit_pos];
      end
      idx[bit_pos] = |column;
    end
    return idx;
  endfunction

  // LDQ head entry, as seen by the accesses that run at the ROB head. Waiting
  // means an atomic that has not run yet or an I/O load parked for the head.
  typedef struct packed {
    logic waiting;
    logic [LDQ_IDX_WIDTH-1:0] idx;
    rob_id_t rob_id;
    logic has_dest;
    ptag_t ptag;
    mem_size_e size;
    logic is_signed;
    atomic_kind_e atomic;
    vaddr_t va;
    dw_addr_t dw;
  } head_ld_t;

  // STQ head entry. Ready means address known without exception, and data
  // known unless the entry is an LR. The effective address is kept for an
  // atomic only.
  typedef struct packed {
    logic ready;
    rob_id_t rob_id;
    paddr_t pa;
    xlen_t va;
    colour_t colour;
    mem_size_e size;
    amo_op_e amo_op;
    xlen_t data;
  } head_st_t;

  // I/O store waiting for its WriteNC
  typedef struct packed {
    paddr_t pa;
    mem_size_e size;
    byte_mask_t mask;
    xlen_t data;
  } io_store_t;

  // Load value of a doubleword: bytes from offset on, sized and extended
  function automatic xlen_t dw_extract(input xlen_t dw, input logic [DW_OFFSET_WIDTH-1:0] offset,
                                       input mem_size_e size, input logic is_signed);
    xlen_t shifted;
    xlen_t value;
    shifted = dw >> ({3'd0, offset} << 3);
    value   = shifted;
    case (size)
      SIZE_B:  value = {{(XLEN - 8) {is_signed && shifted[7]}}, shifted[7:0]};
      SIZE_H:  value = {{(XLEN - 16) {is_signed && shifted[15]}}, shifted[15:0]};
      SIZE_W:  value = {{(XLEN - 32) {is_signed && shifted[31]}}, shifted[31:0]};
      default: value = shifted;
    endcase
    return value;
  endfunction

endpackage
