// Shared parameters, types and message formats of Gladiolus-LSU

`ifndef GL_VP_EN
`define GL_VP_EN 1
`endif
`ifndef GL_VPF_EN
`define GL_VPF_EN 1
`endif
`ifndef GL_MDP_EN
`define GL_MDP_EN 1
`endif

package gl_pkg;

  // Not every build or unit uses every shared parameter
  /* verilator lint_off UNUSEDPARAM */

  // Build options
  localparam bit VP_EN = `GL_VP_EN;
  localparam bit VPF_EN = `GL_VPF_EN;
  localparam bit MDP_EN = `GL_MDP_EN;
  localparam bit AT_EN = VP_EN || VPF_EN;

  // Architectural widths
  localparam int XLEN = 64;
  localparam int VA_WIDTH = 48;
  localparam int PA_WIDTH = 56;
  localparam int PAGE_OFFSET_WIDTH = 12;
  localparam int VPN_WIDTH = VA_WIDTH - PAGE_OFFSET_WIDTH;
  localparam int PPN_WIDTH = PA_WIDTH - PAGE_OFFSET_WIDTH;
  localparam int ASID_WIDTH = 16;
  localparam int IMM_WIDTH = 12;
  localparam int DW_BYTES = 8;
  localparam int DW_OFFSET_WIDTH = 3;

  // Core-side identifiers
  localparam int ROB_ID_WIDTH = 8;
  localparam int PTAG_WIDTH = 8;
  localparam int DEC_TAG_WIDTH = 5;
  localparam int EXC_CAUSE_WIDTH = 5;

  // Pipes and queues
  localparam int LD_PIPES = 2;
  localparam int DEC_LOADS = 2;
  localparam int LDQ_DEPTH = 64;
  localparam int LDQ_IDX_WIDTH = 6;
  localparam int STQ_DEPTH = 48;
  localparam int STQ_IDX_WIDTH = 6;
  localparam int SBUF_LINES = 16;
  localparam int SBUF_ID_WIDTH = 4;

  // L1 data cache
  localparam int LINE_BYTES = 64;
  localparam int LINE_OFFSET_WIDTH = 6;
  localparam int LINE_DWS = LINE_BYTES / DW_BYTES;
  localparam int DC_WAYS = 4;
  localparam int DC_WAY_WIDTH = 2;
  localparam int DC_SETS = 256;
  localparam int DC_SET_WIDTH = 8;
  localparam int DC_BANKS = 8;
  localparam int DC_BANK_WIDTH = 3;
  localparam int DC_TAG_WIDTH = PA_WIDTH - PAGE_OFFSET_WIDTH;
  localparam int COLOUR_WIDTH = 2;
  localparam int LINE_ADDR_WIDTH = PA_WIDTH - LINE_OFFSET_WIDTH;
  localparam int DW_ADDR_WIDTH = PA_WIDTH - DW_OFFSET_WIDTH;
  localparam int TAG_COPIES = 3;
  localparam int TAG_COPY_WRITE = 2;

  // Misses and the L2 link
  localparam int MSHR_NUM = 16;
  localparam int MSHR_ID_WIDTH = 4;
  localparam int MSHR_SECONDARY = 8;
  localparam int WBB_NUM = 8;
  localparam int WBB_ID_WIDTH = 3;
  localparam int L2_DATA_WIDTH = 256;
  localparam int L2_BEATS = 2;
  localparam int L2_TXN_ID_WIDTH = 5;
  localparam int SNP_ID_WIDTH = 4;
  localparam int CREDIT_WIDTH = 4;
  localparam int L1_RSP_CREDITS = 4;
  localparam int L1_SNP_CREDITS = 2;
  localparam int VPF_MSHR_LIMIT = 4;

  // Victim requesters, load pipes then store buffer
  localparam int VICTIM_REQS = LD_PIPES + 1;
  localparam int VICTIM_OWN = LD_PIPES;

  // Translation
  localparam int DTLB_ENTRIES = 32;
  localparam int TLB_MISS_SLOTS = 2;
  localparam int TLB_MISS_ID_WIDTH = 1;

  // Predictors
  localparam int AT_ENTRIES = 512;
  localparam int AT_BANKS = 4;
  localparam int VT_ENTRIES = 64;
  localparam int VT_SETS = 16;
  localparam int VT_WAYS = 4;
  localparam int CONF_WIDTH = 3;
  localparam int PF_DIST_WIDTH = 3;
  localparam int STRIDE_WIDTH = 16;
  localparam int VPF_OUTSTANDING = 8;
  localparam int SSIT_ENTRIES = 1024;
  localparam int LFST_ENTRIES = 64;
  localparam int SSID_WIDTH = 6;

  // Register block
  localparam int REG_ADDR_WIDTH = 12;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_CTRL = 12'h000;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_ERR_STATUS = 12'h008;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_ERR_ADDR = 12'h010;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_ERR_INFO = 12'h018;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_BUILD = 12'h020;
  localparam logic [REG_ADDR_WIDTH-1:0] REG_COUNTER_BASE = 12'h100;
  localparam int ERR_SOURCE_WIDTH = 3;
  localparam int EVENT_COUNT_WIDTH = 6;

  // Event counters, in register order from REG_COUNTER_BASE
  typedef enum logic [3:0] {
    EVT_LOADS = 4'd0,
    EVT_STORES = 4'd1,
    EVT_HITS = 4'd2,
    EVT_MISSES = 4'd3,
    EVT_FILL_BYTES = 4'd4,
    EVT_PRED_MADE = 4'd5,
    EVT_PRED_USED = 4'd6,
    EVT_PRED_WRONG = 4'd7,
    EVT_VT_HITS = 4'd8,
    EVT_PF_ISSUED = 4'd9,
    EVT_PF_DROPPED = 4'd10,
    EVT_PF_FILLED = 4'd11,
    EVT_VIOLATIONS = 4'd12,
    EVT_EXPOSED_FLUSHES = 4'd13,
    EVT_BANK_CONFLICTS = 4'd14
  } event_e;
  localparam int EVENTS = 15;

  // Sources of an imprecise error
  typedef enum logic [ERR_SOURCE_WIDTH-1:0] {
    ERR_SRC_NONE = 3'd0,
    ERR_SRC_OWNERSHIP = 3'd1,
    ERR_SRC_WRITEBACK = 3'd2,
    ERR_SRC_WRITE_NC = 3'd3
  } err_source_e;

  typedef logic [VA_WIDTH-1:0] vaddr_t;
  typedef logic [PA_WIDTH-1:0] paddr_t;
  typedef logic [LINE_ADDR_WIDTH-1:0] line_addr_t;
  typedef logic [DW_ADDR_WIDTH-1:0] dw_addr_t;
  typedef logic [XLEN-1:0] xlen_t;
  typedef logic [DW_BYTES-1:0] byte_mask_t;
  typedef logic [ROB_ID_WIDTH-1:0] rob_id_t;
  typedef logic [PTAG_WIDTH-1:0] ptag_t;
  typedef logic [DC_SET_WIDTH-1:0] dc_set_t;
  typedef logic [DC_WAY_WIDTH-1:0] dc_way_t;
  typedef logic [DC_BANK_WIDTH-1:0] dc_bank_t;
  typedef logic [DC_TAG_WIDTH-1:0] dc_tag_t;
  typedef logic [COLOUR_WIDTH-1:0] colour_t;
  typedef logic [MSHR_ID_WIDTH-1:0] mshr_id_t;
  typedef logic [WBB_ID_WIDTH-1:0] wbb_id_t;
  typedef logic [SBUF_ID_WIDTH-1:0] sbuf_id_t;
  typedef logic [L2_DATA_WIDTH-1:0] beat_data_t;
  typedef logic [LINE_BYTES*8-1:0] line_data_t;

  // Queue positions with a wrap bit for age order
  typedef struct packed {
    logic wrap;
    logic [LDQ_IDX_WIDTH-1:0] idx;
  } ldq_ptr_t;

  typedef struct packed {
    logic wrap;
    logic [STQ_IDX_WIDTH-1:0] idx;
  } stq_ptr_t;

  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } mem_size_e;

  typedef enum logic [1:0] {
    ATOMIC_NONE = 2'd0,
    ATOMIC_LR   = 2'd1,
    ATOMIC_SC   = 2'd2,
    ATOMIC_AMO  = 2'd3
  } atomic_kind_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_op_e;

  // RISC-V exception codes raised by the LSU
  typedef enum logic [EXC_CAUSE_WIDTH-1:0] {
    EXC_NONE = 5'd0,
    EXC_LD_MISALIGNED = 5'd4,
    EXC_LD_ACCESS = 5'd5,
    EXC_ST_MISALIGNED = 5'd6,
    EXC_ST_ACCESS = 5'd7,
    EXC_LD_PAGE = 5'd13,
    EXC_ST_PAGE = 5'd15
  } exc_cause_e;

  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  // satp.MODE values
  typedef enum logic [3:0] {
    SATP_BARE = 4'd0,
    SATP_SV39 = 4'd8,
    SATP_SV48 = 4'd9
  } satp_mode_e;

  // Wait reasons of a parked load
  typedef enum logic [3:0] {
    WAIT_NONE = 4'd0,
    WAIT_REPLAY = 4'd1,
    WAIT_BANK = 4'd2,
    WAIT_MSHR_FULL = 4'd3,
    WAIT_LINE_BUSY = 4'd4,
    WAIT_FILL = 4'd5,
    WAIT_ST_DATA = 4'd6,
    WAIT_ST_ADDR = 4'd7,
    WAIT_TLB = 4'd8,
    WAIT_HEAD = 4'd9
  } wait_reason_e;

  // PMA classes
  typedef enum logic [1:0] {
    PMA_NONE = 2'd0,
    PMA_MEM  = 2'd1,
    PMA_IO   = 2'd2
  } pma_e;

  // Line states, held as valid, exclusive and dirty flops
  typedef enum logic [1:0] {
    LINE_I = 2'd0,
    LINE_S = 2'd1,
    LINE_E = 2'd2,
    LINE_M = 2'd3
  } line_state_e;

  // L2 link messages
  typedef enum logic [2:0] {
    L2_REQ_READ_SHARED = 3'd0,
    L2_REQ_READ_UNIQUE = 3'd1,
    L2_REQ_UPGRADE = 3'd2,
    L2_REQ_WRITEBACK = 3'd3,
    L2_REQ_READ_NC = 3'd4,
    L2_REQ_WRITE_NC = 3'd5,
    L2_REQ_GRANT_ACK = 3'd6
  } l2_req_op_e;

  typedef enum logic [2:0] {
    L2_RSP_GRANT = 3'd0,
    L2_RSP_GRANT_DATA = 3'd1,
    L2_RSP_WB_ACK = 3'd2,
    L2_RSP_NC_DATA = 3'd3,
    L2_RSP_NC_ACK = 3'd4
  } l2_rsp_op_e;

  typedef enum logic {
    L2_SNP_SHARED  = 1'b0,
    L2_SNP_INVALID = 1'b1
  } l2_snp_op_e;

  typedef enum logic [1:0] {
    L2_DAT_WB = 2'd0,
    L2_DAT_SNP_ACK = 2'd1,
    L2_DAT_SNP_DATA = 2'd2
  } l2_dat_op_e;

  // Link transaction id ranges
  localparam int L2_ID_MSHR_BASE = 0;
  localparam int L2_ID_WBB_BASE = L2_ID_MSHR_BASE + MSHR_NUM;
  localparam int L2_ID_NC = L2_ID_WBB_BASE + WBB_NUM;

  typedef struct packed {
    l2_req_op_e op;
    logic [L2_TXN_ID_WIDTH-1:0] id;
    paddr_t addr;
    colour_t colour;
    mem_size_e size;
    xlen_t wdata;
    byte_mask_t wmask;
  } l2_req_t;

  typedef struct packed {
    l2_rsp_op_e op;
    logic [L2_TXN_ID_WIDTH-1:0] id;
    line_state_e state;
    logic error;
    logic beat;
    beat_data_t data;
  } l2_rsp_t;

  typedef struct packed {
    l2_snp_op_e op;
    logic [SNP_ID_WIDTH-1:0] id;
    line_addr_t line;
    colour_t colour;
  } l2_snp_t;

  typedef struct packed {
    l2_dat_op_e op;
    logic [L2_TXN_ID_WIDTH-1:0] id;
    line_state_e state;
    logic beat;
    beat_data_t data;
  } l2_dat_t;

  // Dispatch records
  typedef struct packed {
    rob_id_t rob_id;
    logic has_dest;
    ptag_t ptag;
    mem_size_e size;
    logic is_signed;
    atomic_kind_e atomic;
    amo_op_e amo_op;
    logic aq;
    logic rl;
    vaddr_t pc;
    logic [DEC_TAG_WIDTH-1:0] dec_tag;
    logic pred_used;
    xlen_t pred_value;
  } ld_disp_t;

  typedef struct packed {
    rob_id_t rob_id;
    mem_size_e size;
    atomic_kind_e atomic;
    amo_op_e amo_op;
    logic aq;
    logic rl;
    vaddr_t pc;
  } st_disp_t;

  // Load pipe, LS0 bank request to the cache
  typedef struct packed {
    logic valid;
    dc_set_t set;
    dc_bank_t bank;
  } dc_ls0_req_t;

  // Load pipe after translation, as registered into LS2
  typedef struct packed {
    logic valid;
    logic prefetch;
    logic [LDQ_IDX_WIDTH-1:0] ldq_idx;
    vaddr_t va;
    paddr_t pa;
    mem_size_e size;
    logic tlb_miss;
    logic exc;
    exc_cause_e exc_cause;
    logic io;
  } ls2_t;

  // Store-address pipe result into the STQ
  typedef struct packed {
    logic valid;
    logic [STQ_IDX_WIDTH-1:0] stq_idx;
    vaddr_t va;
    paddr_t pa;
    mem_size_e size;
    logic tlb_miss;
    logic exc;
    exc_cause_e exc_cause;
    logic io;
  } st_ls2_t;

  // Cache result of a load in LS3
  typedef struct packed {
    logic valid;
    logic granted;
    logic hit;
    logic fill_race;
    dc_way_t way;
    line_state_e state;
    xlen_t data;
  } dc_ls3_t;

  // LS3 forwarded bytes (STQ or store buffer)
  typedef struct packed {
    byte_mask_t mask;
    xlen_t data;
  } fwd_t;

  // STQ forwarding outcome for a load in LS3
  typedef struct packed {
    byte_mask_t mask;
    xlen_t data;
    logic data_pending;
    logic [STQ_IDX_WIDTH-1:0] pending_idx;
    logic any_from_stq;
  } stq_fwd_t;

  // Miss handling outcome for a load in LS3
  typedef enum logic [2:0] {
    MISS_NONE = 3'd0,
    MISS_ALLOC = 3'd1,
    MISS_MERGE = 3'd2,
    MISS_FULL = 3'd3,
    MISS_LINE_BUSY = 3'd4,
    MISS_RETRY = 3'd5
  } miss_result_e;

  typedef struct packed {
    miss_result_e result;
    mshr_id_t mshr_id;
  } miss_rsp_t;

  // A miss presented to the allocator in LS3
  typedef struct packed {
    logic valid;
    logic prefetch;
    line_addr_t line;
    colour_t colour;
    dc_set_t set;
  } miss_req_t;

  // Fill beat, with tag and state on the last
  typedef struct packed {
    logic valid;
    dc_set_t set;
    dc_way_t way;
    logic beat;
    logic last;
    dc_tag_t tag;
    line_state_e state;
    beat_data_t data;
  } fill_t;

  // A line left the L1 (snoop invalidation or eviction)
  typedef struct packed {
    logic valid;
    line_addr_t line;
    dc_set_t set;
    dc_way_t way;
  } line_left_t;

  // Fill or fill error delivered by MSHR id
  typedef struct packed {
    logic valid;
    mshr_id_t mshr_id;
    logic error;
  } fill_done_t;

  // Committed store from the STQ head into the store buffer
  typedef struct packed {
    paddr_t pa;
    colour_t colour;
    byte_mask_t mask;
    xlen_t data;
    logic io;
    atomic_kind_e atomic;
    amo_op_e amo_op;
    mem_size_e size;
  } sbuf_write_t;

  // Value-table byte update from a committed store
  typedef struct packed {
    logic valid;
    dw_addr_t dw;
    byte_mask_t mask;
    xlen_t data;
  } vt_update_t;

  // Value-table allocation from a prefetch return, or from a demand load in builds without the
  // prefetch engine
  typedef struct packed {
    logic valid;
    vaddr_t va;
    dw_addr_t dw;
    xlen_t data;
  } vt_fill_t;

  // STQ address search of younger executed loads
  typedef struct packed {
    logic valid;
    stq_ptr_t stq_ptr;
    dw_addr_t dw;
    byte_mask_t mask;
  } st_search_t;

  function automatic byte_mask_t size_mask(input mem_size_e size,
                                           input logic [DW_OFFSET_WIDTH-1:0] offset);
    byte_mask_t base;
    case (size)
      SIZE_B:  base = 8'h01;
      SIZE_H:  base = 8'h03;
      SIZE_W:  base = 8'h0f;
      default: base = 8'hff;
    endcase
    return base << offset;
  endfunction

  // Doubleword crossing
  function automatic logic crosses_dw(input mem_size_e size,
                                      input logic [DW_OFFSET_WIDTH-1:0] offset);
    logic [DW_OFFSET_WIDTH:0] last;
    last = {1'b0, offset} + ({1'b0, 3'd1} << size) - 4'd1;
    return last[DW_OFFSET_WIDTH];
  endfunction

  function automatic logic ldq_older(input ldq_ptr_t a, input ldq_ptr_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx > b.idx);
  endfunction

  // Equal slots with different wrap bits count as older, because a full queue places its oldest
  // store a whole queue before the boundary of a load dispatched then
  function automatic logic stq_older(input stq_ptr_t a, input stq_ptr_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx >= b.idx);
  endfunction

  // ROB age from the head
  function automatic logic rob_older(input rob_id_t a, input rob_id_t b, input rob_id_t head);
    return (a - head) < (b - head);
  endfunction

  // Next position on a store ring of the given depth, which need not be a power of two
  function automatic stq_ptr_t stq_ptr_inc(input stq_ptr_t p, input int depth = STQ_DEPTH);
    stq_ptr_t n;
    if (p.idx == STQ_IDX_WIDTH'(depth - 1)) begin
      n.idx  = '0;
      n.wrap = ~p.wrap;
    end else begin
      n.idx  = p.idx + 1'b1;
      n.wrap = p.wrap;
    end
    return n;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
