// Store-set predictor types and the PC hash
package gl_mdp_pkg;
  import gl_pkg::*;

  localparam int SSIT_INDEX_WIDTH = $clog2(SSIT_ENTRIES);

  // Ids sit eight to a regfile row, so that 1,024 ids fill 128 rows
  localparam int SSIT_ROW_IDS = 8;
  localparam int SSIT_COLUMN_WIDTH = $clog2(SSIT_ROW_IDS);
  localparam int SSIT_ROWS = SSIT_ENTRIES / SSIT_ROW_IDS;
  localparam int SSIT_ROW_ADDR_WIDTH = SSIT_INDEX_WIDTH - SSIT_COLUMN_WIDTH;
  localparam int SSIT_ROW_WIDTH = SSIT_ROW_IDS * SSID_WIDTH;

  // Two load lanes and one store lane at decode, plus a copy for training
  localparam int LOOKUP_LANES = DEC_LOADS + 1;
  localparam int STORE_LANE = DEC_LOADS;
  localparam int SSIT_COPIES = LOOKUP_LANES + 1;
  localparam int TRAIN_COPY = LOOKUP_LANES;

  localparam int DEC_TAGS = 1 << DEC_TAG_WIDTH;

  typedef logic [SSIT_INDEX_WIDTH-1:0] ssit_index_t;
  typedef logic [SSIT_ROW_ADDR_WIDTH-1:0] ssit_row_addr_t;
  typedef logic [SSIT_COLUMN_WIDTH-1:0] ssit_column_t;
  typedef logic [SSIT_ROW_WIDTH-1:0] ssit_row_t;
  typedef logic [SSID_WIDTH-1:0] ssid_t;

  // SSIT entry as read at decode, kept under the decode tag until dispatch
  typedef struct packed {
    logic  valid;
    ssid_t ssid;
  } store_set_t;

  // Set-resolved state of the STQ slots, as the LDQ sees it: the registered
  // flags, and an address arriving this cycle for a store with nothing older to
  // wait for
  typedef struct packed {
    logic [STQ_DEPTH-1:0] resolved;
    logic wake_valid;
    logic [STQ_IDX_WIDTH-1:0] wake_idx;
  } set_resolve_t;

  typedef enum logic [2:0] {
    TRAIN_IDLE = 3'd0,
    TRAIN_READ_STORE = 3'd1,
    TRAIN_READ_LOAD = 3'd2,
    TRAIN_WRITE_STORE = 3'd3,
    TRAIN_WRITE_LOAD = 3'd4
  } train_state_e;

  // Each helper below reads only some bits of its argument
  /* verilator lint_off UNUSEDSIGNAL */

  // Two 10-bit fields of the PC above the halfword offset, folded together
  function automatic ssit_index_t ssit_index(input vaddr_t pc);
    return pc[SSIT_INDEX_WIDTH:1] ^ pc[2*SSIT_INDEX_WIDTH:SSIT_INDEX_WIDTH+1];
  endfunction

  function automatic ssit_row_addr_t ssit_row(input ssit_index_t index);
    return index[SSIT_INDEX_WIDTH-1:SSIT_COLUMN_WIDTH];
  endfunction

  function automatic ssit_column_t ssit_column(input ssit_index_t index);
    return index[SSIT_COLUMN_WIDTH-1:0];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic set_resolved(input set_resolve_t state,
                                        input logic [STQ_IDX_WIDTH-1:0] slot);
    return state.resolved[slot] || (state.wake_valid && (state.wake_idx == slot));
  endfunction

  function automatic logic squashed_by(input logic flush_valid, input rob_id_t flush_rob_id,
                                       input logic flush_inclusive, input rob_id_t rob_head,
                                       input rob_id_t rob_id);
    return flush_valid && (rob_older(flush_rob_id, rob_id, rob_head) ||
                           (flush_inclusive && (rob_id == flush_rob_id)));
  endfunction

  function automatic ssid_t row_id(input ssit_row_t row, input ssit_column_t column);
    return row[column*SSID_WIDTH+:SSID_WIDTH];
  endfunction

  function automatic ssit_row_t row_with_id(input ssit_row_t row, input ssit_column_t column,
                                            input ssid_t ssid);
    ssit_row_t result;
    result = row;
    result[column*SSID_WIDTH+:SSID_WIDTH] = ssid;
    return result;
  endfunction

endpackage
