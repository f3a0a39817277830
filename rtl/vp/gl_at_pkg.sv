// Address table types, PC hashing and training rules
package gl_at_pkg;
  import gl_pkg::*;

  // Not every build uses every constant
  /* verilator lint_off UNUSEDPARAM */

  // Geometry
  localparam int AT_BANK_WIDTH = $clog2(AT_BANKS);
  localparam int AT_ROWS = AT_ENTRIES / AT_BANKS;
  localparam int AT_ROW_WIDTH = $clog2(AT_ROWS);
  localparam int AT_INDEX_WIDTH = AT_BANK_WIDTH + AT_ROW_WIDTH;
  localparam int AT_TAG_WIDTH = 16;

  // In-flight key, index and low tag bits
  localparam int KEY_TAG_BITS = 3;
  localparam int PC_KEY_WIDTH = AT_INDEX_WIDTH + KEY_TAG_BITS;

  // Window, one slot per decode tag
  localparam int WINDOW_DEPTH = 1 << DEC_TAG_WIDTH;

  // Update queue and write-through buffer
  localparam int TRAIN_LANES = LD_PIPES;
  localparam int UPDATE_QUEUE_DEPTH = 8;
  localparam int UPDATE_QUEUE_PTR_WIDTH = $clog2(UPDATE_QUEUE_DEPTH);
  localparam int UPDATE_WATERMARK = 4;
  localparam int UPDATE_LANES = 2;
  localparam int WTB_DEPTH = 2;

  // Count of older instances, up to every source and lane 0
  // The write stage is left out, because a lookup in the cycle of its write takes the written
  // entry.
  localparam int IN_FLIGHT_SOURCES = LDQ_DEPTH + WINDOW_DEPTH + UPDATE_QUEUE_DEPTH;
  localparam int COUNT_MAX = IN_FLIGHT_SOURCES + 1;
  localparam int COUNT_WIDTH = $clog2(COUNT_MAX + 1);

  // VT writers, store buffer and atomics
  localparam int VT_WRITERS = 2;

  // Predicted-address check bits
  localparam int PRED_CHECK_WIDTH = 8;

  // Training limits
  localparam logic [CONF_WIDTH-1:0] CONF_MAX = '1;
  localparam logic [PF_DIST_WIDTH-1:0] DIST_MIN = PF_DIST_WIDTH'(1);
  localparam logic [PF_DIST_WIDTH-1:0] DIST_MAX = '1;

  typedef logic [AT_BANK_WIDTH-1:0] at_bank_t;
  typedef logic [AT_ROW_WIDTH-1:0] at_row_t;
  typedef logic [AT_INDEX_WIDTH-1:0] at_index_t;
  typedef logic [AT_TAG_WIDTH-1:0] at_tag_t;
  typedef logic [PC_KEY_WIDTH-1:0] pc_key_t;
  typedef logic [COUNT_WIDTH-1:0] at_count_t;
  typedef logic [STRIDE_WIDTH-1:0] stride_t;
  typedef logic [CONF_WIDTH-1:0] conf_t;
  typedef logic [PF_DIST_WIDTH-1:0] dist_t;
  typedef logic [PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH] page_dw_t;
  typedef logic [$clog2(WTB_DEPTH)-1:0] wtb_slot_t;

  // AT row in the macros
  typedef struct packed {
    logic    valid;
    at_tag_t tag;
    vaddr_t  last;
    stride_t stride;
    conf_t   conf;
    dist_t   distance;
    logic    store_dep;
  } at_entry_t;

  localparam int AT_ENTRY_WIDTH = $bits(at_entry_t);

  // Lookup information for the LDQ
  typedef struct packed {
    logic confident;
    logic stride_zero;
    logic vt_hit;
    logic [PRED_CHECK_WIDTH-1:0] pred_check;
  } at_lookup_info_t;

  // Training record
  typedef struct packed {
    logic valid;
    at_index_t index;
    at_tag_t tag;
    vaddr_t va;
    logic used_wrong;
    logic from_stq;
    logic confident;
    logic vt_hit;
    logic pred_right;
  } at_train_t;

  // The helpers below take whole PCs and records and read a few bits of them
  /* verilator lint_off UNUSEDSIGNAL */

  // The bank is PC[3:2], so that two uncompressed loads up to 12 bytes apart never share a bank.
  // The row is {PC[1], PC[9:4]} folded with PC[16:10], and the tag folds PC[47:10].
  function automatic at_index_t at_index(input vaddr_t pc);
    at_row_t row;
    row = {pc[1], pc[9:4]} ^ pc[16:10];
    return {row, pc[3:2]};
  endfunction

  function automatic at_tag_t at_tag(input vaddr_t pc);
    return pc[25:10] ^ pc[41:26] ^ AT_TAG_WIDTH'(pc[47:42]);
  endfunction

  function automatic pc_key_t pc_key(input at_index_t index, input at_tag_t tag);
    return {tag[KEY_TAG_BITS-1:0], index};
  endfunction

  function automatic at_bank_t index_bank(input at_index_t index);
    return index[AT_BANK_WIDTH-1:0];
  endfunction

  function automatic at_row_t index_row(input at_index_t index);
    return index[AT_INDEX_WIDTH-1:AT_BANK_WIDTH];
  endfunction

  // Address bits 15:0 folded in half, so that addresses a few strides apart still differ
  function automatic logic [PRED_CHECK_WIDTH-1:0] addr_check(input vaddr_t va);
    return va[PRED_CHECK_WIDTH-1:0] ^ va[2*PRED_CHECK_WIDTH-1:PRED_CHECK_WIDTH];
  endfunction

  // Stride range check
  function automatic logic stride_fits(input vaddr_t diff);
    logic [VA_WIDTH-STRIDE_WIDTH:0] upper;
    upper = diff[VA_WIDTH-1:STRIDE_WIDTH-1];
    return (upper == '0) || (upper == '1);
  endfunction

  function automatic conf_t conf_inc(input conf_t conf);
    return (conf == CONF_MAX) ? conf : conf + 1'b1;
  endfunction

  function automatic dist_t dist_inc(input dist_t distance);
    return (distance == DIST_MAX) ? distance : distance + 1'b1;
  endfunction

  // Training on a tag hit
  function automatic conf_t train_conf(input logic same, input conf_t conf, input at_train_t rec);
    if (!same || rec.used_wrong || rec.from_stq) begin
      return '0;
    end
    return conf_inc(conf);
  endfunction

  function automatic dist_t train_dist(input logic same, input dist_t distance,
                                       input at_train_t rec);
    if (!same) begin
      return DIST_MIN;
    end
    if (rec.confident && rec.pred_right && !rec.vt_hit) begin
      return dist_inc(distance);
    end
    return distance;
  endfunction

  // New entry on a tag miss
  function automatic at_entry_t entry_new(input at_train_t rec);
    return
    '{
        valid: 1'b1,
        tag: rec.tag,
        last: rec.va,
        stride: '0,
        conf: '0,
        distance: DIST_MIN,
        store_dep: rec.from_stq
    }
    ;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
