// Store queue. Stores enter a ring in program order, collect their address
// from the store pipe and their data from the data port in any order, forward
// to younger loads through one gl_stq_fwd per load pipe, and leave from the
// head into the store buffer at commit. Atomics keep their entry until commit
// but run at the ROB head in the store buffer's head engine instead.
module gl_stq
  import gl_pkg::*;
  import gl_stq_pkg::*;
#(
    parameter int ENTRIES = STQ_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch, one per cycle
    output logic o_disp_ready,
    output logic [STQ_IDX_WIDTH-1:0] o_disp_idx,
    output stq_ptr_t o_tail,
    input logic i_disp_valid,
    input st_disp_t i_disp,

    // Address from the store-address pipe, replays after a TLB miss
    input st_ls2_t i_st_ls2,
    input logic [XLEN-VA_WIDTH-1:0] i_st_ls2_va_high,
    output logic o_st_replay_valid,
    input logic i_st_replay_ready,
    output logic [STQ_IDX_WIDTH-1:0] o_st_replay_stq_idx,
    output vaddr_t o_st_replay_va,
    output mem_size_e o_st_replay_size,
    input logic i_tlb_wake,

    // Store data
    input logic i_data_valid,
    output logic o_data_ready,
    input logic [STQ_IDX_WIDTH-1:0] i_data_stq_idx,
    input xlen_t i_data,

    // Forwarding to the load pipes
    input logic [LD_PIPES-1:0] i_ls1_valid,
    input vaddr_t i_ls1_va[LD_PIPES],
    input mem_size_e i_ls1_size[LD_PIPES],
    input stq_ptr_t i_ls1_stq_ptr[LD_PIPES],
    input ls2_t i_ls2[LD_PIPES],
    output stq_fwd_t o_ls3_fwd[LD_PIPES],

    // Wake events for waiting loads
    output logic o_data_wake_valid,
    output logic [STQ_IDX_WIDTH-1:0] o_data_wake_idx,
    output logic o_addr_wake_valid,
    output logic [STQ_IDX_WIDTH-1:0] o_addr_wake_idx,

    // Completion
    output logic o_cmpl_valid,
    output rob_id_t o_cmpl_rob_id,
    output logic o_cmpl_exc,
    output exc_cause_e o_cmpl_cause,
    output xlen_t o_cmpl_tval,

    // Younger-load search when a store address arrives
    output st_search_t o_st_search,

    // Head entry for the accesses at the ROB head, the head atomic taken by the
    // head engine, and the head atomic having run
    output gl_sbuf_pkg::head_st_t o_head,
    output logic [STQ_DEPTH-1:0] o_lr,
    output logic [STQ_DEPTH-1:0] o_atomic,
    input logic i_head_taken,
    input logic i_head_done,

    // Entry state for the value predictor's use rule
    output stq_vec_t o_vp_addr_valid,
    output stq_vec_t o_vp_addr_pending,
    output logic [PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH] o_vp_dw[STQ_DEPTH],
    output stq_vec_t o_vp_atomic,

    // Commit into the store buffer
    input logic i_commit_valid,
    output logic o_commit_ready,
    output logic o_sbuf_valid,
    output sbuf_write_t o_sbuf_write,
    input logic i_sbuf_ready,

    // Flush
    input logic i_flush_valid,
    input rob_id_t i_flush_rob_id,
    input logic i_flush_inclusive,
    input rob_id_t i_rob_head,

    output logic o_empty
);

  // A store issued to the address pipe in the flush cycle returns two cycles
  // later. Dispatch stays closed that long, so a squashed slot is still empty
  // when the stale result arrives and the result is dropped.
  localparam int FLUSH_HOLD_CYCLES = 2;
  localparam int HOLD_WIDTH = $clog2(FLUSH_HOLD_CYCLES + 1);
  localparam int BYTE_BITS = 8;
  localparam int SIZE_BITS = $bits(mem_size_e);
  localparam int REPLAY_FIELD_WIDTH = SIZE_BITS + VA_WIDTH;
  localparam int VA_HIGH_WIDTH = XLEN - VA_WIDTH;
  localparam int CMPL_FIELD_WIDTH = ROB_ID_WIDTH + 1 + EXC_CAUSE_WIDTH + VA_HIGH_WIDTH;

  // A reduced ENTRIES keeps the package-wide vectors and ports. Slots at or
  // above it hold no flops and read as empty.
  localparam int MIN_ENTRIES = 2;
  localparam stq_vec_t HELD_MASK = stq_vec_t'({ENTRIES{1'b1}});

  // Entry state
  stq_vec_t valid_r;
  stq_vec_t wrap_r;
  stq_vec_t addr_valid_r;
  stq_vec_t data_valid_r;
  stq_vec_t exc_r;
  stq_vec_t tlb_wait_r;
  stq_vec_t order_wait_r;
  stq_vec_t replay_req_r;
  stq_vec_t cmpl_done_r;
  stq_vec_t io_r;
  stq_vec_t atomic_vec;
  stq_vec_t lr_vec;
  stq_vec_t performed_r;
  logic atomic_wake_r;
  logic [STQ_IDX_WIDTH-1:0] atomic_wake_idx_r;
  logic atomic_wake_sent;
  rob_id_t rob_id_r[STQ_DEPTH];
  mem_size_e size_r[STQ_DEPTH];
  atomic_kind_e atomic_r[STQ_DEPTH];
  amo_op_e amo_op_r[STQ_DEPTH];
  paddr_t addr_r[STQ_DEPTH];
  colour_t colour_r[STQ_DEPTH];
  byte_mask_t mask_r[STQ_DEPTH];
  xlen_t data_r[STQ_DEPTH];
  exc_cause_e cause_r[STQ_DEPTH];
  logic [VA_HIGH_WIDTH-1:0] va_high_r[STQ_DEPTH];
  xlen_t atomic_va_r;

  stq_ptr_t head_r;
  stq_ptr_t tail_r;
  logic [STQ_IDX_WIDTH-1:0] head_idx;
  logic ready_r;
  logic [HOLD_WIDTH-1:0] hold_r;

  logic full;
  logic empty;

  assign empty = (head_r == tail_r);
  assign full  = (head_r.idx == tail_r.idx) && (head_r.wrap != tail_r.wrap);

  // Flush squash
  function automatic logic flushed(input rob_id_t rob_id);
    return i_flush_valid && (rob_older(i_flush_rob_id, rob_id, i_rob_head) ||
                             (i_flush_inclusive && (rob_id == i_flush_rob_id)));
  endfunction

  stq_vec_t squash;
  stq_vec_t squash_start;
  logic squash_any;
  logic [STQ_IDX_WIDTH-1:0] squash_start_idx;

  always_comb begin
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      squash[entry] = valid_r[entry] && flushed(rob_id_r[entry]);
    end
    // Squashed slots form the young end of the ring, so the new tail is the
    // squashed slot whose predecessor survives (or which is the head).
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      squash_start[entry] = squash[entry] &&
          ((STQ_IDX_WIDTH'(entry) == head_r.idx) || !squash[(entry == 0) ? ENTRIES - 1 : entry - 1]);
    end
  end

  assign squash_any = (squash != '0);
  assign squash_start_idx = stq_encode(squash_start);

  // Dispatch
  logic disp_fire;
  stq_vec_t disp_onehot;

  assign o_disp_ready = i_rst_n && ready_r && !full && (hold_r == '0);
  assign o_disp_idx = tail_r.idx;
  assign o_tail = tail_r;
  assign disp_fire = i_disp_valid && o_disp_ready && !i_flush_valid;
  assign disp_onehot = disp_fire ? stq_decode(tail_r.idx) : '0;

  // Address arrival. The payload is written even into a slot squashed in the
  // same cycle, which keeps the flush compare off the write enables. Dispatch
  // initialises the slot again before it is used.
  logic [STQ_IDX_WIDTH-1:0] ls2_idx;
  logic ls2_write;
  logic ls2_translated;
  logic ls2_defer;
  logic ls2_known;
  logic ls2_accept;
  logic ls2_miss;
  logic ls2_exc;
  logic ls2_ok;
  stq_vec_t ls2_onehot;
  byte_mask_t ls2_mask;

  // An atomic may not reach an I/O region. Its alignment to its size is checked
  // with the other address checks in the store-address pipe, ahead of the
  // translation faults. LR reports the load causes.
  logic ls2_atomic;
  logic ls2_lr;
  logic ls2_atomic_fault;
  exc_cause_e ls2_cause;

  always_comb begin
    ls2_atomic = atomic_r[i_st_ls2.stq_idx] != ATOMIC_NONE;
    ls2_lr = atomic_r[i_st_ls2.stq_idx] == ATOMIC_LR;
    ls2_atomic_fault = 1'b0;
    ls2_cause = i_st_ls2.exc_cause;
    if (ls2_atomic && !i_st_ls2.tlb_miss && !i_st_ls2.exc && i_st_ls2.io) begin
      ls2_atomic_fault = 1'b1;
      ls2_cause = EXC_ST_ACCESS;
    end
    if (ls2_lr) begin
      case (ls2_cause)
        EXC_ST_MISALIGNED: ls2_cause = EXC_LD_MISALIGNED;
        EXC_ST_ACCESS: ls2_cause = EXC_LD_ACCESS;
        EXC_ST_PAGE: ls2_cause = EXC_LD_PAGE;
        default: ;
      endcase
    end
  end

  assign ls2_idx = i_st_ls2.stq_idx;
  assign ls2_write = i_st_ls2.valid && valid_r[ls2_idx];
  assign ls2_translated = !i_st_ls2.tlb_miss && !i_st_ls2.exc && !ls2_atomic_fault;
  assign ls2_accept = ls2_write && !squash[ls2_idx];

  // An atomic behind an older one that the head engine has not taken yet keeps
  // its virtual address and is replayed after the next release
  logic head_taken_r;
  logic atomic_release_r;
  stq_vec_t atomic_blocking;
  logic ls2_older_atomic;

  assign atomic_blocking = valid_r & atomic_vec & ~(head_taken_r ? stq_decode(head_idx) : '0);
  assign ls2_older_atomic = (atomic_blocking & stq_range(
      head_r, '{wrap: wrap_r[ls2_idx], idx: ls2_idx}
  )) != '0;
  assign ls2_defer = ls2_atomic && ls2_translated && ls2_older_atomic;
  assign ls2_known = ls2_translated && !ls2_defer;
  assign ls2_miss = ls2_accept && i_st_ls2.tlb_miss;
  assign ls2_exc = ls2_accept && !i_st_ls2.tlb_miss && (i_st_ls2.exc || ls2_atomic_fault);
  assign ls2_ok = ls2_accept && ls2_known;
  assign ls2_onehot = ls2_write ? stq_decode(ls2_idx) : '0;
  assign ls2_mask = size_mask(i_st_ls2.size, i_st_ls2.pa[DW_OFFSET_WIDTH-1:0]);

  // Data arrival
  logic [STQ_IDX_WIDTH-1:0] data_idx;
  logic data_write_en;
  logic data_accept;
  stq_vec_t data_onehot;
  logic [DW_OFFSET_WIDTH-1:0] data_offset;
  logic data_placed;
  xlen_t data_write;

  assign o_data_ready = i_rst_n && ready_r;
  assign data_idx = i_data_stq_idx;
  assign data_write_en = i_data_valid && ready_r && valid_r[data_idx];
  assign data_accept = data_write_en && !squash[data_idx];
  assign data_onehot = data_write_en ? stq_decode(data_idx) : '0;

  // Data is shifted into place when its offset is known, either from the
  // entry or from an address arriving in the same cycle.
  always_comb begin
    if (ls2_write && ls2_known && (ls2_idx == data_idx)) begin
      data_offset = i_st_ls2.pa[DW_OFFSET_WIDTH-1:0];
      data_placed = 1'b1;
    end else begin
      data_offset = addr_r[data_idx][DW_OFFSET_WIDTH-1:0];
      data_placed = addr_valid_r[data_idx];
    end
    data_write = data_placed ? (i_data << (BYTE_BITS * data_offset)) : i_data;
  end

  // Data that arrived before the address is moved into place now
  logic  place_old_data;
  xlen_t placed_old_data;

  assign place_old_data = ls2_write && ls2_known && data_valid_r[ls2_idx] &&
      !(data_write_en && (data_idx == ls2_idx));
  assign placed_old_data = data_r[ls2_idx] << (BYTE_BITS * i_st_ls2.pa[DW_OFFSET_WIDTH-1:0]);

  // Replay after a TLB miss. The lowest-numbered requester is registered as a
  // one-hot vector and its fields are read into the output register a cycle
  // later.
  logic replay_sel_valid_r;
  stq_vec_t replay_sel_r;
  logic replay_valid_r;
  logic [STQ_IDX_WIDTH-1:0] replay_idx_r;
  vaddr_t replay_va_r;
  mem_size_e replay_size_r;
  logic replay_take;
  logic replay_move;
  logic replay_load;
  stq_vec_t replay_pick;
  logic [XLEN-1:0] replay_field[STQ_DEPTH];
  logic [REPLAY_FIELD_WIDTH-1:0] replay_read;

  assign replay_take = replay_valid_r && i_st_replay_ready;
  assign replay_move = replay_sel_valid_r && (!replay_valid_r || replay_take);
  assign replay_pick = stq_lowest(replay_req_r);
  assign replay_load = (!replay_sel_valid_r || replay_move) && (replay_pick != '0);

  always_comb begin
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      replay_field[entry] = XLEN'({size_r[entry], addr_r[entry][VA_WIDTH-1:0]});
    end
  end

  assign replay_read = REPLAY_FIELD_WIDTH'(stq_select(replay_sel_r, replay_field));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_sel_valid_r <= 1'b0;
      replay_valid_r <= 1'b0;
    end else begin
      if (replay_load) begin
        replay_sel_valid_r <= ((replay_pick & squash) == '0);
      end else if (replay_move || ((replay_sel_r & squash) != '0)) begin
        replay_sel_valid_r <= 1'b0;
      end
      if (replay_move) begin
        replay_valid_r <= ((replay_sel_r & squash) == '0);
      end else if (replay_take || squash[replay_idx_r]) begin
        replay_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (replay_load) begin
      replay_sel_r <= replay_pick;
    end
    if (replay_move) begin
      replay_idx_r  <= stq_encode(replay_sel_r);
      replay_va_r   <= replay_read[VA_WIDTH-1:0];
      replay_size_r <= mem_size_e'(replay_read[VA_WIDTH+:SIZE_BITS]);
    end
  end

  assign o_st_replay_valid = replay_valid_r;
  assign o_st_replay_stq_idx = replay_idx_r;
  assign o_st_replay_va = replay_va_r;
  assign o_st_replay_size = replay_size_r;

  // Completion, one per cycle in any order, picked one cycle and read the next
  logic cmpl_sel_valid_r;
  stq_vec_t cmpl_sel_r;
  logic cmpl_valid_r;
  rob_id_t cmpl_rob_id_r;
  logic cmpl_exc_r;
  exc_cause_e cmpl_cause_r;
  xlen_t cmpl_tval_r;
  stq_vec_t cmpl_want;
  stq_vec_t cmpl_pick;
  logic [XLEN-1:0] cmpl_field[STQ_DEPTH];
  xlen_t cmpl_address[STQ_DEPTH];
  logic [CMPL_FIELD_WIDTH-1:0] cmpl_read;
  vaddr_t cmpl_va_read;
  logic cmpl_squashed;

  // An atomic completes here only with an exception, otherwise at the head
  always_comb begin
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      atomic_vec[entry] = atomic_r[entry] != ATOMIC_NONE;
      lr_vec[entry] = atomic_r[entry] == ATOMIC_LR;
    end
  end

  assign cmpl_want = valid_r & ~cmpl_done_r & ((addr_valid_r & data_valid_r & ~atomic_vec) | exc_r);
  assign cmpl_pick = stq_lowest(cmpl_want);

  always_comb begin
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      cmpl_field[entry] = XLEN'({rob_id_r[entry], exc_r[entry], cause_r[entry], va_high_r[entry]});
      cmpl_address[entry] = XLEN'(addr_r[entry][VA_WIDTH-1:0]);
    end
  end

  assign cmpl_read = CMPL_FIELD_WIDTH'(stq_select(cmpl_sel_r, cmpl_field));
  assign cmpl_va_read = VA_WIDTH'(stq_select(cmpl_sel_r, cmpl_address));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmpl_sel_valid_r <= 1'b0;
      cmpl_valid_r <= 1'b0;
    end else begin
      cmpl_sel_valid_r <= (cmpl_want != '0) && ((cmpl_pick & squash) == '0);
      cmpl_valid_r <= cmpl_sel_valid_r && ((cmpl_sel_r & squash) == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    cmpl_sel_r <= cmpl_pick;
    {cmpl_rob_id_r, cmpl_exc_r, cmpl_cause_r, cmpl_tval_r[XLEN-1:VA_WIDTH]} <= cmpl_read;
    cmpl_tval_r[VA_WIDTH-1:0] <= cmpl_va_read;
  end

  // A completion for a store squashed in this very cycle is held back
  assign cmpl_squashed = flushed(cmpl_rob_id_r);

  assign o_cmpl_valid = cmpl_valid_r && !cmpl_squashed;
  assign o_cmpl_rob_id = cmpl_rob_id_r;
  assign o_cmpl_exc = cmpl_exc_r;
  assign o_cmpl_cause = cmpl_exc_r ? cmpl_cause_r : EXC_NONE;
  assign o_cmpl_tval = cmpl_exc_r ? cmpl_tval_r : '0;

  // Head of the queue. Atomics and I/O stores leave through the same commit
  // path as plain stores, and the store buffer sees their kind in the record.
  logic commit_fire;

  assign head_idx = head_r.idx;
  assign o_lr = lr_vec;
  assign o_atomic = atomic_vec;

  // Value predictor tap
  assign o_vp_addr_valid = valid_r & addr_valid_r;
  assign o_vp_addr_pending = valid_r & ~addr_valid_r & ~exc_r;
  assign o_vp_atomic = valid_r & atomic_vec;
  always_comb begin
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      o_vp_dw[entry] = addr_r[entry][PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH];
    end
  end

  assign o_commit_ready = i_sbuf_ready;
  assign commit_fire = i_commit_valid && i_sbuf_ready;
  assign o_sbuf_valid = commit_fire && !atomic_vec[head_idx];

  always_comb begin
    o_head.ready = valid_r[head_idx] && addr_valid_r[head_idx] && !exc_r[head_idx] &&
        (data_valid_r[head_idx] || lr_vec[head_idx]) && !performed_r[head_idx] && !atomic_wake_r;
    o_head.rob_id = rob_id_r[head_idx];
    o_head.pa = addr_r[head_idx];
    o_head.va = atomic_va_r;
    o_head.colour = colour_r[head_idx];
    o_head.size = size_r[head_idx];
    o_head.amo_op = amo_op_r[head_idx];
    o_head.data = data_r[head_idx];
  end

  always_comb begin
    o_sbuf_write.pa = addr_r[head_idx];
    o_sbuf_write.colour = colour_r[head_idx];
    o_sbuf_write.mask = mask_r[head_idx];
    o_sbuf_write.data = data_r[head_idx];
    o_sbuf_write.io = io_r[head_idx];
    o_sbuf_write.atomic = atomic_r[head_idx];
    o_sbuf_write.amo_op = amo_op_r[head_idx];
    o_sbuf_write.size = size_r[head_idx];
  end

  // Entry control. At a reduced ENTRIES the next state of the empty slots is
  // computed but never stored.
  /* verilator lint_off UNUSEDSIGNAL */
  stq_vec_t valid_nxt;
  stq_vec_t addr_valid_nxt;
  stq_vec_t data_valid_nxt;
  stq_vec_t exc_nxt;
  stq_vec_t tlb_wait_nxt;
  stq_vec_t order_wait_nxt;
  stq_vec_t replay_req_nxt;
  stq_vec_t cmpl_done_nxt;
  stq_vec_t performed_nxt;
  /* verilator lint_on UNUSEDSIGNAL */
  stq_vec_t order_wake;
  stq_vec_t commit_onehot;
  stq_vec_t wake_onehot;
  stq_vec_t accept_onehot;

  assign commit_onehot = commit_fire ? stq_decode(head_idx) : '0;
  assign accept_onehot = ls2_accept ? ls2_onehot : '0;
  assign wake_onehot = i_tlb_wake ? tlb_wait_r : '0;
  assign order_wake = atomic_release_r ? order_wait_r : '0;

  always_comb begin
    valid_nxt = (valid_r & ~squash & ~commit_onehot) | disp_onehot;
    addr_valid_nxt = (addr_valid_r | (ls2_ok ? ls2_onehot : '0)) & ~disp_onehot;
    data_valid_nxt = (data_valid_r | (data_accept ? data_onehot : '0)) & ~disp_onehot;
    exc_nxt = (exc_r | (ls2_exc ? ls2_onehot : '0)) & ~disp_onehot;
    // A miss reported in the cycle of a walk response counts as woken, because
    // that response may be the one it was waiting for.
    tlb_wait_nxt = ((tlb_wait_r & ~wake_onehot & ~accept_onehot) |
                    ((ls2_miss && !i_tlb_wake) ? ls2_onehot : '0)) & ~squash & ~disp_onehot;
    order_wait_nxt = ((order_wait_r & ~order_wake & ~accept_onehot) |
                     ((ls2_accept && ls2_defer) ? ls2_onehot : '0)) & ~squash & ~disp_onehot;
    replay_req_nxt = ((replay_req_r & ~(replay_load ? replay_pick : '0) & ~accept_onehot) |
                      wake_onehot | order_wake | ((ls2_miss && i_tlb_wake) ? ls2_onehot : '0)) &
        ~squash & ~disp_onehot;
    cmpl_done_nxt = (cmpl_done_r | cmpl_pick) & ~disp_onehot;
  end

  assign performed_nxt = (performed_r | ((i_head_done && atomic_vec[head_idx]) ? stq_decode(
      head_idx
  ) : '0)) & ~disp_onehot;

  // Entry flops, held slots only
  for (genvar entry = 0; entry < STQ_DEPTH; entry++) begin : g_entry
    if (entry < ENTRIES) begin : g_held
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          valid_r[entry] <= 1'b0;
          addr_valid_r[entry] <= 1'b0;
          data_valid_r[entry] <= 1'b0;
          exc_r[entry] <= 1'b0;
          tlb_wait_r[entry] <= 1'b0;
          order_wait_r[entry] <= 1'b0;
          replay_req_r[entry] <= 1'b0;
          cmpl_done_r[entry] <= 1'b0;
          performed_r[entry] <= 1'b0;
        end else begin
          valid_r[entry] <= valid_nxt[entry];
          addr_valid_r[entry] <= addr_valid_nxt[entry];
          data_valid_r[entry] <= data_valid_nxt[entry];
          exc_r[entry] <= exc_nxt[entry];
          tlb_wait_r[entry] <= tlb_wait_nxt[entry];
          order_wait_r[entry] <= order_wait_nxt[entry];
          replay_req_r[entry] <= replay_req_nxt[entry];
          cmpl_done_r[entry] <= cmpl_done_nxt[entry];
          performed_r[entry] <= performed_nxt[entry];
        end
      end

      // Payload
      always_ff @(posedge i_clk) begin
        if (disp_onehot[entry]) begin
          wrap_r[entry]   <= tail_r.wrap;
          rob_id_r[entry] <= i_disp.rob_id;
          size_r[entry]   <= i_disp.size;
          atomic_r[entry] <= i_disp.atomic;
          amo_op_r[entry] <= i_disp.amo_op;
        end
        if (ls2_onehot[entry]) begin
          // Virtual address until the store is translated
          addr_r[entry] <= ls2_known ? i_st_ls2.pa : PA_WIDTH'(i_st_ls2.va);
          colour_r[entry] <= i_st_ls2.va[PAGE_OFFSET_WIDTH+:COLOUR_WIDTH];
          mask_r[entry] <= ls2_mask;
          io_r[entry] <= i_st_ls2.io;
          cause_r[entry] <= ls2_cause;
          va_high_r[entry] <= i_st_ls2_va_high;
        end
        if (data_onehot[entry]) begin
          data_r[entry] <= data_write;
        end else if (place_old_data && ls2_onehot[entry]) begin
          data_r[entry] <= placed_old_data;
        end
      end
    end else begin : g_empty
      assign valid_r[entry] = 1'b0;
      assign addr_valid_r[entry] = 1'b0;
      assign data_valid_r[entry] = 1'b0;
      assign exc_r[entry] = 1'b0;
      assign tlb_wait_r[entry] = 1'b0;
      assign order_wait_r[entry] = 1'b0;
      assign replay_req_r[entry] = 1'b0;
      assign cmpl_done_r[entry] = 1'b0;
      assign performed_r[entry] = 1'b0;
      assign wrap_r[entry] = 1'b0;
      assign rob_id_r[entry] = '0;
      assign size_r[entry] = SIZE_B;
      assign atomic_r[entry] = ATOMIC_NONE;
      assign amo_op_r[entry] = AMO_SWAP;
      assign addr_r[entry] = '0;
      assign colour_r[entry] = '0;
      assign mask_r[entry] = '0;
      assign io_r[entry] = 1'b0;
      assign cause_r[entry] = EXC_NONE;
      assign va_high_r[entry] = '0;
      assign data_r[entry] = '0;
    end
  end

  // Effective address of the next head atomic, for the exception value. An
  // atomic behind an untaken older one is not translated, so one register is
  // enough.
  always_ff @(posedge i_clk) begin
    if (ls2_ok && ls2_atomic) begin
      atomic_va_r <= {i_st_ls2_va_high, i_st_ls2.va};
    end
  end

  // Release of the register: the head engine took its atomic, or an atomic
  // left. Every waiting atomic is replayed in the next cycle, and those that
  // are still behind an older one wait again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_taken_r <= 1'b0;
      atomic_release_r <= 1'b0;
    end else begin
      if (commit_fire || squash[head_idx]) begin
        head_taken_r <= 1'b0;
      end else if (i_head_taken) begin
        head_taken_r <= 1'b1;
      end
      atomic_release_r <= i_head_taken || (commit_fire && atomic_vec[head_idx]) || squash_any;
    end
  end

  // Pointers
  stq_ptr_t head_nxt;
  stq_ptr_t tail_nxt;

  always_comb begin
    head_nxt = commit_fire ? stq_ptr_inc(head_r, ENTRIES) : head_r;
    if (squash_any) begin
      tail_nxt = '{wrap: wrap_r[squash_start_idx], idx: squash_start_idx};
    end else if (disp_fire) begin
      tail_nxt = stq_ptr_inc(tail_r, ENTRIES);
    end else begin
      tail_nxt = tail_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      ready_r <= 1'b0;
      hold_r  <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      ready_r <= 1'b1;
      if (i_flush_valid) begin
        hold_r <= HOLD_WIDTH'(FLUSH_HOLD_CYCLES);
      end else if (hold_r != '0) begin
        hold_r <= hold_r - 1'b1;
      end
    end
  end

  // Wakes and the younger-load search, in the cycle after the arrival, which is
  // the first cycle in which the forwarding match sees the new state.
  logic data_wake_r;
  logic [STQ_IDX_WIDTH-1:0] data_wake_idx_r;
  logic addr_wake_r;
  logic search_r;
  logic [STQ_IDX_WIDTH-1:0] addr_wake_idx_r;
  stq_ptr_t search_ptr_r;
  dw_addr_t search_dw_r;
  byte_mask_t search_mask_r;

  // Loads behind an atomic that has run are woken like loads waiting on store
  // data, in a cycle in which no data arrives

  assign atomic_wake_sent = atomic_wake_r && !data_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_wake_r <= 1'b0;
      addr_wake_r <= 1'b0;
      search_r <= 1'b0;
      atomic_wake_r <= 1'b0;
    end else begin
      data_wake_r <= data_accept || atomic_wake_r;
      addr_wake_r <= ls2_ok || ls2_exc;
      search_r <= ls2_ok;
      atomic_wake_r <= (atomic_wake_r && !atomic_wake_sent) || (i_head_done && atomic_vec[head_idx]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_head_done) begin
      atomic_wake_idx_r <= head_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    data_wake_idx_r <= data_accept ? data_idx : atomic_wake_idx_r;
    addr_wake_idx_r <= ls2_idx;
    search_ptr_r <= '{wrap: wrap_r[ls2_idx], idx: ls2_idx};
    search_dw_r <= i_st_ls2.pa[PA_WIDTH-1:DW_OFFSET_WIDTH];
    search_mask_r <= ls2_mask;
  end

  assign o_data_wake_valid = data_wake_r;
  assign o_data_wake_idx   = data_wake_idx_r;
  assign o_addr_wake_valid = addr_wake_r;
  assign o_addr_wake_idx   = addr_wake_idx_r;

  always_comb begin
    o_st_search.valid = search_r;
    o_st_search.stq_ptr = search_ptr_r;
    o_st_search.dw = search_dw_r;
    o_st_search.mask = search_mask_r;
  end

  assign o_empty = empty;

  // Forwarding
  stq_vec_t fwd_ready;
  page_dw_t entry_page_dw[STQ_DEPTH];
  dc_tag_t entry_tag[STQ_DEPTH];

  // An AMO or SC forwards nothing but holds overlapping younger loads until it
  // has run, and an LR takes no part
  stq_vec_t fwd_data_valid;

  assign fwd_ready = valid_r & addr_valid_r & ~lr_vec & ~(atomic_vec & performed_r);
  assign fwd_data_valid = data_valid_r & ~atomic_vec;

  always_comb begin
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      entry_page_dw[entry] = addr_r[entry][PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH];
      entry_tag[entry] = addr_r[entry][PA_WIDTH-1:PAGE_OFFSET_WIDTH];
    end
  end

  // A prefetch slot has no place in store order, so it never forwards
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_fwd
    gl_stq_fwd #(
        .ENTRIES(ENTRIES)
    ) u_fwd (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_head(head_r),
        .i_entry_ready(fwd_ready),
        .i_entry_wrap(wrap_r),
        .i_entry_page_dw(entry_page_dw),
        .i_entry_tag(entry_tag),
        .i_entry_mask(mask_r),
        .i_entry_data(data_r),
        .i_data_valid(fwd_data_valid),
        .i_ls1_valid(i_ls1_valid[p]),
        .i_ls1_offset(i_ls1_va[p][PAGE_OFFSET_WIDTH-1:0]),
        .i_ls1_size(i_ls1_size[p]),
        .i_ls1_stq_ptr(i_ls1_stq_ptr[p]),
        .i_ls2_valid(i_ls2[p].valid && !i_ls2[p].prefetch && !i_ls2[p].tlb_miss),
        .i_ls2_tag(i_ls2[p].pa[PA_WIDTH-1:PAGE_OFFSET_WIDTH]),
        .o_ls3_fwd(o_ls3_fwd[p])
    );
  end

  // Dispatch fields for the store-set predictor and the atomic path
  logic unused_inputs;
  assign unused_inputs = ^{i_disp.pc, i_disp.aq, i_disp.rl};

`ifndef SYNTHESIS
  // Valid slots are exactly the ring between head and tail
  stq_vec_t ring;

  assign ring = full ? HELD_MASK : (stq_range(head_r, tail_r) & HELD_MASK);

  a_ring_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == ring);
  a_disp_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_disp_valid && !i_flush_valid |-> o_disp_ready);
  a_commit_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_valid |-> i_sbuf_ready);
  a_commit_completed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_fire |-> valid_r[head_idx] && addr_valid_r[head_idx] &&
          (data_valid_r[head_idx] || lr_vec[head_idx]) && !exc_r[head_idx] &&
          (performed_r[head_idx] || !atomic_vec[head_idx]));
  a_head_done_on_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_done |-> valid_r[head_idx] && addr_valid_r[head_idx] && atomic_vec[head_idx]);
  a_atomic_wake_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_done |-> !atomic_wake_r);
  a_address_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ls2_accept |-> !addr_valid_r[ls2_idx] && !exc_r[ls2_idx] && !tlb_wait_r[ls2_idx]);
  a_data_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_accept |-> !data_valid_r[data_idx]);
  a_replay_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay_valid_r && !i_st_replay_ready && !i_flush_valid |=> replay_valid_r && $stable(
      replay_idx_r
  ));
  a_state_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((addr_valid_r & exc_r) | (addr_valid_r & tlb_wait_r) | (tlb_wait_r & replay_req_r)) == '0);
  a_order_wait_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (order_wait_r & (addr_valid_r | exc_r | tlb_wait_r | replay_req_r | ~atomic_vec)) == '0);
  a_taken_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_taken |-> valid_r[head_idx] && atomic_vec[head_idx] && addr_valid_r[head_idx] &&
          !head_taken_r);

  // The register belongs to the one translated atomic that the engine has not
  // taken, which is the oldest atomic
  logic [STQ_IDX_WIDTH-1:0] atomic_va_idx_r;

  always_ff @(posedge i_clk) begin
    if (ls2_ok && ls2_atomic) begin
      atomic_va_idx_r <= ls2_idx;
    end
  end

  // Inputs name held slots only
  a_address_index_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_st_ls2.valid |-> i_st_ls2.stq_idx < STQ_IDX_WIDTH'(ENTRIES));
  a_data_index_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_valid |-> i_data_stq_idx < STQ_IDX_WIDTH'(ENTRIES));

  a_one_atomic_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      atomic_blocking & addr_valid_r
  ));
  a_atomic_address_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_taken |-> atomic_va_idx_r == head_idx);

  // The store-address pipe faults an atomic that is not aligned to its size, so
  // no translated or missing atomic address is misaligned
  a_atomic_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ls2_write && ls2_atomic && !i_st_ls2.exc |->
      (i_st_ls2.va[DW_OFFSET_WIDTH-1:0] & ((DW_OFFSET_WIDTH'(1) << i_st_ls2.size) - 1'b1)) == '0);
`endif

  if (ENTRIES < MIN_ENTRIES || ENTRIES > STQ_DEPTH) begin : g_entries_check
    $fatal(1, "gl_stq: ENTRIES must lie between %0d and STQ_DEPTH", MIN_ENTRIES);
  end

endmodule
