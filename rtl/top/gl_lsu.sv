// Top level of Gladiolus-LSU. It connects the address pipes, the load and store queues, the store
// buffer, the L1 data cache with its MSHRs and L2 link, the predictors and the register block.
// Besides the wiring, we merge the writebacks of head accesses into the load pipes, count the
// events and pick the error that the register block logs.
module gl_lsu
  import gl_pkg::*;
#(
    parameter paddr_t PMA_MEM_BASE     = 56'h0,
    parameter paddr_t PMA_MEM_MASK     = 56'h3f_ffff_ffff,
    parameter paddr_t PMA_IO_BASE      = 56'h40_0000_0000,
    parameter paddr_t PMA_IO_MASK      = 56'h00_3fff_ffff,
    parameter int     MDP_CLEAR_PERIOD = 1 << 20,

    // Port field widths
    localparam int SIZE_WIDTH = $bits(mem_size_e),
    localparam int ATOMIC_WIDTH = $bits(atomic_kind_e),
    localparam int AMO_OP_WIDTH = $bits(amo_op_e),
    localparam int PRIV_WIDTH = $bits(priv_e),
    localparam int LINE_STATE_WIDTH = $bits(line_state_e),
    localparam int L2_REQ_OP_WIDTH = $bits(l2_req_op_e),
    localparam int L2_RSP_OP_WIDTH = $bits(l2_rsp_op_e),
    localparam int L2_DAT_OP_WIDTH = $bits(l2_dat_op_e)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decode lookup
    input logic [DEC_LOADS-1:0] i_dec_ld_valid,
    input vaddr_t i_dec_ld_pc[DEC_LOADS],
    input logic [SIZE_WIDTH-1:0] i_dec_ld_size[DEC_LOADS],
    input logic [DEC_LOADS-1:0] i_dec_ld_signed,
    input logic [DEC_TAG_WIDTH-1:0] i_dec_ld_tag[DEC_LOADS],
    input logic i_dec_st_valid,
    input vaddr_t i_dec_st_pc,
    input logic [DEC_TAG_WIDTH-1:0] i_dec_st_tag,

    // Prediction return, three cycles after the lookup
    output logic [DEC_LOADS-1:0] o_pred_valid,
    output logic [DEC_TAG_WIDTH-1:0] o_pred_tag[DEC_LOADS],
    output xlen_t o_pred_value[DEC_LOADS],

    // Dispatch
    output logic o_disp_ld_ready,
    output logic [LDQ_IDX_WIDTH-1:0] o_disp_ldq_idx[DEC_LOADS],
    input logic [DEC_LOADS-1:0] i_disp_ld_valid,
    input rob_id_t i_disp_ld_rob_id[DEC_LOADS],
    input logic [DEC_LOADS-1:0] i_disp_ld_has_dest,
    input ptag_t i_disp_ld_ptag[DEC_LOADS],
    input logic [SIZE_WIDTH-1:0] i_disp_ld_size[DEC_LOADS],
    input logic [DEC_LOADS-1:0] i_disp_ld_signed,
    input logic [ATOMIC_WIDTH-1:0] i_disp_ld_atomic[DEC_LOADS],
    input logic [AMO_OP_WIDTH-1:0] i_disp_ld_amo_op[DEC_LOADS],
    input logic [DEC_LOADS-1:0] i_disp_ld_aq,
    input logic [DEC_LOADS-1:0] i_disp_ld_rl,
    input vaddr_t i_disp_ld_pc[DEC_LOADS],
    input logic [DEC_TAG_WIDTH-1:0] i_disp_ld_dec_tag[DEC_LOADS],
    input logic [DEC_LOADS-1:0] i_disp_ld_pred_used,
    input xlen_t i_disp_ld_pred_value[DEC_LOADS],
    output logic o_disp_st_ready,
    output logic [STQ_IDX_WIDTH-1:0] o_disp_stq_idx,
    input logic i_disp_st_valid,
    input logic [DEC_LOADS-1:0] i_disp_st_older,
    input rob_id_t i_disp_st_rob_id,
    input logic [SIZE_WIDTH-1:0] i_disp_st_size,
    input logic [ATOMIC_WIDTH-1:0] i_disp_st_atomic,
    input logic [AMO_OP_WIDTH-1:0] i_disp_st_amo_op,
    input logic i_disp_st_aq,
    input logic i_disp_st_rl,
    input vaddr_t i_disp_st_pc,
    input logic [DEC_TAG_WIDTH-1:0] i_disp_st_dec_tag,

    // Load issue
    input logic [LD_PIPES-1:0] i_ld_issue_valid,
    output logic [LD_PIPES-1:0] o_ld_issue_ready,
    input logic [LDQ_IDX_WIDTH-1:0] i_ld_issue_ldq_idx[LD_PIPES],
    input xlen_t i_ld_issue_base[LD_PIPES],
    input logic [IMM_WIDTH-1:0] i_ld_issue_imm[LD_PIPES],
    input logic [SIZE_WIDTH-1:0] i_ld_issue_size[LD_PIPES],

    // Store address and store data issue
    input logic i_st_issue_valid,
    output logic o_st_issue_ready,
    input logic [STQ_IDX_WIDTH-1:0] i_st_issue_stq_idx,
    input xlen_t i_st_issue_base,
    input logic [IMM_WIDTH-1:0] i_st_issue_imm,
    input logic [SIZE_WIDTH-1:0] i_st_issue_size,
    input logic i_st_data_valid,
    output logic o_st_data_ready,
    input logic [STQ_IDX_WIDTH-1:0] i_st_data_stq_idx,
    input xlen_t i_st_data,

    // Load writeback with speculative wakeup
    output logic [LD_PIPES-1:0] o_wakeup_valid,
    output ptag_t o_wakeup_ptag[LD_PIPES],
    output logic [LD_PIPES-1:0] o_wb_valid,
    output logic [LD_PIPES-1:0] o_wb_cancel,
    output ptag_t o_wb_ptag[LD_PIPES],
    output rob_id_t o_wb_rob_id[LD_PIPES],
    output xlen_t o_wb_data[LD_PIPES],

    // Completion
    output logic [LD_PIPES-1:0] o_ld_cmpl_valid,
    output rob_id_t o_ld_cmpl_rob_id[LD_PIPES],
    output logic [LD_PIPES-1:0] o_ld_cmpl_exc,
    output logic [EXC_CAUSE_WIDTH-1:0] o_ld_cmpl_cause[LD_PIPES],
    output xlen_t o_ld_cmpl_tval[LD_PIPES],
    output logic [LD_PIPES-1:0] o_ld_cmpl_flush_younger,
    output logic o_st_cmpl_valid,
    output rob_id_t o_st_cmpl_rob_id,
    output logic o_st_cmpl_exc,
    output logic [EXC_CAUSE_WIDTH-1:0] o_st_cmpl_cause,
    output xlen_t o_st_cmpl_tval,
    output logic o_head_cmpl_valid,
    output rob_id_t o_head_cmpl_rob_id,
    output logic o_head_cmpl_exc,
    output logic [EXC_CAUSE_WIDTH-1:0] o_head_cmpl_cause,
    output xlen_t o_head_cmpl_tval,
    output logic o_head_started,
    output rob_id_t o_head_started_rob_id,

    // Flush request from the LSU, flush from the core
    output logic o_flush_req_valid,
    output rob_id_t o_flush_req_rob_id,
    input logic i_flush_valid,
    input rob_id_t i_flush_rob_id,
    input logic i_flush_inclusive,

    // Commit and ROB head
    input logic [LD_PIPES-1:0] i_commit_ld_valid,
    input logic i_commit_st_valid,
    output logic o_commit_st_ready,
    input rob_id_t i_rob_head,

    // Translation and privilege control
    input xlen_t i_satp,
    input logic [PRIV_WIDTH-1:0] i_priv,
    input logic i_sum,
    input logic i_mxr,
    input logic i_sfence_valid,
    input logic i_sfence_rs1_valid,
    input vaddr_t i_sfence_vaddr,
    input logic i_sfence_rs2_valid,
    input logic [ASID_WIDTH-1:0] i_sfence_asid,

    // Register access
    input logic i_reg_valid,
    input logic i_reg_write,
    input logic [REG_ADDR_WIDTH-1:0] i_reg_addr,
    input xlen_t i_reg_wdata,
    output logic o_reg_ready,
    output logic o_reg_rvalid,
    output xlen_t o_reg_rdata,

    // Status and interrupt
    output logic o_store_path_empty,
    output logic o_err_irq,

    // L2 TLB
    output logic o_ptw_req_valid,
    input logic i_ptw_req_ready,
    output logic [TLB_MISS_ID_WIDTH-1:0] o_ptw_req_id,
    output logic [VPN_WIDTH-1:0] o_ptw_req_vpn,
    input logic i_ptw_rsp_valid,
    input logic [TLB_MISS_ID_WIDTH-1:0] i_ptw_rsp_id,
    input logic i_ptw_rsp_page_fault,
    input logic i_ptw_rsp_access_fault,
    input logic [PPN_WIDTH-1:0] i_ptw_rsp_ppn,
    input logic [gl_agu_pkg::PTE_LEVEL_WIDTH-1:0] i_ptw_rsp_level,
    input logic [gl_agu_pkg::PTE_PERM_WIDTH-1:0] i_ptw_rsp_perm,

    // L2 request channel
    output logic o_l2_req_valid,
    output logic [L2_REQ_OP_WIDTH-1:0] o_l2_req_op,
    output logic [L2_TXN_ID_WIDTH-1:0] o_l2_req_id,
    output paddr_t o_l2_req_addr,
    output colour_t o_l2_req_colour,
    output logic [SIZE_WIDTH-1:0] o_l2_req_size,
    output xlen_t o_l2_req_wdata,
    output byte_mask_t o_l2_req_wmask,
    input logic i_l2_req_credit,

    // L2 response channel
    input logic i_l2_rsp_valid,
    input logic [L2_RSP_OP_WIDTH-1:0] i_l2_rsp_op,
    input logic [L2_TXN_ID_WIDTH-1:0] i_l2_rsp_id,
    input logic [LINE_STATE_WIDTH-1:0] i_l2_rsp_state,
    input logic i_l2_rsp_error,
    input logic i_l2_rsp_beat,
    input beat_data_t i_l2_rsp_data,
    output logic o_l2_rsp_credit,

    // L2 snoop channel
    input logic i_l2_snp_valid,
    input logic i_l2_snp_op,
    input logic [SNP_ID_WIDTH-1:0] i_l2_snp_id,
    input line_addr_t i_l2_snp_line,
    input colour_t i_l2_snp_colour,
    output logic o_l2_snp_credit,

    // L2 data channel
    output logic o_l2_dat_valid,
    output logic [L2_DAT_OP_WIDTH-1:0] o_l2_dat_op,
    output logic [L2_TXN_ID_WIDTH-1:0] o_l2_dat_id,
    output logic [LINE_STATE_WIDTH-1:0] o_l2_dat_state,
    output logic o_l2_dat_beat,
    output beat_data_t o_l2_dat_data,
    input logic i_l2_dat_wb_credit,
    input logic i_l2_dat_snp_credit
);

  // Dispatch records
  ld_disp_t disp_ld[DEC_LOADS];
  st_disp_t disp_st;
  stq_ptr_t stq_tail;
  stq_ptr_t disp_stq_ptr[DEC_LOADS];
  logic ldq_disp_ready;
  logic stq_disp_ready;

  for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_disp_lane
    assign disp_ld[lane] = '{
            rob_id: i_disp_ld_rob_id[lane],
            has_dest: i_disp_ld_has_dest[lane],
            ptag: i_disp_ld_ptag[lane],
            size: mem_size_e'(i_disp_ld_size[lane]),
            is_signed: i_disp_ld_signed[lane],
            atomic: atomic_kind_e'(i_disp_ld_atomic[lane]),
            amo_op: amo_op_e'(i_disp_ld_amo_op[lane]),
            aq: i_disp_ld_aq[lane],
            rl: i_disp_ld_rl[lane],
            pc: i_disp_ld_pc[lane],
            dec_tag: i_disp_ld_dec_tag[lane],
            pred_used: i_disp_ld_pred_used[lane] && VP_EN,
            pred_value: i_disp_ld_pred_value[lane]
        };

    // Stores older than the load lie before this STQ position
    assign disp_stq_ptr[lane] = (i_disp_st_valid && i_disp_st_older[lane]) ? stq_ptr_inc(
        stq_tail
    ) : stq_tail;
  end

  assign disp_st = '{
          rob_id: i_disp_st_rob_id,
          size: mem_size_e'(i_disp_st_size),
          atomic: atomic_kind_e'(i_disp_st_atomic),
          amo_op: amo_op_e'(i_disp_st_amo_op),
          aq: i_disp_st_aq,
          rl: i_disp_st_rl,
          pc: i_disp_st_pc
      };

  assign o_disp_ld_ready = ldq_disp_ready;
  assign o_disp_st_ready = stq_disp_ready;

  // Load pipes between units
  mem_size_e ld_issue_size[LD_PIPES];
  logic [LD_PIPES-1:0] replay_valid;
  logic [LD_PIPES-1:0] replay_ready;
  logic [LDQ_IDX_WIDTH-1:0] replay_ldq_idx[LD_PIPES];
  vaddr_t replay_va[LD_PIPES];
  mem_size_e replay_size[LD_PIPES];
  logic [LD_PIPES-1:0] replay_from_fill;
  logic [LD_PIPES-1:0] ls0_from_fill;
  dc_ls0_req_t ls0_dc_req[LD_PIPES];
  logic [LD_PIPES-1:0] ls0_valid;
  logic [LD_PIPES-1:0] ls0_prefetch;
  logic [LDQ_IDX_WIDTH-1:0] ls0_ldq_idx[LD_PIPES];
  logic [LD_PIPES-1:0] ls1_valid;
  vaddr_t ls1_va[LD_PIPES];
  mem_size_e ls1_size[LD_PIPES];
  stq_ptr_t ls1_stq_ptr[LD_PIPES];
  ls2_t ls2[LD_PIPES];
  logic [XLEN-VA_WIDTH-1:0] ls2_va_high[LD_PIPES];
  dc_ls3_t dc_ls3[LD_PIPES];
  stq_fwd_t stq_fwd[LD_PIPES];
  fwd_t sbuf_fwd[LD_PIPES];
  miss_req_t ldq_miss[LD_PIPES];
  miss_req_t ls3_miss[LD_PIPES];
  logic [LD_PIPES-1:0] miss_rsp_valid;
  miss_rsp_t miss_rsp[LD_PIPES];

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_issue_size
    assign ld_issue_size[pipe] = mem_size_e'(i_ld_issue_size[pipe]);
  end

  // Store-address pipe
  logic st_replay_valid;
  logic st_replay_ready;
  logic [STQ_IDX_WIDTH-1:0] st_replay_stq_idx;
  vaddr_t st_replay_va;
  mem_size_e st_replay_size;
  st_ls2_t st_ls2;
  logic [XLEN-VA_WIDTH-1:0] st_ls2_va_high;
  logic tlb_wake;

  // Wake events and ordering
  fill_done_t fill_done;
  logic miss_wake;
  logic st_data_wake_valid;
  logic [STQ_IDX_WIDTH-1:0] st_data_wake_idx;
  logic st_addr_wake_valid;
  logic [STQ_IDX_WIDTH-1:0] st_addr_wake_idx;
  st_search_t st_search;
  line_left_t line_left;

  // Store path
  logic sbuf_write_valid;
  sbuf_write_t sbuf_write;
  logic sbuf_write_ready;
  logic stq_empty;
  logic sbuf_empty;
  logic ldq_empty;
  vt_update_t vt_update;

  // Drain and pins
  logic drain_lookup_valid;
  line_addr_t drain_lookup_line;
  colour_t drain_lookup_colour;
  logic drain_lookup_grant;
  logic drain_lookup_rsp_valid;
  logic drain_lookup_rsp_hit;
  dc_way_t drain_lookup_rsp_way;
  line_state_e drain_lookup_rsp_state;
  logic drain_bank_valid;
  logic drain_bank_write;
  logic drain_bank_urgent;
  dc_set_t drain_bank_set;
  dc_way_t drain_bank_way;
  dc_bank_t drain_bank_bank;
  xlen_t drain_bank_wdata;
  logic drain_bank_grant;
  logic drain_bank_wr_ok;
  logic drain_rdata_valid;
  xlen_t drain_rdata;
  logic [SBUF_LINES-1:0] pin_valid;
  dc_set_t pin_set[SBUF_LINES];
  dc_way_t pin_way[SBUF_LINES];

  // Ownership requests
  logic own_valid;
  line_addr_t own_line;
  colour_t own_colour;
  logic own_upgrade;
  dc_way_t own_way;
  logic own_ready;
  mshr_id_t own_mshr_id;
  logic own_waits;
  logic own_claimed;
  logic own_claim_live;
  logic own_held;
  logic own_atomic;
  logic own_error_taken;
  logic own_next_valid;
  line_addr_t own_next_line;
  colour_t own_next_colour;
  logic own_next_upgrade;
  dc_way_t own_next_way;

  // Between the cache and the MSHRs
  dc_set_t victim_set[VICTIM_REQS];
  logic [VICTIM_REQS-1:0] victim_valid;
  dc_way_t victim_way[VICTIM_REQS];
  line_state_e victim_state[VICTIM_REQS];
  logic alloc_valid;
  dc_set_t alloc_set;
  dc_way_t alloc_way;
  logic alloc_writeback;
  wbb_id_t alloc_wbb_id;
  logic victim_data_valid;
  wbb_id_t victim_data_wbb_id;
  line_data_t victim_data;
  dc_tag_t victim_data_tag;
  logic [MSHR_NUM-1:0] mshr_way_valid;
  dc_set_t mshr_way_set[MSHR_NUM];
  dc_way_t mshr_way_way[MSHR_NUM];
  fill_t fill;
  logic fill_no_data;
  logic fill_next_valid;
  mshr_id_t fill_next_mshr_id;
  logic fill_next_beat;
  logic fill_next_last;
  logic fill_next_no_data;
  logic [MSHR_ID_WIDTH:0] mshr_busy_count;
  logic dc_snp_valid;
  l2_snp_op_e dc_snp_op;
  line_addr_t dc_snp_line;
  colour_t dc_snp_colour;
  logic dc_snp_ready;
  logic dc_snp_rsp_valid;
  line_state_e dc_snp_rsp_state;
  logic dc_snp_rsp_has_data;
  line_data_t dc_snp_rsp_data;

  // MSHRs to the link
  logic link_req_valid;
  l2_req_t link_req;
  logic link_req_ready;
  logic link_rsp_next_valid;
  l2_rsp_op_e link_rsp_next_op;
  logic [L2_TXN_ID_WIDTH-1:0] link_rsp_next_id;
  logic link_rsp_next_beat;
  logic link_rsp_next_error;
  logic link_rsp_valid;
  l2_rsp_t link_rsp;
  logic link_snp_valid;
  l2_snp_t link_snp;
  logic link_snp_ready;
  logic link_dat_valid;
  l2_dat_t link_dat;
  logic link_dat_ready;
  l2_req_t l2_req;
  l2_rsp_t l2_rsp;
  l2_snp_t l2_snp;
  l2_dat_t l2_dat;

  // Errors
  logic mshr_err_valid;
  paddr_t mshr_err_addr;
  l2_req_op_e mshr_err_op;
  logic mshr_protocol_err;
  logic l2if_protocol_err;
  logic sbuf_err_valid;
  paddr_t sbuf_err_addr;

  // Completion of loads
  exc_cause_e ld_cmpl_cause[LD_PIPES];
  exc_cause_e st_cmpl_cause;

  // Head accesses and the uncached port
  gl_sbuf_pkg::head_ld_t head_ld;
  gl_sbuf_pkg::head_st_t head_st;
  logic head_taken;
  logic head_done_valid;
  logic head_done_atomic;
  logic [LDQ_IDX_WIDTH-1:0] head_done_ldq_idx;
  logic head_wb_valid;
  ptag_t head_wb_ptag;
  rob_id_t head_wb_rob_id;
  xlen_t head_wb_data;
  logic head_wb_taken;
  logic head_wb_pipe;
  logic [LD_PIPES-1:0] wb_slot_busy;
  logic [LD_PIPES-1:0] ldq_wb_valid;
  ptag_t ldq_wb_ptag[LD_PIPES];
  rob_id_t ldq_wb_rob_id[LD_PIPES];
  xlen_t ldq_wb_data[LD_PIPES];
  exc_cause_e head_cmpl_cause;
  logic translate;
  logic nc_valid;
  logic nc_write;
  paddr_t nc_addr;
  mem_size_e nc_size;
  xlen_t nc_wdata;
  byte_mask_t nc_wmask;
  logic nc_ready;
  logic nc_rsp_valid;
  logic nc_rsp_error;
  xlen_t nc_rsp_data;
  logic resv_hold;
  line_addr_t resv_line;
  dc_set_t resv_set;
  dc_way_t resv_way;
  logic head_hold;
  line_addr_t head_line;
  logic snoop_check_valid;
  line_addr_t snoop_check_line;
  vt_update_t vt_update_amo;
  logic [STQ_DEPTH-1:0] stq_lr;
  logic [STQ_DEPTH-1:0] stq_atomic;
  logic [STQ_DEPTH-1:0] stq_vp_addr_valid;
  logic [STQ_DEPTH-1:0] stq_vp_addr_pending;
  logic [PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH] stq_vp_dw[STQ_DEPTH];
  logic [STQ_DEPTH-1:0] stq_vp_atomic;

  // Run-time enables
  logic vp_enable;
  logic vpf_enable;
  logic mdp_enable;

  // Store sets and ordering events
  logic [DEC_LOADS-1:0] disp_st_wait;
  logic [STQ_IDX_WIDTH-1:0] disp_st_wait_idx[DEC_LOADS];
  logic [DEC_LOADS-1:0] mdp_ld_block;
  gl_mdp_pkg::set_resolve_t st_set;
  logic violation_valid;
  logic [LDQ_IDX_WIDTH-1:0] violation_ldq_idx;
  logic [STQ_IDX_WIDTH-1:0] violation_stq_idx;
  logic exposed_flush;
  logic line_leave_pending;

  // Address table
  gl_at_pkg::at_lookup_info_t at_disp_info[DEC_LOADS];
  logic [DEC_LOADS-1:0] at_disp_fire;
  logic [LDQ_DEPTH-1:0] at_ldq_key_valid;
  gl_at_pkg::pc_key_t at_ldq_key[LDQ_DEPTH];
  logic [LDQ_DEPTH-1:0] at_ldq_key_hold;
  gl_at_pkg::at_train_t at_train[LD_PIPES];
  logic vt_fill_offered;
  vt_fill_t vt_fill;

  // Value table and prefetch engine
  logic [DEC_LOADS-1:0] vt_lookup_valid;
  vaddr_t vt_lookup_va[DEC_LOADS];
  logic [DEC_LOADS-1:0] vt_lookup_hit;
  xlen_t vt_lookup_data[DEC_LOADS];
  logic [DEC_LOADS-1:0] pf_cand_valid;
  vaddr_t pf_cand_va[DEC_LOADS];
  vt_fill_t vt_demand_fill;
  logic pf_valid;
  logic pf_ready;
  logic pf_held;
  vaddr_t pf_va;
  miss_req_t vpf_miss[LD_PIPES];
  logic vpf_evt_issued;
  logic [gl_vt_pkg::VPF_DROP_WIDTH-1:0] vpf_evt_dropped;
  logic [gl_vt_pkg::VPF_FILL_WIDTH-1:0] vpf_evt_filled;

  assign vt_demand_fill = vt_fill;

  // Translation and address generation
  gl_agu #(
      .PMA_MEM_BASE(PMA_MEM_BASE),
      .PMA_MEM_MASK(PMA_MEM_MASK),
      .PMA_IO_BASE (PMA_IO_BASE),
      .PMA_IO_MASK (PMA_IO_MASK)
  ) u_agu (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ld_issue_valid(i_ld_issue_valid),
      .o_ld_issue_ready(o_ld_issue_ready),
      .i_ld_issue_ldq_idx(i_ld_issue_ldq_idx),
      .i_ld_issue_base(i_ld_issue_base),
      .i_ld_issue_imm(i_ld_issue_imm),
      .i_ld_issue_size(ld_issue_size),
      .i_replay_valid(replay_valid),
      .o_replay_ready(replay_ready),
      .i_replay_ldq_idx(replay_ldq_idx),
      .i_replay_va(replay_va),
      .i_replay_size(replay_size),
      .i_replay_from_fill(replay_from_fill),
      .i_pf_valid(pf_valid),
      .o_pf_ready(pf_ready),
      .o_pf_held(pf_held),
      .i_pf_va(pf_va),
      .i_fill_next_valid(fill_next_valid),
      .i_fill_next_last(fill_next_last),
      .i_fill_next_no_data(fill_next_no_data),
      .o_ls0_dc_req(ls0_dc_req),
      .o_ls0_valid(ls0_valid),
      .o_ls0_prefetch(ls0_prefetch),
      .o_ls0_ldq_idx(ls0_ldq_idx),
      .o_ls0_from_fill(ls0_from_fill),
      .o_ls1_valid(ls1_valid),
      .o_ls1_va(ls1_va),
      .o_ls1_size(ls1_size),
      .o_ls2(ls2),
      .o_ls2_va_high(ls2_va_high),
      .i_st_issue_valid(i_st_issue_valid),
      .o_st_issue_ready(o_st_issue_ready),
      .i_st_issue_stq_idx(i_st_issue_stq_idx),
      .i_st_issue_base(i_st_issue_base),
      .i_st_issue_imm(i_st_issue_imm),
      .i_st_issue_size(mem_size_e'(i_st_issue_size)),
      .i_st_replay_valid(st_replay_valid),
      .o_st_replay_ready(st_replay_ready),
      .i_st_replay_stq_idx(st_replay_stq_idx),
      .i_st_replay_va(st_replay_va),
      .i_st_replay_size(st_replay_size),
      .i_st_lr(stq_lr),
      .i_st_atomic(stq_atomic),
      .o_st_ls2(st_ls2),
      .o_st_ls2_va_high(st_ls2_va_high),
      .o_tlb_wake(tlb_wake),
      .i_satp(i_satp),
      .i_priv(priv_e'(i_priv)),
      .i_sum(i_sum),
      .i_mxr(i_mxr),
      .i_sfence_valid(i_sfence_valid),
      .i_sfence_rs1_valid(i_sfence_rs1_valid),
      .i_sfence_vaddr(i_sfence_vaddr),
      .i_sfence_rs2_valid(i_sfence_rs2_valid),
      .i_sfence_asid(i_sfence_asid),
      .o_ptw_req_valid(o_ptw_req_valid),
      .i_ptw_req_ready(i_ptw_req_ready),
      .o_ptw_req_id(o_ptw_req_id),
      .o_ptw_req_vpn(o_ptw_req_vpn),
      .i_ptw_rsp_valid(i_ptw_rsp_valid),
      .i_ptw_rsp_id(i_ptw_rsp_id),
      .i_ptw_rsp_page_fault(i_ptw_rsp_page_fault),
      .i_ptw_rsp_access_fault(i_ptw_rsp_access_fault),
      .i_ptw_rsp_ppn(i_ptw_rsp_ppn),
      .i_ptw_rsp_level(i_ptw_rsp_level),
      .i_ptw_rsp_perm(i_ptw_rsp_perm)
  );

  // Load queue
  gl_ldq u_ldq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_disp_ready(ldq_disp_ready),
      .o_disp_idx(o_disp_ldq_idx),
      .i_disp_valid(i_disp_ld_valid),
      .i_disp(disp_ld),
      .i_disp_stq_ptr(disp_stq_ptr),
      .i_disp_st_wait(disp_st_wait),
      .i_disp_st_wait_idx(disp_st_wait_idx),
      .i_ls0_valid(ls0_valid),
      .i_ls0_prefetch(ls0_prefetch),
      .i_ls0_ldq_idx(ls0_ldq_idx),
      .o_ls1_stq_ptr(ls1_stq_ptr),
      .i_ls2(ls2),
      .i_ls2_va_high(ls2_va_high),
      .i_dc_ls3(dc_ls3),
      .i_stq_fwd(stq_fwd),
      .i_sbuf_fwd(sbuf_fwd),
      .o_ls3_miss(ldq_miss),
      .i_miss_rsp_valid(miss_rsp_valid),
      .i_miss_rsp(miss_rsp),
      .o_replay_valid(replay_valid),
      .i_replay_ready(replay_ready),
      .o_replay_ldq_idx(replay_ldq_idx),
      .o_replay_va(replay_va),
      .o_replay_size(replay_size),
      .o_replay_from_fill(replay_from_fill),
      .i_fill_next_valid(fill_next_valid),
      .i_fill_next_mshr_id(fill_next_mshr_id),
      .i_fill_next_beat(fill_next_beat),
      .i_fill_next_last(fill_next_last),
      .i_fill_next_no_data(fill_next_no_data),
      .i_fill_done(fill_done),
      .i_miss_wake(miss_wake),
      .i_tlb_wake(tlb_wake),
      .i_st_data_wake_valid(st_data_wake_valid),
      .i_st_data_wake_idx(st_data_wake_idx),
      .i_st_set(st_set),
      .o_wakeup_valid(o_wakeup_valid),
      .o_wakeup_ptag(o_wakeup_ptag),
      .o_wb_valid(ldq_wb_valid),
      .o_wb_cancel(o_wb_cancel),
      .o_wb_ptag(ldq_wb_ptag),
      .o_wb_rob_id(ldq_wb_rob_id),
      .o_wb_data(ldq_wb_data),
      .o_cmpl_valid(o_ld_cmpl_valid),
      .o_cmpl_rob_id(o_ld_cmpl_rob_id),
      .o_cmpl_exc(o_ld_cmpl_exc),
      .o_cmpl_cause(ld_cmpl_cause),
      .o_cmpl_tval(o_ld_cmpl_tval),
      .o_cmpl_flush_younger(o_ld_cmpl_flush_younger),
      .i_st_search(st_search),
      .i_line_left(line_left),
      .o_flush_req_valid(o_flush_req_valid),
      .o_flush_req_rob_id(o_flush_req_rob_id),
      .i_line_leave_pending(line_leave_pending),
      .o_violation_valid(violation_valid),
      .o_violation_ldq_idx(violation_ldq_idx),
      .o_violation_stq_idx(violation_stq_idx),
      .o_exposed_flush(exposed_flush),
      .i_flush_valid(i_flush_valid),
      .i_flush_rob_id(i_flush_rob_id),
      .i_flush_inclusive(i_flush_inclusive),
      .i_rob_head(i_rob_head),
      .i_commit_valid(i_commit_ld_valid),
      .o_head(head_ld),
      .i_head_done_valid(head_done_valid),
      .i_head_done_idx(head_done_ldq_idx),
      .o_wb_slot_busy(wb_slot_busy),
      .i_disp_at(at_disp_info),
      .o_at_key_valid(at_ldq_key_valid),
      .o_at_key(at_ldq_key),
      .o_at_key_hold(at_ldq_key_hold),
      .o_at_train(at_train),
      .o_vt_fill_offered(vt_fill_offered),
      .o_vt_fill(vt_fill),
      .o_empty(ldq_empty)
  );

  // Head writeback on a pipe with a free slot
  assign head_wb_pipe  = wb_slot_busy[0];
  assign head_wb_taken = head_wb_valid && !(&wb_slot_busy);

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_wb
    logic head_here;
    assign head_here = head_wb_taken && (head_wb_pipe == 1'(pipe));
    assign o_wb_valid[pipe] = ldq_wb_valid[pipe] || head_here;
    assign o_wb_ptag[pipe] = head_here ? head_wb_ptag : ldq_wb_ptag[pipe];
    assign o_wb_rob_id[pipe] = head_here ? head_wb_rob_id : ldq_wb_rob_id[pipe];
    assign o_wb_data[pipe] = head_here ? head_wb_data : ldq_wb_data[pipe];
  end

  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_ld_cause
    assign o_ld_cmpl_cause[pipe] = ld_cmpl_cause[pipe];
  end

  // Store queue
  gl_stq u_stq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_disp_ready(stq_disp_ready),
      .o_disp_idx(o_disp_stq_idx),
      .o_tail(stq_tail),
      .i_disp_valid(i_disp_st_valid),
      .i_disp(disp_st),
      .i_st_ls2(st_ls2),
      .i_st_ls2_va_high(st_ls2_va_high),
      .o_st_replay_valid(st_replay_valid),
      .i_st_replay_ready(st_replay_ready),
      .o_st_replay_stq_idx(st_replay_stq_idx),
      .o_st_replay_va(st_replay_va),
      .o_st_replay_size(st_replay_size),
      .i_tlb_wake(tlb_wake),
      .i_data_valid(i_st_data_valid),
      .o_data_ready(o_st_data_ready),
      .i_data_stq_idx(i_st_data_stq_idx),
      .i_data(i_st_data),
      .i_ls1_valid(ls1_valid),
      .i_ls1_va(ls1_va),
      .i_ls1_size(ls1_size),
      .i_ls1_stq_ptr(ls1_stq_ptr),
      .i_ls2(ls2),
      .o_ls3_fwd(stq_fwd),
      .o_data_wake_valid(st_data_wake_valid),
      .o_data_wake_idx(st_data_wake_idx),
      .o_addr_wake_valid(st_addr_wake_valid),
      .o_addr_wake_idx(st_addr_wake_idx),
      .o_cmpl_valid(o_st_cmpl_valid),
      .o_cmpl_rob_id(o_st_cmpl_rob_id),
      .o_cmpl_exc(o_st_cmpl_exc),
      .o_cmpl_cause(st_cmpl_cause),
      .o_cmpl_tval(o_st_cmpl_tval),
      .o_st_search(st_search),
      .o_head(head_st),
      .o_lr(stq_lr),
      .o_atomic(stq_atomic),
      .o_vp_addr_valid(stq_vp_addr_valid),
      .o_vp_addr_pending(stq_vp_addr_pending),
      .o_vp_dw(stq_vp_dw),
      .o_vp_atomic(stq_vp_atomic),
      .i_head_taken(head_taken),
      .i_head_done(head_done_atomic),
      .i_commit_valid(i_commit_st_valid),
      .o_commit_ready(o_commit_st_ready),
      .o_sbuf_valid(sbuf_write_valid),
      .o_sbuf_write(sbuf_write),
      .i_sbuf_ready(sbuf_write_ready),
      .i_flush_valid(i_flush_valid),
      .i_flush_rob_id(i_flush_rob_id),
      .i_flush_inclusive(i_flush_inclusive),
      .i_rob_head(i_rob_head),
      .o_empty(stq_empty)
  );

  assign o_st_cmpl_cause = st_cmpl_cause;

  // Store-set predictor
  if (MDP_EN) begin : g_mdp
    gl_mdp #(
        .CLEAR_PERIOD(MDP_CLEAR_PERIOD)
    ) u_mdp (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_enable(mdp_enable),
        .i_dec_ld_valid(i_dec_ld_valid),
        .i_dec_ld_pc(i_dec_ld_pc),
        .i_dec_ld_tag(i_dec_ld_tag),
        .i_dec_st_valid(i_dec_st_valid),
        .i_dec_st_pc(i_dec_st_pc),
        .i_dec_st_tag(i_dec_st_tag),
        .o_ld_block(mdp_ld_block),
        .i_disp_ld_valid(i_disp_ld_valid & {DEC_LOADS{ldq_disp_ready}}),
        .i_disp_ld_pc(i_disp_ld_pc),
        .i_disp_ld_tag(i_disp_ld_dec_tag),
        .i_disp_ldq_idx(o_disp_ldq_idx),
        .i_disp_st_valid(i_disp_st_valid && stq_disp_ready),
        .i_disp_st_older(i_disp_st_older),
        .i_disp_st_pc(i_disp_st_pc),
        .i_disp_st_tag(i_disp_st_dec_tag),
        .i_disp_stq_idx(o_disp_stq_idx),
        .i_disp_st_rob_id(i_disp_st_rob_id),
        .o_disp_ld_wait(disp_st_wait),
        .o_disp_ld_wait_idx(disp_st_wait_idx),
        .i_st_addr_wake_valid(st_addr_wake_valid),
        .i_st_addr_wake_idx(st_addr_wake_idx),
        .o_st_set(st_set),
        .i_violation_valid(violation_valid),
        .i_violation_ldq_idx(violation_ldq_idx),
        .i_violation_stq_idx(violation_stq_idx),
        .i_flush_valid(i_flush_valid),
        .i_flush_rob_id(i_flush_rob_id),
        .i_flush_inclusive(i_flush_inclusive),
        .i_rob_head(i_rob_head)
    );
  end else begin : g_no_mdp
    // Loads never wait, and violations still flush
    assign mdp_ld_block = '0;
    assign disp_st_wait = '0;
    assign st_set = '{resolved: '1, wake_valid: 1'b0, wake_idx: '0};
    for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_lane
      assign disp_st_wait_idx[lane] = '0;
    end

    // The training pair and the address wake have no user in this build
    logic unused_violation;
    assign unused_violation = ^{violation_ldq_idx, violation_stq_idx, st_addr_wake_valid,
                                st_addr_wake_idx};
  end

  // Committed store buffer
  gl_sbuf u_sbuf (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_write_valid(sbuf_write_valid),
      .i_write(sbuf_write),
      .o_write_ready(sbuf_write_ready),
      .i_ls2(ls2),
      .o_ls3_fwd(sbuf_fwd),
      .o_drain_lookup_valid(drain_lookup_valid),
      .o_drain_lookup_line(drain_lookup_line),
      .o_drain_lookup_colour(drain_lookup_colour),
      .i_drain_lookup_grant(drain_lookup_grant),
      .i_drain_lookup_rsp_valid(drain_lookup_rsp_valid),
      .i_drain_lookup_rsp_hit(drain_lookup_rsp_hit),
      .i_drain_lookup_rsp_way(drain_lookup_rsp_way),
      .i_drain_lookup_rsp_state(drain_lookup_rsp_state),
      .o_drain_bank_valid(drain_bank_valid),
      .o_drain_bank_write(drain_bank_write),
      .o_drain_bank_urgent(drain_bank_urgent),
      .o_drain_bank_set(drain_bank_set),
      .o_drain_bank_way(drain_bank_way),
      .o_drain_bank_bank(drain_bank_bank),
      .o_drain_bank_wdata(drain_bank_wdata),
      .i_drain_bank_grant(drain_bank_grant),
      .i_drain_bank_wr_ok(drain_bank_wr_ok),
      .i_drain_rdata_valid(drain_rdata_valid),
      .i_drain_rdata(drain_rdata),
      .o_pin_valid(pin_valid),
      .o_pin_set(pin_set),
      .o_pin_way(pin_way),
      .o_own_valid(own_valid),
      .o_own_line(own_line),
      .o_own_colour(own_colour),
      .o_own_upgrade(own_upgrade),
      .o_own_way(own_way),
      .o_own_held(own_held),
      .o_own_atomic(own_atomic),
      .o_own_error_taken(own_error_taken),
      .i_own_ready(own_ready),
      .i_own_mshr_id(own_mshr_id),
      .i_own_waits(own_waits),
      .i_own_claimed(own_claimed),
      .o_own_claim_live(own_claim_live),
      .o_own_next_valid(own_next_valid),
      .o_own_next_line(own_next_line),
      .o_own_next_colour(own_next_colour),
      .o_own_next_upgrade(own_next_upgrade),
      .o_own_next_way(own_next_way),
      .i_fill_done(fill_done),
      .i_line_left(line_left),
      .i_tag_write_valid(fill.valid && fill.last && !fill_no_data),
      .i_tag_write_line({fill.tag, fill.set[PAGE_OFFSET_WIDTH-LINE_OFFSET_WIDTH-1:0]}),
      .o_vt_update(vt_update),
      .o_vt_update_amo(vt_update_amo),
      .i_head_ld(head_ld),
      .i_head_st(head_st),
      .i_rob_head(i_rob_head),
      .i_flush_valid(i_flush_valid),
      .i_flush_rob_id(i_flush_rob_id),
      .i_flush_inclusive(i_flush_inclusive),
      .i_translate(translate),
      .o_head_taken(head_taken),
      .o_head_started(o_head_started),
      .o_head_started_rob_id(o_head_started_rob_id),
      .o_head_cmpl_valid(o_head_cmpl_valid),
      .o_head_cmpl_rob_id(o_head_cmpl_rob_id),
      .o_head_cmpl_exc(o_head_cmpl_exc),
      .o_head_cmpl_cause(head_cmpl_cause),
      .o_head_cmpl_tval(o_head_cmpl_tval),
      .o_head_wb_valid(head_wb_valid),
      .o_head_wb_ptag(head_wb_ptag),
      .o_head_wb_rob_id(head_wb_rob_id),
      .o_head_wb_data(head_wb_data),
      .i_head_wb_taken(head_wb_taken),
      .o_head_done_valid(head_done_valid),
      .o_head_done_atomic(head_done_atomic),
      .o_head_done_ldq_idx(head_done_ldq_idx),
      .o_nc_valid(nc_valid),
      .o_nc_write(nc_write),
      .o_nc_addr(nc_addr),
      .o_nc_size(nc_size),
      .o_nc_wdata(nc_wdata),
      .o_nc_wmask(nc_wmask),
      .i_nc_ready(nc_ready),
      .i_nc_rsp_valid(nc_rsp_valid),
      .i_nc_rsp_error(nc_rsp_error),
      .i_nc_rsp_data(nc_rsp_data),
      .i_snoop_check_valid(snoop_check_valid),
      .i_snoop_check_line(snoop_check_line),
      .o_resv_hold(resv_hold),
      .o_resv_line(resv_line),
      .o_resv_set(resv_set),
      .o_resv_way(resv_way),
      .o_head_hold(head_hold),
      .o_head_line(head_line),
      .o_err_valid(sbuf_err_valid),
      .o_err_addr(sbuf_err_addr),
      .o_empty(sbuf_empty)
  );

  // L1 data cache
  gl_dc u_dc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ls0_req(ls0_dc_req),
      .i_ls0_from_fill(ls0_from_fill),
      .i_ls0_prefetch(ls0_prefetch),
      .i_ls2(ls2),
      .o_ls3(dc_ls3),
      .i_drain_lookup_valid(drain_lookup_valid),
      .i_drain_lookup_line(drain_lookup_line),
      .i_drain_lookup_colour(drain_lookup_colour),
      .o_drain_lookup_grant(drain_lookup_grant),
      .o_drain_lookup_rsp_valid(drain_lookup_rsp_valid),
      .o_drain_lookup_rsp_hit(drain_lookup_rsp_hit),
      .o_drain_lookup_rsp_way(drain_lookup_rsp_way),
      .o_drain_lookup_rsp_state(drain_lookup_rsp_state),
      .i_drain_bank_valid(drain_bank_valid),
      .i_drain_bank_write(drain_bank_write),
      .i_drain_bank_urgent(drain_bank_urgent),
      .i_drain_bank_set(drain_bank_set),
      .i_drain_bank_way(drain_bank_way),
      .i_drain_bank_bank(drain_bank_bank),
      .i_drain_bank_wdata(drain_bank_wdata),
      .o_drain_bank_grant(drain_bank_grant),
      .o_drain_bank_wr_ok(drain_bank_wr_ok),
      .o_drain_rdata_valid(drain_rdata_valid),
      .o_drain_rdata(drain_rdata),
      .i_pin_valid(pin_valid),
      .i_pin_set(pin_set),
      .i_pin_way(pin_way),
      .i_resv_hold(resv_hold),
      .i_resv_set(resv_set),
      .i_resv_way(resv_way),
      .i_victim_set(victim_set),
      .o_victim_valid(victim_valid),
      .o_victim_way(victim_way),
      .o_victim_state(victim_state),
      .i_alloc_valid(alloc_valid),
      .i_alloc_set(alloc_set),
      .i_alloc_way(alloc_way),
      .i_alloc_writeback(alloc_writeback),
      .i_alloc_wbb_id(alloc_wbb_id),
      .o_victim_data_valid(victim_data_valid),
      .o_victim_data_wbb_id(victim_data_wbb_id),
      .o_victim_data_tag(victim_data_tag),
      .o_victim_data(victim_data),
      .i_mshr_way_valid(mshr_way_valid),
      .i_mshr_way_set(mshr_way_set),
      .i_mshr_way_way(mshr_way_way),
      .i_fill(fill),
      .i_fill_no_data(fill_no_data),
      .i_snp_valid(dc_snp_valid),
      .i_snp_op(dc_snp_op),
      .i_snp_line(dc_snp_line),
      .i_snp_colour(dc_snp_colour),
      .o_snp_ready(dc_snp_ready),
      .o_snp_rsp_valid(dc_snp_rsp_valid),
      .o_snp_rsp_state(dc_snp_rsp_state),
      .o_snp_rsp_has_data(dc_snp_rsp_has_data),
      .o_snp_rsp_data(dc_snp_rsp_data),
      .o_line_left(line_left),
      .o_line_leave_pending(line_leave_pending)
  );

  // Misses, write-backs and snoops
  gl_mshr u_mshr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ls2(ls2),
      .i_ls3_miss(ls3_miss),
      .o_miss_rsp_valid(miss_rsp_valid),
      .o_miss_rsp(miss_rsp),
      .i_own_valid(own_valid),
      .i_own_line(own_line),
      .i_own_colour(own_colour),
      .i_own_upgrade(own_upgrade),
      .i_own_way(own_way),
      .i_own_held(own_held),
      .i_own_atomic(own_atomic),
      .i_own_error_taken(own_error_taken),
      .o_own_ready(own_ready),
      .o_own_mshr_id(own_mshr_id),
      .o_own_waits(own_waits),
      .o_own_claimed(own_claimed),
      .i_own_claim_live(own_claim_live),
      .i_own_next_valid(own_next_valid),
      .i_own_next_line(own_next_line),
      .i_own_next_colour(own_next_colour),
      .i_own_next_upgrade(own_next_upgrade),
      .i_own_next_way(own_next_way),
      .i_nc_valid(nc_valid),
      .i_nc_write(nc_write),
      .i_nc_addr(nc_addr),
      .i_nc_size(nc_size),
      .i_nc_wdata(nc_wdata),
      .i_nc_wmask(nc_wmask),
      .o_nc_ready(nc_ready),
      .o_nc_rsp_valid(nc_rsp_valid),
      .o_nc_rsp_error(nc_rsp_error),
      .o_nc_rsp_data(nc_rsp_data),
      .o_victim_set(victim_set),
      .i_victim_valid(victim_valid),
      .i_victim_way(victim_way),
      .i_victim_state(victim_state),
      .o_alloc_valid(alloc_valid),
      .o_alloc_set(alloc_set),
      .o_alloc_way(alloc_way),
      .o_alloc_writeback(alloc_writeback),
      .o_alloc_wbb_id(alloc_wbb_id),
      .i_victim_data_valid(victim_data_valid),
      .i_victim_data_wbb_id(victim_data_wbb_id),
      .i_victim_data_tag(victim_data_tag),
      .i_victim_data(victim_data),
      .o_mshr_way_valid(mshr_way_valid),
      .o_mshr_way_set(mshr_way_set),
      .o_mshr_way_way(mshr_way_way),
      .o_fill(fill),
      .o_fill_no_data(fill_no_data),
      .o_fill_next_valid(fill_next_valid),
      .o_fill_next_mshr_id(fill_next_mshr_id),
      .o_fill_next_beat(fill_next_beat),
      .o_fill_next_last(fill_next_last),
      .o_fill_next_no_data(fill_next_no_data),
      .o_fill_done(fill_done),
      .o_miss_wake(miss_wake),
      .o_busy_count(mshr_busy_count),
      .o_snp_valid(dc_snp_valid),
      .o_snp_op(dc_snp_op),
      .o_snp_line(dc_snp_line),
      .o_snp_colour(dc_snp_colour),
      .i_snp_ready(dc_snp_ready),
      .i_snp_rsp_valid(dc_snp_rsp_valid),
      .i_snp_rsp_state(dc_snp_rsp_state),
      .i_snp_rsp_has_data(dc_snp_rsp_has_data),
      .i_snp_rsp_data(dc_snp_rsp_data),
      .i_resv_hold(resv_hold),
      .i_resv_line(resv_line),
      .i_head_hold(head_hold),
      .i_head_line(head_line),
      .o_snoop_check_valid(snoop_check_valid),
      .o_snoop_check_line(snoop_check_line),
      .o_req_valid(link_req_valid),
      .o_req(link_req),
      .i_req_ready(link_req_ready),
      .i_rsp_next_valid(link_rsp_next_valid),
      .i_rsp_next_op(link_rsp_next_op),
      .i_rsp_next_id(link_rsp_next_id),
      .i_rsp_next_beat(link_rsp_next_beat),
      .i_rsp_next_error(link_rsp_next_error),
      .i_rsp_valid(link_rsp_valid),
      .i_rsp(link_rsp),
      .i_snp_msg_valid(link_snp_valid),
      .i_snp_msg(link_snp),
      .o_snp_msg_ready(link_snp_ready),
      .o_dat_valid(link_dat_valid),
      .o_dat(link_dat),
      .i_dat_ready(link_dat_ready),
      .o_err_valid(mshr_err_valid),
      .o_err_addr(mshr_err_addr),
      .o_err_op(mshr_err_op),
      .o_protocol_err(mshr_protocol_err)
  );

  // L2 channels
  assign l2_rsp = '{
          op: l2_rsp_op_e'(i_l2_rsp_op),
          id: i_l2_rsp_id,
          state: line_state_e'(i_l2_rsp_state),
          error: i_l2_rsp_error,
          beat: i_l2_rsp_beat,
          data: i_l2_rsp_data
      };
  assign l2_snp = '{
          op: l2_snp_op_e'(i_l2_snp_op),
          id: i_l2_snp_id,
          line: i_l2_snp_line,
          colour: i_l2_snp_colour
      };

  gl_l2if u_l2if (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req_valid(link_req_valid),
      .i_req(link_req),
      .o_req_ready(link_req_ready),
      .o_rsp_next_valid(link_rsp_next_valid),
      .o_rsp_next_op(link_rsp_next_op),
      .o_rsp_next_id(link_rsp_next_id),
      .o_rsp_next_beat(link_rsp_next_beat),
      .o_rsp_next_error(link_rsp_next_error),
      .o_rsp_valid(link_rsp_valid),
      .o_rsp(link_rsp),
      .o_snp_valid(link_snp_valid),
      .o_snp(link_snp),
      .i_snp_ready(link_snp_ready),
      .i_dat_valid(link_dat_valid),
      .i_dat(link_dat),
      .o_dat_ready(link_dat_ready),
      .o_l2_req_valid(o_l2_req_valid),
      .o_l2_req(l2_req),
      .i_l2_req_credit(i_l2_req_credit),
      .i_l2_rsp_valid(i_l2_rsp_valid),
      .i_l2_rsp(l2_rsp),
      .o_l2_rsp_credit(o_l2_rsp_credit),
      .i_l2_snp_valid(i_l2_snp_valid),
      .i_l2_snp(l2_snp),
      .o_l2_snp_credit(o_l2_snp_credit),
      .o_l2_dat_valid(o_l2_dat_valid),
      .o_l2_dat(l2_dat),
      .i_l2_dat_wb_credit(i_l2_dat_wb_credit),
      .i_l2_dat_snp_credit(i_l2_dat_snp_credit),
      .o_protocol_err(l2if_protocol_err)
  );

  assign o_l2_req_op = l2_req.op;
  assign o_l2_req_id = l2_req.id;
  assign o_l2_req_addr = l2_req.addr;
  assign o_l2_req_colour = l2_req.colour;
  assign o_l2_req_size = l2_req.size;
  assign o_l2_req_wdata = l2_req.wdata;
  assign o_l2_req_wmask = l2_req.wmask;
  assign o_l2_dat_op = l2_dat.op;
  assign o_l2_dat_id = l2_dat.id;
  assign o_l2_dat_state = l2_dat.state;
  assign o_l2_dat_beat = l2_dat.beat;
  assign o_l2_dat_data = l2_dat.data;

  // Context changes (satp, SFENCE.VMA and privilege) for the value table and prefetch engine
  logic context_change;

  if (AT_EN) begin : g_context
    logic context_active_r;
    xlen_t context_satp_r;
    logic [PRIV_WIDTH-1:0] context_priv_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        context_active_r <= 1'b0;
        context_satp_r   <= '0;
        context_priv_r   <= PRIV_M;
      end else begin
        context_active_r <= 1'b1;
        context_satp_r   <= i_satp;
        context_priv_r   <= i_priv;
      end
    end

    assign context_change = context_active_r &&
        (i_sfence_valid || (i_satp != context_satp_r) || (i_priv != context_priv_r));
  end else begin : g_no_context
    assign context_change = 1'b0;
  end

  // Prefetch misses take their pipe's request slot at the allocator
  for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_ls3_miss
    assign ls3_miss[pipe] = vpf_miss[pipe].valid ? vpf_miss[pipe] : ldq_miss[pipe];
  end

  // Value table
  logic [DEC_LOADS-1:0] vt_probe_hit;
  vaddr_t vt_probe_va[DEC_LOADS];
  vt_fill_t vt_pf_fill;
  logic vt_pf_fill_taken;
  logic vt_snoop_valid;

  assign vt_snoop_valid = dc_snp_valid && dc_snp_ready && (dc_snp_op == L2_SNP_INVALID);

  if (VP_EN) begin : g_vt
    gl_vt u_vt (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_lookup_valid(vt_lookup_valid),
        .i_lookup_va(vt_lookup_va),
        .o_lookup_hit(vt_lookup_hit),
        .o_lookup_data(vt_lookup_data),
        .i_probe_va(vt_probe_va),
        .o_probe_hit(vt_probe_hit),
        .i_ls2(ls2),
        .i_dc_ls3(dc_ls3),
        .i_pf_fill(vt_pf_fill),
        .o_pf_fill_taken(vt_pf_fill_taken),
        .i_demand_offered(vt_fill_offered),
        .i_demand_fill(vt_demand_fill),
        .i_demand_enable(!VPF_EN || !vpf_enable),
        .i_update(vt_update),
        .i_update_amo(vt_update_amo),
        .i_snoop_valid(vt_snoop_valid),
        .i_snoop_set({dc_snp_colour, dc_snp_line[DC_SET_WIDTH-COLOUR_WIDTH-1:0]}),
        .i_evict_valid(alloc_valid),
        .i_evict_set(alloc_set),
        .i_evict_way(alloc_way),
        .i_clear(context_change || sbuf_err_valid)
    );
  end else begin : g_no_vt
    assign vt_lookup_hit = '0;
    assign vt_probe_hit = '0;
    assign vt_pf_fill_taken = 1'b0;
    for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_lane
      assign vt_lookup_data[lane] = '0;
    end

    // Without a value table these feed nothing
    logic unused_vt;
    assign unused_vt = ^{
      vt_lookup_valid,
      vt_update,
      vt_update_amo,
      vt_fill_offered,
      vt_demand_fill,
      vt_pf_fill,
      vt_snoop_valid,
      alloc_set,
      alloc_way
    };
    for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_unused_lane
      logic unused_vt_lane;
      assign unused_vt_lane = ^{vt_lookup_va[lane], vt_probe_va[lane]};
    end
  end

  // Value prefetch engine
  if (VPF_EN) begin : g_vpf
    gl_vpf u_vpf (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_enable(vpf_enable),
        .i_cancel(context_change),
        .i_cand_valid(pf_cand_valid),
        .i_cand_va(pf_cand_va),
        .o_probe_va(vt_probe_va),
        .i_probe_hit(vt_probe_hit),
        .o_pf_valid(pf_valid),
        .i_pf_ready(pf_ready),
        .i_pf_held(pf_held),
        .o_pf_va(pf_va),
        .i_ls2(ls2),
        .i_dc_ls3(dc_ls3),
        .i_sbuf_fwd(sbuf_fwd),
        .o_miss(vpf_miss),
        .i_miss_rsp_valid(miss_rsp_valid),
        .i_miss_rsp(miss_rsp),
        .i_fill_done(fill_done),
        .o_vt_fill(vt_pf_fill),
        .i_vt_fill_taken(vt_pf_fill_taken),
        .o_evt_issued(vpf_evt_issued),
        .o_evt_dropped(vpf_evt_dropped),
        .o_evt_filled(vpf_evt_filled)
    );
  end else begin : g_no_vpf
    assign pf_valid = 1'b0;
    assign pf_va = '0;
    assign vt_pf_fill = '0;
    assign vpf_evt_issued = 1'b0;
    assign vpf_evt_dropped = '0;
    assign vpf_evt_filled = '0;
    for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_lane
      assign vt_probe_va[lane] = '0;
    end
    for (genvar pipe = 0; pipe < LD_PIPES; pipe++) begin : g_pipe
      assign vpf_miss[pipe] = '0;
    end

    // Without the engine these feed nothing
    logic unused_vpf;
    assign unused_vpf = ^{
      context_change, pf_ready, pf_held, pf_cand_valid, vt_probe_hit, vt_pf_fill_taken
    };
    for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_unused_lane
      logic unused_vpf_lane;
      assign unused_vpf_lane = ^pf_cand_va[lane];
    end
  end

  // Register block and event counts
  logic [EVENT_COUNT_WIDTH-1:0] events[EVENTS];
  logic err_valid;
  paddr_t err_addr;
  logic [ERR_SOURCE_WIDTH-1:0] err_source;

  always_comb begin
    for (int index = 0; index < EVENTS; index++) begin
      events[index] = '0;
    end
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      events[EVT_LOADS] += EVENT_COUNT_WIDTH'(i_commit_ld_valid[pipe]);
    end
    events[EVT_STORES] = EVENT_COUNT_WIDTH'(i_commit_st_valid && o_commit_st_ready);
    events[EVT_MISSES] = EVENT_COUNT_WIDTH'(o_l2_req_valid && ((l2_req.op == L2_REQ_READ_SHARED) ||
        (l2_req.op == L2_REQ_READ_UNIQUE) || (l2_req.op == L2_REQ_UPGRADE)));
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      events[EVT_HITS] += EVENT_COUNT_WIDTH'(dc_ls3[pipe].valid && dc_ls3[pipe].granted &&
                                             dc_ls3[pipe].hit);
      events[EVT_BANK_CONFLICTS] += EVENT_COUNT_WIDTH'(dc_ls3[pipe].valid && !dc_ls3[pipe].granted);
    end
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      events[EVT_PRED_MADE] += EVENT_COUNT_WIDTH'(o_pred_valid[lane]);
      events[EVT_PRED_USED] += EVENT_COUNT_WIDTH'(at_disp_fire[lane] && disp_ld[lane].pred_used);
    end
    for (int pipe = 0; pipe < LD_PIPES; pipe++) begin
      events[EVT_PRED_WRONG] += EVENT_COUNT_WIDTH'(o_ld_cmpl_flush_younger[pipe]);
    end
    events[EVT_FILL_BYTES] = (fill.valid && !fill_no_data) ?
        EVENT_COUNT_WIDTH'(L2_DATA_WIDTH / 8) : '0;
    events[EVT_VIOLATIONS] = EVENT_COUNT_WIDTH'(violation_valid);
    events[EVT_EXPOSED_FLUSHES] = EVENT_COUNT_WIDTH'(exposed_flush);
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      events[EVT_VT_HITS] += EVENT_COUNT_WIDTH'(vt_lookup_hit[lane]);
    end
    events[EVT_PF_ISSUED]  = EVENT_COUNT_WIDTH'(vpf_evt_issued);
    events[EVT_PF_DROPPED] = EVENT_COUNT_WIDTH'(vpf_evt_dropped);
    events[EVT_PF_FILLED]  = EVENT_COUNT_WIDTH'(vpf_evt_filled);
  end

  // Logged error, store buffer first
  always_comb begin
    err_valid  = 1'b0;
    err_addr   = '0;
    err_source = ERR_SRC_NONE;
    if (sbuf_err_valid) begin
      err_valid  = 1'b1;
      err_addr   = sbuf_err_addr;
      err_source = ERR_SRC_OWNERSHIP;
    end else if (mshr_err_valid) begin
      err_valid = 1'b1;
      err_addr = mshr_err_addr;
      err_source = (mshr_err_op == L2_REQ_WRITEBACK) ? ERR_SRC_WRITEBACK :
          (mshr_err_op == L2_REQ_WRITE_NC) ? ERR_SRC_WRITE_NC : ERR_SRC_OWNERSHIP;
    end
  end

  gl_regs u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_reg_valid(i_reg_valid),
      .i_reg_write(i_reg_write),
      .i_reg_addr(i_reg_addr),
      .i_reg_wdata(i_reg_wdata),
      .o_reg_ready(o_reg_ready),
      .o_reg_rvalid(o_reg_rvalid),
      .o_reg_rdata(o_reg_rdata),
      .o_vp_enable(vp_enable),
      .o_vpf_enable(vpf_enable),
      .o_mdp_enable(mdp_enable),
      .i_err_valid(err_valid),
      .i_err_addr(err_addr),
      .i_err_source(err_source),
      .i_protocol_err(mshr_protocol_err || l2if_protocol_err),
      .o_err_irq(o_err_irq),
      .i_event(events)
  );

  // Address table
  assign at_disp_fire = i_disp_ld_valid & {DEC_LOADS{o_disp_ld_ready && !i_flush_valid}};

  if (AT_EN) begin : g_at
    mem_size_e dec_ld_size[DEC_LOADS];
    logic [gl_at_pkg::VT_WRITERS-1:0] vt_write_valid;
    logic [PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH] vt_write_dw[gl_at_pkg::VT_WRITERS];

    for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_lane
      assign dec_ld_size[lane] = mem_size_e'(i_dec_ld_size[lane]);
    end

    // Value-table writers, committed stores then atomics
    assign vt_write_valid = {vt_update_amo.valid, vt_update.valid};
    assign vt_write_dw[0] = vt_update.dw[PAGE_OFFSET_WIDTH-DW_OFFSET_WIDTH-1:0];
    assign vt_write_dw[1] = vt_update_amo.dw[PAGE_OFFSET_WIDTH-DW_OFFSET_WIDTH-1:0];

    gl_at u_at (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_vp_enable(vp_enable),
        .i_dec_valid(i_dec_ld_valid),
        .i_dec_pc(i_dec_ld_pc),
        .i_dec_size(dec_ld_size),
        .i_dec_signed(i_dec_ld_signed),
        .i_dec_tag(i_dec_ld_tag),
        .i_flush_valid(i_flush_valid),
        .i_dec_st_valid(i_dec_st_valid),
        .i_dec_st_tag(i_dec_st_tag),
        .i_disp_st_valid(i_disp_st_valid && o_disp_st_ready),
        .i_disp_st_dec_tag(i_disp_st_dec_tag),
        .i_disp_valid(at_disp_fire),
        .i_disp_dec_tag(i_disp_ld_dec_tag),
        .o_disp_info(at_disp_info),
        .i_ldq_key_valid(at_ldq_key_valid),
        .i_ldq_key(at_ldq_key),
        .i_ldq_key_hold(at_ldq_key_hold),
        .i_train(at_train),
        .o_vt_lookup_valid(vt_lookup_valid),
        .o_vt_lookup_va(vt_lookup_va),
        .i_vt_lookup_hit(vt_lookup_hit),
        .i_vt_lookup_data(vt_lookup_data),
        .i_mdp_block(mdp_ld_block),
        .i_stq_addr_valid(stq_vp_addr_valid),
        .i_stq_addr_pending(stq_vp_addr_pending),
        .i_stq_dw(stq_vp_dw),
        .i_stq_atomic(stq_vp_atomic),
        .i_vt_write_valid(vt_write_valid),
        .i_vt_write_dw(vt_write_dw),
        .o_pf_cand_valid(pf_cand_valid),
        .o_pf_cand_va(pf_cand_va),
        .o_pred_valid(o_pred_valid),
        .o_pred_tag(o_pred_tag),
        .o_pred_value(o_pred_value)
    );
  end else begin : g_no_at
    assign o_pred_valid = '0;
    assign vt_lookup_valid = '0;
    assign pf_cand_valid = '0;
    for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_lane
      assign o_pred_tag[lane]   = '0;
      assign o_pred_value[lane] = '0;
      assign at_disp_info[lane] = '0;
      assign vt_lookup_va[lane] = '0;
      assign pf_cand_va[lane]   = '0;
    end
  end

  assign o_head_cmpl_cause = head_cmpl_cause;

  // Translation mode for the tval of a head access
  assign translate = (satp_mode_e'(i_satp[gl_agu_pkg::SATP_MODE_LSB+:gl_agu_pkg::SATP_MODE_WIDTH]) !=
                      SATP_BARE) && (priv_e'(i_priv) != PRIV_M);

  assign o_store_path_empty = stq_empty && sbuf_empty;

  // Inputs that no unit of this build reads
  logic unused_inputs;
  assign unused_inputs = ^{i_dec_st_valid, i_dec_st_pc, i_dec_st_tag, i_disp_st_dec_tag,
                           mshr_busy_count, vp_enable, vpf_enable, mdp_enable, ldq_empty};
  for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_unused_lane
    logic unused_lane;
    assign unused_lane = ^{vt_lookup_va[lane], pf_cand_va[lane]};
  end
  if (!AT_EN) begin : g_unused_dec
    logic unused_dec;
    assign unused_dec = ^{
      i_dec_ld_valid,
      i_dec_ld_signed,
      at_disp_fire,
      at_ldq_key_valid,
      at_ldq_key_hold,
      at_train[0],
      at_train[1],
      vt_lookup_hit,
      mdp_ld_block,
      stq_vp_addr_valid,
      stq_vp_addr_pending,
      stq_vp_atomic
    };
    for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_lane
      logic unused_lane;
      assign unused_lane = ^{
        i_dec_ld_pc[lane], i_dec_ld_size[lane], i_dec_ld_tag[lane], vt_lookup_data[lane]
      };
    end
    for (genvar i = 0; i < LDQ_DEPTH; i++) begin : g_key
      logic unused_key;
      assign unused_key = ^at_ldq_key[i];
    end
    for (genvar i = 0; i < STQ_DEPTH; i++) begin : g_stq_dw
      logic unused_dw;
      assign unused_dw = ^stq_vp_dw[i];
    end
  end

`ifndef SYNTHESIS
  a_disp_ld_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_ld_valid != '0 |-> o_disp_ld_ready);
  a_disp_st_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_st_valid |-> o_disp_st_ready);
  a_disp_lanes_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_ld_valid[1] |-> i_disp_ld_valid[0]);
  a_commit_st_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_st_valid |-> o_commit_st_ready);
`endif

endmodule
