// Address generation and translation for the two load pipes and the store-address pipe. Each
// pipe takes a replay, a new access or, in an idle load slot, a value prefetch, and adds base and
// offset. The address is translated in a shared DTLB and checked for canonical form, permissions
// and PMA region, and a DTLB miss starts or joins one of the walks to the L2 TLB.
module gl_agu
  import gl_pkg::*;
  import gl_agu_pkg::*;
#(
    parameter paddr_t PMA_MEM_BASE = 56'h0,
    parameter paddr_t PMA_MEM_MASK = 56'h3f_ffff_ffff,
    parameter paddr_t PMA_IO_BASE  = 56'h40_0000_0000,
    parameter paddr_t PMA_IO_MASK  = 56'h00_3fff_ffff
) (
    input logic i_clk,
    input logic i_rst_n,

    // Core load issue
    input logic [LD_PIPES-1:0] i_ld_issue_valid,
    output logic [LD_PIPES-1:0] o_ld_issue_ready,
    input logic [LDQ_IDX_WIDTH-1:0] i_ld_issue_ldq_idx[LD_PIPES],
    input xlen_t i_ld_issue_base[LD_PIPES],
    input logic [IMM_WIDTH-1:0] i_ld_issue_imm[LD_PIPES],
    input mem_size_e i_ld_issue_size[LD_PIPES],

    // LDQ replays, ahead of new issue
    input logic [LD_PIPES-1:0] i_replay_valid,
    output logic [LD_PIPES-1:0] o_replay_ready,
    input logic [LDQ_IDX_WIDTH-1:0] i_replay_ldq_idx[LD_PIPES],
    input vaddr_t i_replay_va[LD_PIPES],
    input mem_size_e i_replay_size[LD_PIPES],
    input logic [LD_PIPES-1:0] i_replay_from_fill,

    // Value prefetch, into an idle load-pipe slot
    input  logic   i_pf_valid,
    output logic   o_pf_ready,
    output logic   o_pf_held,
    input  vaddr_t i_pf_va,

    // Fill beat of the next cycle, from the MSHRs
    input logic i_fill_next_valid,
    input logic i_fill_next_last,
    input logic i_fill_next_no_data,

    // LS0 bank request and pipe contents
    output dc_ls0_req_t o_ls0_dc_req[LD_PIPES],
    output logic [LD_PIPES-1:0] o_ls0_valid,
    output logic [LD_PIPES-1:0] o_ls0_prefetch,
    output logic [LDQ_IDX_WIDTH-1:0] o_ls0_ldq_idx[LD_PIPES],
    output logic [LD_PIPES-1:0] o_ls0_from_fill,

    // LS1 virtual address (page-offset forwarding match)
    output logic [LD_PIPES-1:0] o_ls1_valid,
    output vaddr_t o_ls1_va[LD_PIPES],
    output mem_size_e o_ls1_size[LD_PIPES],

    // LS2 translated load, with the upper address bits for tval
    output ls2_t o_ls2[LD_PIPES],
    output va_high_t o_ls2_va_high[LD_PIPES],

    // Store-address pipe
    input logic i_st_issue_valid,
    output logic o_st_issue_ready,
    input logic [STQ_IDX_WIDTH-1:0] i_st_issue_stq_idx,
    input xlen_t i_st_issue_base,
    input logic [IMM_WIDTH-1:0] i_st_issue_imm,
    input mem_size_e i_st_issue_size,
    input logic i_st_replay_valid,
    output logic o_st_replay_ready,
    input logic [STQ_IDX_WIDTH-1:0] i_st_replay_stq_idx,
    input vaddr_t i_st_replay_va,
    input mem_size_e i_st_replay_size,
    input logic [STQ_DEPTH-1:0] i_st_lr,
    input logic [STQ_DEPTH-1:0] i_st_atomic,
    output st_ls2_t o_st_ls2,
    output va_high_t o_st_ls2_va_high,

    // TLB waiters may replay
    output logic o_tlb_wake,

    // Translation control
    input xlen_t i_satp,
    input priv_e i_priv,
    input logic i_sum,
    input logic i_mxr,
    input logic i_sfence_valid,
    input logic i_sfence_rs1_valid,
    // The page offset of the fence address selects nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input vaddr_t i_sfence_vaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_sfence_rs2_valid,
    input logic [ASID_WIDTH-1:0] i_sfence_asid,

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
    input logic [PTE_LEVEL_WIDTH-1:0] i_ptw_rsp_level,
    input logic [PTE_PERM_WIDTH-1:0] i_ptw_rsp_perm
);

  localparam int PORTS = LD_PIPES + 1;
  localparam int ST_PORT = LD_PIPES;
  localparam bit [PORTS-1:0] PORT_STORE = PORTS'(1) << ST_PORT;

  // Cache index bits
  localparam int EARLY_WIDTH = DC_SET_WIDTH + LINE_OFFSET_WIDTH;

  typedef logic [EARLY_WIDTH-1:0] early_t;

  // Add the index bits on their own so that the bank request leaves LS0 early
  function automatic xlen_t effective_address(input xlen_t base, input logic [IMM_WIDTH-1:0] imm);
    logic [EARLY_WIDTH:0] low;
    logic [XLEN-EARLY_WIDTH-1:0] high;
    low = {1'b0, base[EARLY_WIDTH-1:0]} +
        {1'b0, {(EARLY_WIDTH - IMM_WIDTH) {imm[IMM_WIDTH-1]}}, imm};
    high = base[XLEN-1:EARLY_WIDTH] + {(XLEN - EARLY_WIDTH) {imm[IMM_WIDTH-1]}} +
        (XLEN - EARLY_WIDTH)'(low[EARLY_WIDTH]);
    return {high, low[EARLY_WIDTH-1:0]};
  endfunction

  function automatic early_t early_address(input early_t base, input logic [IMM_WIDTH-1:0] imm);
    return base + {{(EARLY_WIDTH - IMM_WIDTH) {imm[IMM_WIDTH-1]}}, imm};
  endfunction

  // Out of reset
  logic active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // Translation mode
  satp_mode_e satp_mode;
  logic [ASID_WIDTH-1:0] satp_asid;
  logic translate;
  logic sv39;
  xlen_t satp_r;
  logic satp_change;
  logic sfence;
  logic invalidate;

  assign satp_mode = satp_mode_e'(i_satp[SATP_MODE_LSB+:SATP_MODE_WIDTH]);
  assign satp_asid = i_satp[SATP_ASID_LSB+:ASID_WIDTH];
  assign sv39 = satp_mode == SATP_SV39;
  assign translate = (i_priv != PRIV_M) && (sv39 || (satp_mode == SATP_SV48));
  assign satp_change = active_r && (i_satp != satp_r);
  assign sfence = active_r && i_sfence_valid;
  assign invalidate = sfence || satp_change;

  // Register the translation controls beside the access leaving LS0, to keep the control
  // inputs off the CAM path
  logic ls1_translate_r;
  logic ls1_sv39_r;
  logic [ASID_WIDTH-1:0] ls1_asid_r;
  priv_e ls1_priv_r;
  logic ls1_sum_r;
  logic ls1_mxr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      satp_r <= '0;
      ls1_translate_r <= 1'b0;
      ls1_sv39_r <= 1'b0;
      ls1_asid_r <= '0;
      ls1_priv_r <= PRIV_M;
      ls1_sum_r <= 1'b0;
      ls1_mxr_r <= 1'b0;
    end else begin
      satp_r <= i_satp;
      ls1_translate_r <= translate;
      ls1_sv39_r <= sv39;
      ls1_asid_r <= satp_asid;
      ls1_priv_r <= i_priv;
      ls1_sum_r <= i_sum;
      ls1_mxr_r <= i_mxr;
    end
  end

  // Hold off new issue in the cycle of a last fill beat with data, because that beat takes every
  // tag port and the load would only lose and replay
  logic fill_deny_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_deny_r <= 1'b0;
    end else begin
      fill_deny_r <= i_fill_next_valid && i_fill_next_last && !i_fill_next_no_data;
    end
  end

  // LS0 load pipe selection
  logic [LD_PIPES-1:0] take_replay;
  logic [LD_PIPES-1:0] take_issue;
  logic [LD_PIPES-1:0] take_prefetch;
  logic [LD_PIPES-1:0] pipe_idle;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      take_replay[p] = active_r && i_replay_valid[p];
      take_issue[p]  = active_r && !i_replay_valid[p] && !fill_deny_r && i_ld_issue_valid[p];
      pipe_idle[p]   = active_r && !i_replay_valid[p] && !i_ld_issue_valid[p];
    end
  end

  // Hold a prefetch back a cycle when a load in the other pipe takes its bank for another set,
  // because the prefetch would lose the bank and pass through LS3 for nothing
  logic [LD_PIPES-1:0] pf_slot_free;

  always_comb begin
    logic placed;
    placed = 1'b0;
    for (int p = 0; p < LD_PIPES; p++) begin
      pf_slot_free[p] = pipe_idle[p];
      for (int q = 0; q < LD_PIPES; q++) begin
        // The byte offset is only added for its carry into the bank
        /* verilator lint_off UNUSEDSIGNAL */
        early_t load_early;
        /* verilator lint_on UNUSEDSIGNAL */
        load_early = take_replay[q] ? i_replay_va[q][EARLY_WIDTH-1:0] :
            early_address(i_ld_issue_base[q][EARLY_WIDTH-1:0], i_ld_issue_imm[q]);
        if ((q != p) && (take_replay[q] || take_issue[q]) &&
            (load_early[DW_OFFSET_WIDTH+:DC_BANK_WIDTH] == i_pf_va[DW_OFFSET_WIDTH+:DC_BANK_WIDTH]) &&
            (load_early[LINE_OFFSET_WIDTH+:DC_SET_WIDTH] != i_pf_va[LINE_OFFSET_WIDTH+:DC_SET_WIDTH]))
        begin
          pf_slot_free[p] = 1'b0;
        end
      end
      take_prefetch[p] = i_pf_valid && pf_slot_free[p] && !placed;
      placed = placed || pf_slot_free[p];
    end
  end

  assign o_ld_issue_ready = {LD_PIPES{i_rst_n && active_r && !fill_deny_r}} & ~i_replay_valid;
  assign o_replay_ready = {LD_PIPES{active_r}};
  assign o_pf_ready = |pf_slot_free;
  assign o_pf_held = !o_pf_ready && ((pipe_idle & ~pf_slot_free) != '0);

  // LS0 load address
  vaddr_t ls0_va[LD_PIPES];
  va_high_t ls0_va_high[LD_PIPES];
  mem_size_e ls0_size[LD_PIPES];
  logic [LD_PIPES-1:0] ls0_misaligned;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      xlen_t ea;
      ea = effective_address(i_ld_issue_base[p], i_ld_issue_imm[p]);
      if (take_replay[p]) begin
        ls0_va[p]   = i_replay_va[p];
        ls0_size[p] = i_replay_size[p];
      end else if (take_issue[p]) begin
        ls0_va[p]   = ea[VA_WIDTH-1:0];
        ls0_size[p] = i_ld_issue_size[p];
      end else begin
        ls0_va[p]   = i_pf_va;
        ls0_size[p] = SIZE_D;
      end

      // A replay or prefetch keeps only the VA, so its upper bits are rebuilt, by sign extension
      // under translation and as zeros in Bare. This is exact for a replay, which has passed
      // the address checks.
      if (take_issue[p]) begin
        ls0_va_high[p] = ea[XLEN-1:VA_WIDTH];
      end else begin
        ls0_va_high[p] = {VA_HIGH_WIDTH{translate && ls0_va[p][VA_WIDTH-1]}};
      end

      ls0_misaligned[p] = crosses_dw(ls0_size[p], ls0_va[p][DW_OFFSET_WIDTH-1:0]);

      o_ls0_valid[p] = take_replay[p] || take_issue[p] || take_prefetch[p];
      o_ls0_prefetch[p] = take_prefetch[p];
      o_ls0_from_fill[p] = take_replay[p] && i_replay_from_fill[p];
      o_ls0_ldq_idx[p] = take_replay[p] ? i_replay_ldq_idx[p] : i_ld_issue_ldq_idx[p];
      o_ls0_dc_req[p].valid = o_ls0_valid[p];
      o_ls0_dc_req[p].set = ls0_va[p][LINE_OFFSET_WIDTH+:DC_SET_WIDTH];
      o_ls0_dc_req[p].bank = ls0_va[p][DW_OFFSET_WIDTH+:DC_BANK_WIDTH];
    end
  end

  // LS0 store pipe
  logic take_st_replay;
  logic take_st_issue;
  logic st0_valid;
  xlen_t st0_ea;
  vaddr_t st0_va;
  va_high_t st0_va_high;
  mem_size_e st0_size;
  logic st0_misaligned;

  assign take_st_replay = active_r && i_st_replay_valid;
  assign take_st_issue = active_r && !i_st_replay_valid && i_st_issue_valid;
  assign st0_valid = take_st_replay || take_st_issue;
  assign o_st_issue_ready = i_rst_n && active_r && !i_st_replay_valid;
  assign o_st_replay_ready = active_r;
  assign st0_ea = effective_address(i_st_issue_base, i_st_issue_imm);
  assign st0_va = take_st_replay ? i_st_replay_va : st0_ea[VA_WIDTH-1:0];
  assign st0_size = take_st_replay ? i_st_replay_size : i_st_issue_size;
  assign st0_va_high = take_st_replay ? {VA_HIGH_WIDTH{translate && st0_va[VA_WIDTH-1]}} :
      st0_ea[XLEN-1:VA_WIDTH];
  assign st0_misaligned = crosses_dw(st0_size, st0_va[DW_OFFSET_WIDTH-1:0]);

  // LS0 to LS1
  logic [LD_PIPES-1:0] ls1_valid_r;
  logic [LD_PIPES-1:0] ls1_prefetch_r;
  logic [LDQ_IDX_WIDTH-1:0] ls1_ldq_idx_r[LD_PIPES];
  logic st1_valid_r;
  logic [STQ_IDX_WIDTH-1:0] st1_stq_idx_r;
  vaddr_t ls1_va_r[PORTS];
  va_high_t ls1_va_high_r[PORTS];
  mem_size_e ls1_size_r[PORTS];
  logic [PORTS-1:0] ls1_misaligned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ls1_valid_r <= '0;
      ls1_prefetch_r <= '0;
      st1_valid_r <= 1'b0;
    end else begin
      ls1_valid_r <= o_ls0_valid;
      ls1_prefetch_r <= o_ls0_prefetch;
      st1_valid_r <= st0_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ls1_ldq_idx_r[p] <= o_ls0_ldq_idx[p];
      ls1_va_r[p] <= ls0_va[p];
      ls1_va_high_r[p] <= ls0_va_high[p];
      ls1_size_r[p] <= ls0_size[p];
      ls1_misaligned_r[p] <= ls0_misaligned[p];
    end
    st1_stq_idx_r <= take_st_replay ? i_st_replay_stq_idx : i_st_issue_stq_idx;
    ls1_va_r[ST_PORT] <= st0_va;
    ls1_va_high_r[ST_PORT] <= st0_va_high;
    ls1_size_r[ST_PORT] <= st0_size;
    ls1_misaligned_r[ST_PORT] <= st0_misaligned;
  end

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      o_ls1_valid[p] = ls1_valid_r[p];
      o_ls1_va[p] = ls1_va_r[p];
      o_ls1_size[p] = ls1_size_r[p];
    end
  end

  // LS1 translation
  vpn_t lookup_vpn[PORTS];
  logic [PORTS-1:0] tlb_hit;
  ppn_t tlb_ppn[PORTS];
  logic [PORTS-1:0] tlb_perm_ok;
  logic [PORTS-1:0] tlb_mem;
  logic [PORTS-1:0] tlb_io;
  logic [PORTS-1:0] fault_hit;

  logic [PORTS-1:0] lookup_read;
  logic [PORTS-1:0] fault_access;
  paddr_t ls1_pa[PORTS];
  logic [PORTS-1:0] ls1_tlb_miss;
  logic [PORTS-1:0] ls1_exc;
  exc_cause_e ls1_exc_cause[PORTS];
  logic [PORTS-1:0] ls1_io;
  logic [PORTS-1:0] miss_valid;
  vpn_t miss_vpn[PORTS];
  logic install_valid;
  vpn_t install_vpn;
  ppn_t install_ppn;
  pte_level_e install_level;
  logic [PTE_PERM_WIDTH-1:0] install_perm;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      lookup_vpn[p] = ls1_va_r[p][VA_WIDTH-1:PAGE_OFFSET_WIDTH];
    end
  end

  // An LR on the store-address pipe needs read permission, not write. Only that pipe carries
  // atomics.
  logic [PORTS-1:0] ls1_atomic;

  always_comb begin
    lookup_read = '0;
    lookup_read[ST_PORT] = i_st_lr[st1_stq_idx_r];
    ls1_atomic = '0;
    ls1_atomic[ST_PORT] = i_st_atomic[st1_stq_idx_r];
  end

  gl_agu_dtlb #(
      .PORTS(PORTS),
      .PORT_STORE(PORT_STORE),
      .PMA_MEM_BASE(PMA_MEM_BASE),
      .PMA_MEM_MASK(PMA_MEM_MASK),
      .PMA_IO_BASE(PMA_IO_BASE),
      .PMA_IO_MASK(PMA_IO_MASK)
  ) u_dtlb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_lookup_vpn(lookup_vpn),
      .o_lookup_hit(tlb_hit),
      .o_lookup_ppn(tlb_ppn),
      .o_lookup_perm_ok(tlb_perm_ok),
      .o_lookup_mem(tlb_mem),
      .o_lookup_io(tlb_io),
      .i_asid(ls1_asid_r),
      .i_priv(ls1_priv_r),
      .i_sum(ls1_sum_r),
      .i_mxr(ls1_mxr_r),
      .i_lookup_read(lookup_read),
      .i_install_valid(install_valid),
      .i_install_vpn(install_vpn),
      .i_install_ppn(install_ppn),
      .i_install_level(install_level),
      .i_install_perm(install_perm),
      .i_flush_all(satp_change),
      .i_sfence_valid(sfence),
      .i_sfence_rs1_valid(i_sfence_rs1_valid),
      .i_sfence_vpn(i_sfence_vaddr[VA_WIDTH-1:PAGE_OFFSET_WIDTH]),
      .i_sfence_rs2_valid(i_sfence_rs2_valid),
      .i_sfence_asid(i_sfence_asid)
  );

  for (genvar p = 0; p < PORTS; p++) begin : g_check
    gl_agu_check #(
        .STORE(PORT_STORE[p]),
        .PMA_MEM_BASE(PMA_MEM_BASE),
        .PMA_MEM_MASK(PMA_MEM_MASK),
        .PMA_IO_BASE(PMA_IO_BASE),
        .PMA_IO_MASK(PMA_IO_MASK)
    ) u_check (
        .i_va(ls1_va_r[p]),
        .i_va_high(ls1_va_high_r[p]),
        .i_misaligned(ls1_misaligned_r[p]),
        .i_size(ls1_size_r[p]),
        .i_atomic(ls1_atomic[p]),
        .i_translate(ls1_translate_r),
        .i_sv39(ls1_sv39_r),
        .i_tlb_hit(tlb_hit[p]),
        .i_tlb_ppn(tlb_ppn[p]),
        .i_tlb_perm_ok(tlb_perm_ok[p]),
        .i_tlb_mem(tlb_mem[p]),
        .i_tlb_io(tlb_io[p]),
        .i_fault_hit(fault_hit[p]),
        .i_fault_access(fault_access[p]),
        .o_pa(ls1_pa[p]),
        .o_tlb_miss(ls1_tlb_miss[p]),
        .o_exc(ls1_exc[p]),
        .o_exc_cause(ls1_exc_cause[p]),
        .o_io(ls1_io[p])
    );
  end

  // Walks
  gl_agu_walk #(
      .PORTS(PORTS)
  ) u_walk (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_lookup_vpn(lookup_vpn),
      .o_fault_hit(fault_hit),
      .o_fault_access(fault_access),
      .i_miss_valid(miss_valid),
      .i_miss_vpn(miss_vpn),
      .i_invalidate(invalidate),
      .o_install_valid(install_valid),
      .o_install_vpn(install_vpn),
      .o_install_ppn(install_ppn),
      .o_install_level(install_level),
      .o_install_perm(install_perm),
      .o_ptw_req_valid(o_ptw_req_valid),
      .i_ptw_req_ready(i_ptw_req_ready),
      .o_ptw_req_id(o_ptw_req_id),
      .o_ptw_req_vpn(o_ptw_req_vpn),
      .i_ptw_rsp_valid(i_ptw_rsp_valid),
      .i_ptw_rsp_id(i_ptw_rsp_id),
      .i_ptw_rsp_page_fault(i_ptw_rsp_page_fault),
      .i_ptw_rsp_access_fault(i_ptw_rsp_access_fault),
      .i_ptw_rsp_ppn(i_ptw_rsp_ppn),
      .i_ptw_rsp_level(pte_level_e'(i_ptw_rsp_level)),
      .i_ptw_rsp_perm(i_ptw_rsp_perm),
      .o_wake(o_tlb_wake)
  );

  // LS1 to LS2
  ls2_t ls2_r[LD_PIPES];
  va_high_t ls2_va_high_r[LD_PIPES];
  st_ls2_t st_ls2_r;
  va_high_t st_ls2_va_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < LD_PIPES; p++) begin
        ls2_r[p].valid <= 1'b0;
        ls2_r[p].prefetch <= 1'b0;
        ls2_r[p].tlb_miss <= 1'b0;
        ls2_r[p].exc <= 1'b0;
        ls2_r[p].exc_cause <= EXC_NONE;
        ls2_r[p].io <= 1'b0;
      end
      st_ls2_r.valid <= 1'b0;
      st_ls2_r.tlb_miss <= 1'b0;
      st_ls2_r.exc <= 1'b0;
      st_ls2_r.exc_cause <= EXC_NONE;
      st_ls2_r.io <= 1'b0;
    end else begin
      for (int p = 0; p < LD_PIPES; p++) begin
        ls2_r[p].valid <= ls1_valid_r[p];
        ls2_r[p].prefetch <= ls1_valid_r[p] && ls1_prefetch_r[p];
        ls2_r[p].tlb_miss <= ls1_valid_r[p] && ls1_tlb_miss[p];
        ls2_r[p].exc <= ls1_valid_r[p] && ls1_exc[p];
        ls2_r[p].exc_cause <= ls1_valid_r[p] ? ls1_exc_cause[p] : EXC_NONE;
        ls2_r[p].io <= ls1_valid_r[p] && ls1_io[p];
      end
      st_ls2_r.valid <= st1_valid_r;
      st_ls2_r.tlb_miss <= st1_valid_r && ls1_tlb_miss[ST_PORT];
      st_ls2_r.exc <= st1_valid_r && ls1_exc[ST_PORT];
      st_ls2_r.exc_cause <= st1_valid_r ? ls1_exc_cause[ST_PORT] : EXC_NONE;
      st_ls2_r.io <= st1_valid_r && ls1_io[ST_PORT];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ls2_r[p].ldq_idx <= ls1_ldq_idx_r[p];
      ls2_r[p].va <= ls1_va_r[p];
      ls2_r[p].pa <= ls1_pa[p];
      ls2_r[p].size <= ls1_size_r[p];
      ls2_va_high_r[p] <= ls1_va_high_r[p];
    end
    st_ls2_r.stq_idx <= st1_stq_idx_r;
    st_ls2_r.va <= ls1_va_r[ST_PORT];
    st_ls2_r.pa <= ls1_pa[ST_PORT];
    st_ls2_r.size <= ls1_size_r[ST_PORT];
    st_ls2_va_high_r <= ls1_va_high_r[ST_PORT];
  end

  // LS2 misses to the walks
  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      miss_valid[p] = ls2_r[p].valid && ls2_r[p].tlb_miss && !ls2_r[p].prefetch;
      miss_vpn[p]   = ls2_r[p].va[VA_WIDTH-1:PAGE_OFFSET_WIDTH];
    end
    miss_valid[ST_PORT] = st_ls2_r.valid && st_ls2_r.tlb_miss;
    miss_vpn[ST_PORT]   = st_ls2_r.va[VA_WIDTH-1:PAGE_OFFSET_WIDTH];
  end

  assign o_ls2 = ls2_r;
  assign o_ls2_va_high = ls2_va_high_r;
  assign o_st_ls2 = st_ls2_r;
  assign o_st_ls2_va_high = st_ls2_va_high_r;

`ifndef SYNTHESIS
  for (genvar p = 0; p < LD_PIPES; p++) begin : g_pipe_assert
    a_one_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {take_replay[p], take_issue[p], take_prefetch[p]}
    ));
    a_issue_needs_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take_issue[p] |-> o_ld_issue_ready[p] && i_ld_issue_valid[p]);
    a_ls2_one_outcome :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ls2[p].exc && o_ls2[p].tlb_miss));
  end

  a_one_prefetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take_prefetch));
  a_prefetch_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pf_valid && o_pf_ready |-> take_prefetch != '0);
  a_st_issue_needs_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_st_issue |-> o_st_issue_ready && i_st_issue_valid);
  a_no_ready_before_active :
  assert property (@(posedge i_clk) !active_r |->
      o_ld_issue_ready == '0 && o_replay_ready == '0 && !o_pf_ready && !o_st_issue_ready &&
      !o_st_replay_ready);
  a_no_core_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_ld_issue_ready == '0 && !o_st_issue_ready);
  a_mode_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      satp_mode inside {SATP_BARE, SATP_SV39, SATP_SV48} && i_priv inside {PRIV_U, PRIV_S, PRIV_M});
  a_terapage_only_sv48 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ptw_rsp_valid && !i_ptw_rsp_page_fault && !i_ptw_rsp_access_fault &&
      (i_ptw_rsp_level == LEVEL_512G) |-> satp_mode == SATP_SV48);
`endif

endmodule
