// Unit testbench of the value table and the value prefetch engine, with the real address
// pipes and MSHR allocator, and small models of the cache, store buffer and MSHRs around them.
// The address table's update queue sits beside them on banks in flops.
module gl_vp_unit_tb;
  import gl_pkg::*;
  import gl_vt_pkg::*;
  import gl_mshr_pkg::*;
  import gl_at_pkg::*;

  localparam int FILL_LATENCY = 20;
  localparam int SETTLE_LIMIT = 3000;
  localparam int SBUF_MODEL = 16;
  localparam int BYTE_BITS = 8;
  localparam vaddr_t IO_BASE = 48'h40_0000_0000;
  localparam vaddr_t NO_REGION = 48'h80_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Stimulus
  logic [LD_PIPES-1:0] issue_valid;
  xlen_t issue_base[LD_PIPES];
  logic [DEC_LOADS-1:0] cand_valid;
  vaddr_t cand_va[DEC_LOADS];
  logic [DEC_LOADS-1:0] lookup_valid;
  vaddr_t lookup_va[DEC_LOADS];
  logic vpf_enable;
  logic demand_enable;
  logic context_change;
  vt_update_t update;
  logic snoop_valid;
  dc_set_t snoop_set;
  line_addr_t snoop_line;
  logic deny_grant;
  logic fill_error;

  // Address pipes
  logic [LD_PIPES-1:0] issue_ready;
  logic pf_valid;
  logic pf_ready;
  logic pf_held;
  vaddr_t pf_va;
  dc_ls0_req_t ls0_req[LD_PIPES];
  logic [LD_PIPES-1:0] ls0_valid;
  logic [LD_PIPES-1:0] ls0_prefetch;
  logic [LDQ_IDX_WIDTH-1:0] ls0_ldq_idx[LD_PIPES];
  logic [LD_PIPES-1:0] ls0_from_fill;
  logic [LD_PIPES-1:0] ls1_valid;
  vaddr_t ls1_va[LD_PIPES];
  mem_size_e ls1_size[LD_PIPES];
  ls2_t ls2[LD_PIPES];
  logic [XLEN-VA_WIDTH-1:0] ls2_va_high[LD_PIPES];
  logic [LDQ_IDX_WIDTH-1:0] issue_ldq_idx[LD_PIPES];
  logic [IMM_WIDTH-1:0] issue_imm[LD_PIPES];
  mem_size_e issue_size[LD_PIPES];
  logic [LD_PIPES-1:0] replay_ready;
  logic [LDQ_IDX_WIDTH-1:0] replay_ldq_idx[LD_PIPES];
  vaddr_t replay_va[LD_PIPES];
  mem_size_e replay_size[LD_PIPES];
  logic st_issue_ready;
  logic st_replay_ready;
  st_ls2_t st_ls2;
  logic [XLEN-VA_WIDTH-1:0] st_ls2_va_high;
  logic tlb_wake;
  logic ptw_req_valid;
  logic [TLB_MISS_ID_WIDTH-1:0] ptw_req_id;
  logic [VPN_WIDTH-1:0] ptw_req_vpn;

  always_comb begin
    for (int p = 0; p < LD_PIPES; p++) begin
      issue_ldq_idx[p] = LDQ_IDX_WIDTH'(p);
      issue_imm[p] = '0;
      issue_size[p] = SIZE_D;
      replay_ldq_idx[p] = '0;
      replay_va[p] = '0;
      replay_size[p] = SIZE_D;
    end
  end

  gl_agu u_agu (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_ld_issue_valid(issue_valid),
      .o_ld_issue_ready(issue_ready),
      .i_ld_issue_ldq_idx(issue_ldq_idx),
      .i_ld_issue_base(issue_base),
      .i_ld_issue_imm(issue_imm),
      .i_ld_issue_size(issue_size),
      .i_replay_valid('0),
      .o_replay_ready(replay_ready),
      .i_replay_ldq_idx(replay_ldq_idx),
      .i_replay_va(replay_va),
      .i_replay_size(replay_size),
      .i_replay_from_fill('0),
      .i_pf_valid(pf_valid),
      .o_pf_ready(pf_ready),
      .o_pf_held(pf_held),
      .i_pf_va(pf_va),
      .i_fill_next_valid(1'b0),
      .i_fill_next_last(1'b0),
      .i_fill_next_no_data(1'b0),
      .o_ls0_dc_req(ls0_req),
      .o_ls0_valid(ls0_valid),
      .o_ls0_prefetch(ls0_prefetch),
      .o_ls0_ldq_idx(ls0_ldq_idx),
      .o_ls0_from_fill(ls0_from_fill),
      .o_ls1_valid(ls1_valid),
      .o_ls1_va(ls1_va),
      .o_ls1_size(ls1_size),
      .o_ls2(ls2),
      .o_ls2_va_high(ls2_va_high),
      .i_st_issue_valid(1'b0),
      .o_st_issue_ready(st_issue_ready),
      .i_st_issue_stq_idx('0),
      .i_st_issue_base('0),
      .i_st_issue_imm('0),
      .i_st_issue_size(SIZE_D),
      .i_st_replay_valid(1'b0),
      .o_st_replay_ready(st_replay_ready),
      .i_st_replay_stq_idx('0),
      .i_st_replay_va('0),
      .i_st_replay_size(SIZE_D),
      .o_st_ls2(st_ls2),
      .o_st_ls2_va_high(st_ls2_va_high),
      .o_tlb_wake(tlb_wake),
      .i_satp('0),
      .i_priv(PRIV_M),
      .i_sum(1'b0),
      .i_mxr(1'b0),
      .i_sfence_valid(1'b0),
      .i_sfence_rs1_valid(1'b0),
      .i_sfence_vaddr('0),
      .i_sfence_rs2_valid(1'b0),
      .i_sfence_asid('0),
      .o_ptw_req_valid(ptw_req_valid),
      .i_ptw_req_ready(1'b0),
      .o_ptw_req_id(ptw_req_id),
      .o_ptw_req_vpn(ptw_req_vpn),
      .i_ptw_rsp_valid(1'b0),
      .i_ptw_rsp_id('0),
      .i_ptw_rsp_page_fault(1'b0),
      .i_ptw_rsp_access_fault(1'b0),
      .i_ptw_rsp_ppn('0),
      .i_ptw_rsp_level('0),
      .i_ptw_rsp_perm('0)
  );

  // Cache model: line state sampled in LS2, result registered into LS3
  logic cache_valid[DC_SETS][DC_WAYS];
  line_addr_t cache_line[DC_SETS][DC_WAYS];
  dc_ls3_t dc_ls3[LD_PIPES];
  fwd_t sbuf_fwd[LD_PIPES];

  function automatic dc_set_t line_set_of(input line_addr_t line, input colour_t colour);
    return {colour, line[DC_SET_WIDTH-COLOUR_WIDTH-1:0]};
  endfunction

  function automatic xlen_t base_data(input dw_addr_t dw);
    return {~dw[31:0], dw[31:0]} ^ 64'h5a5a_0000_0000_a5a5;
  endfunction

  // Cycle count; a store counts from the edge that presents it to the value table
  int cycle;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Store-buffer model: committed bytes not yet in the cache
  int sbuf_since[SBUF_MODEL];
  logic sbuf_valid[SBUF_MODEL];
  dw_addr_t sbuf_dw[SBUF_MODEL];
  byte_mask_t sbuf_mask[SBUF_MODEL];
  xlen_t sbuf_data[SBUF_MODEL];

  function automatic byte_mask_t sbuf_mask_of(input dw_addr_t dw);
    byte_mask_t mask;
    mask = '0;
    for (int i = 0; i < SBUF_MODEL; i++) begin
      if (sbuf_valid[i] && sbuf_since[i] < cycle && sbuf_dw[i] == dw) begin
        mask |= sbuf_mask[i];
      end
    end
    return mask;
  endfunction

  // Cache contents written by drains
  xlen_t mem_written[dw_addr_t];

  function automatic xlen_t cache_data(input dw_addr_t dw);
    return mem_written.exists(dw) ? mem_written[dw] : base_data(dw);
  endfunction

  // Memory as the core would read it now: the cache with the store buffer on top
  function automatic xlen_t committed(input dw_addr_t dw);
    xlen_t value;
    value = cache_data(dw);
    for (int i = 0; i < SBUF_MODEL; i++) begin
      if (sbuf_valid[i] && sbuf_since[i] < cycle && sbuf_dw[i] == dw) begin
        for (int b = 0; b < DW_BYTES; b++) begin
          if (sbuf_mask[i][b]) begin
            value[b*BYTE_BITS+:BYTE_BITS] = sbuf_data[i][b*BYTE_BITS+:BYTE_BITS];
          end
        end
      end
    end
    return value;
  endfunction

  always_ff @(posedge clk) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      line_addr_t line;
      dc_set_t set;
      logic hit;
      dc_way_t way;
      line = ls2[p].pa[PA_WIDTH-1:LINE_OFFSET_WIDTH];
      set  = ls2[p].va[LINE_OFFSET_WIDTH+:DC_SET_WIDTH];
      hit  = 1'b0;
      way  = '0;
      for (int w = 0; w < DC_WAYS; w++) begin
        if (cache_valid[set][w] && cache_line[set][w] == line) begin
          hit = 1'b1;
          way = dc_way_t'(w);
        end
      end
      dc_ls3[p].valid <= rst_n && ls2[p].valid;
      dc_ls3[p].granted <= !deny_grant;
      dc_ls3[p].hit <= hit && !ls2[p].tlb_miss && !ls2[p].exc && !deny_grant;
      dc_ls3[p].fill_race <= 1'b0;
      dc_ls3[p].way <= way;
      dc_ls3[p].state <= hit ? LINE_S : LINE_I;
      dc_ls3[p].data <= cache_data(ls2[p].pa[PA_WIDTH-1:DW_OFFSET_WIDTH]);
      sbuf_fwd[p].mask <= ls2[p].valid ? sbuf_mask_of(ls2[p].pa[PA_WIDTH-1:DW_OFFSET_WIDTH]) : '0;
      sbuf_fwd[p].data <= '0;
    end
  end

  // MSHR model around the real allocator
  logic [MSHR_NUM-1:0] mshr_valid;
  logic [MSHR_NUM-1:0] mshr_hold;
  line_addr_t mshr_line[MSHR_NUM];
  colour_t mshr_colour[MSHR_NUM];
  dc_way_t mshr_way[MSHR_NUM];
  int mshr_count[MSHR_NUM];
  logic [MSHR_ID_WIDTH:0] busy_count;
  fill_done_t fill_done;
  int allocations;

  miss_req_t ls3_miss[LD_PIPES];
  logic [LD_PIPES-1:0] miss_rsp_valid;
  miss_rsp_t miss_rsp[LD_PIPES];
  logic own_ready;
  mshr_id_t own_mshr_id;
  dc_set_t victim_set[VICTIM_REQS];
  logic [VICTIM_REQS-1:0] victim_valid;
  dc_way_t victim_way[VICTIM_REQS];
  line_state_e victim_state[VICTIM_REQS];
  logic alloc_valid;
  dc_set_t alloc_set;
  dc_way_t alloc_way;
  logic alloc_writeback;
  wbb_id_t alloc_wbb_id;
  mshr_new_t mshr_new;
  wbb_new_t wbb_new;
  logic [MSHR_NUM-1:0] merge[LD_PIPES];
  logic stale_done_valid;
  line_addr_t no_lines[WBB_NUM];
  dc_set_t no_sets[WBB_NUM];

  always_comb begin
    busy_count = '0;
    for (int k = 0; k < MSHR_NUM; k++) begin
      busy_count += (MSHR_ID_WIDTH + 1)'(mshr_valid[k]);
    end
    for (int j = 0; j < WBB_NUM; j++) begin
      no_lines[j] = '0;
      no_sets[j]  = '0;
    end
  end

  function automatic logic present(input vaddr_t va);
    dc_set_t set;
    logic found;
    set   = va[LINE_OFFSET_WIDTH+:DC_SET_WIDTH];
    found = 1'b0;
    for (int w = 0; w < DC_WAYS; w++) begin
      if (cache_valid[set][w] && cache_line[set][w] == line_addr_t'(va >> LINE_OFFSET_WIDTH)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Ways that an MSHR will fill
  function automatic logic [DC_WAYS-1:0] reserved_ways(input dc_set_t set);
    logic [DC_WAYS-1:0] reserved;
    reserved = '0;
    for (int k = 0; k < MSHR_NUM; k++) begin
      if (mshr_valid[k] && line_set_of(mshr_line[k], mshr_colour[k]) == set) begin
        reserved[mshr_way[k]] = 1'b1;
      end
    end
    return reserved;
  endfunction

  // Requests from the test sequence
  logic install_valid;
  vaddr_t install_va;
  logic [MSHR_NUM-1:0] hold_set;
  logic [MSHR_NUM-1:0] hold_clear;

  // Tag writes of this cycle. At most one MSHR finishes per cycle, because
  // allocations are one per cycle and all take FILL_LATENCY. Only MSHR fills
  // reach the allocator as installs, since the test's install stands for a line
  // that was there before the test. It takes the lowest invalid way that no MSHR
  // will fill.
  logic fill_valid;
  dc_set_t fill_set;
  dc_way_t fill_way;
  line_addr_t fill_line;
  logic install_write;
  dc_set_t install_set;
  dc_way_t install_way;

  always_comb begin
    fill_valid = 1'b0;
    fill_set   = '0;
    fill_way   = '0;
    fill_line  = '0;
    for (int k = 0; k < MSHR_NUM; k++) begin
      if (mshr_valid[k] && !mshr_hold[k] && mshr_count[k] == 0) begin
        fill_valid = 1'b1;
        fill_set   = line_set_of(mshr_line[k], mshr_colour[k]);
        fill_way   = mshr_way[k];
        fill_line  = mshr_line[k];
      end
    end
  end

  always_comb begin
    logic [DC_WAYS-1:0] reserved;
    install_set = install_va[LINE_OFFSET_WIDTH+:DC_SET_WIDTH];
    reserved = reserved_ways(install_set);
    install_write = 1'b0;
    install_way = '0;
    for (int w = DC_WAYS - 1; w >= 0; w--) begin
      if (!cache_valid[install_set][w] && !reserved[w]) begin
        install_write = 1'b1;
        install_way   = dc_way_t'(w);
      end
    end
    install_write &= install_valid && !present(install_va);
  end

  // Victim proposal in LS3 for each request: an invalid way, else the way after the highest
  // one in use, and never a way another MSHR will fill. Registered, and in LS4 dropped when a
  // tag write lands in the proposed way, as gl_dc does.
  logic [VICTIM_REQS-1:0] propose_valid;
  dc_way_t propose_way[VICTIM_REQS];
  logic [VICTIM_REQS-1:0] proposed_valid_r;
  dc_set_t proposed_set_r[VICTIM_REQS];
  dc_way_t proposed_way_r[VICTIM_REQS];

  always_comb begin
    for (int r = 0; r < VICTIM_REQS; r++) begin
      logic [DC_WAYS-1:0] reserved;
      reserved = reserved_ways(victim_set[r]);
      propose_valid[r] = (reserved != '1);
      propose_way[r] = '0;
      for (int w = DC_WAYS - 1; w >= 0; w--) begin
        if (!reserved[w] && cache_valid[victim_set[r]][w]) begin
          propose_way[r] = dc_way_t'(w);
        end
      end
      for (int w = DC_WAYS - 1; w >= 0; w--) begin
        if (!reserved[w] && !cache_valid[victim_set[r]][w]) begin
          propose_way[r] = dc_way_t'(w);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    proposed_valid_r <= rst_n ? propose_valid : '0;
    proposed_set_r   <= victim_set;
    proposed_way_r   <= propose_way;
  end

  always_comb begin
    for (int r = 0; r < VICTIM_REQS; r++) begin
      victim_valid[r] = proposed_valid_r[r] &&
          !(fill_valid && (fill_set == proposed_set_r[r]) && (fill_way == proposed_way_r[r])) &&
          !(install_write && (install_set == proposed_set_r[r]) &&
            (install_way == proposed_way_r[r]));
      victim_way[r] = proposed_way_r[r];
      victim_state[r] = cache_valid[proposed_set_r[r]][proposed_way_r[r]] ? LINE_S : LINE_I;
    end
  end

  gl_mshr_alloc u_alloc (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_ls2(ls2),
      .i_ls3_miss(ls3_miss),
      .o_miss_rsp_valid(miss_rsp_valid),
      .o_miss_rsp(miss_rsp),
      .i_own_valid(1'b0),
      .i_own_line('0),
      .i_own_colour('0),
      .i_own_upgrade(1'b0),
      .i_own_way('0),
      .i_own_held(1'b0),
      .o_own_ready(own_ready),
      .o_own_mshr_id(own_mshr_id),
      .i_own_claim_live(1'b0),
      .i_own_next_valid(1'b0),
      .i_own_next_line('0),
      .i_own_next_colour('0),
      .i_own_next_upgrade(1'b0),
      .i_own_next_way('0),
      .i_mshr_valid(mshr_valid),
      .i_mshr_filling('0),
      .i_mshr_done('0),
      .i_mshr_slots_left('1),
      .i_mshr_two_slots_left('1),
      .i_mshr_line(mshr_line),
      .i_mshr_colour(mshr_colour),
      .i_mshr_way(mshr_way),
      .i_busy_count(busy_count),
      .i_install_valid(fill_valid),
      .i_install_line(fill_line),
      .i_install_colour(fill_set[DC_SET_WIDTH-1-:COLOUR_WIDTH]),
      .i_install_way(fill_way),
      .i_lost_valid(1'b0),
      .i_lost_line('0),
      .i_lost_colour('0),
      .i_wbb_valid('0),
      .i_wbb_known('0),
      .i_wbb_line(no_lines),
      .i_wbb_set(no_sets),
      .i_snoop_busy(1'b0),
      .i_snoop_set('0),
      .o_victim_set(victim_set),
      .i_victim_valid(victim_valid),
      .i_victim_way(victim_way),
      .i_victim_state(victim_state),
      .o_alloc_valid(alloc_valid),
      .o_alloc_set(alloc_set),
      .o_alloc_way(alloc_way),
      .o_alloc_writeback(alloc_writeback),
      .o_alloc_wbb_id(alloc_wbb_id),
      .o_new(mshr_new),
      .o_wbb_new(wbb_new),
      .o_merge(merge),
      .o_stale_done_valid(stale_done_valid),
      .i_stale_done_taken(1'b0)
  );

  // Snoops change the line state one cycle after the value table sees them
  logic snoop_late_r;
  line_addr_t snoop_line_late_r;
  dc_set_t snoop_set_late_r;

  always_ff @(posedge clk) begin
    snoop_late_r <= snoop_valid;
    snoop_line_late_r <= snoop_line;
    snoop_set_late_r <= snoop_set;
  end

  // Cache and MSHR state changes
  always_ff @(posedge clk) begin
    fill_done <= '0;
    if (!rst_n) begin
      mshr_valid  <= '0;
      mshr_hold   <= '0;
      allocations <= 0;
      for (int s = 0; s < DC_SETS; s++) begin
        for (int w = 0; w < DC_WAYS; w++) begin
          cache_valid[s][w] <= 1'b0;
        end
      end
    end else begin
      if (alloc_valid) begin
        cache_valid[alloc_set][alloc_way] <= 1'b0;
      end
      if (install_write) begin
        cache_valid[install_set][install_way] <= 1'b1;
        cache_line[install_set][install_way]  <= line_addr_t'(install_va >> LINE_OFFSET_WIDTH);
      end
      if (snoop_late_r) begin
        for (int w = 0; w < DC_WAYS; w++) begin
          if (cache_line[snoop_set_late_r][w] == snoop_line_late_r) begin
            cache_valid[snoop_set_late_r][w] <= 1'b0;
          end
        end
      end
      for (int k = 0; k < MSHR_NUM; k++) begin
        if (mshr_valid[k] && !mshr_hold[k]) begin
          if (mshr_count[k] == 0) begin
            cache_valid[fill_set][fill_way] <= !fill_error;
            cache_line[fill_set][fill_way] <= mshr_line[k];
            fill_done <= '{valid: 1'b1, mshr_id: mshr_id_t'(k), error: fill_error};
            mshr_valid[k] <= 1'b0;
          end else begin
            mshr_count[k] <= mshr_count[k] - 1;
          end
        end
      end
      for (int k = 0; k < MSHR_NUM; k++) begin
        if (hold_set[k]) begin
          mshr_valid[k] <= 1'b1;
          mshr_hold[k] <= 1'b1;
          mshr_line[k] <= line_addr_t'(48'h0000_7777_0000 >> LINE_OFFSET_WIDTH) + line_addr_t'(k);
          mshr_colour[k] <= '0;
          mshr_way[k] <= '0;
        end
        if (hold_clear[k]) begin
          mshr_valid[k] <= 1'b0;
          mshr_hold[k]  <= 1'b0;
        end
      end
      if (mshr_new.valid) begin
        mshr_valid[mshr_new.id] <= 1'b1;
        mshr_hold[mshr_new.id] <= 1'b0;
        mshr_line[mshr_new.id] <= mshr_new.line;
        mshr_colour[mshr_new.id] <= mshr_new.colour;
        mshr_way[mshr_new.id] <= mshr_new.way;
        mshr_count[mshr_new.id] <= FILL_LATENCY;
        allocations <= allocations + 1;
      end
    end
  end

  // Value table and prefetch engine
  logic [DEC_LOADS-1:0] lookup_hit;
  xlen_t lookup_data[DEC_LOADS];
  vaddr_t probe_va[DEC_LOADS];
  logic [DEC_LOADS-1:0] probe_hit;
  vt_fill_t pf_fill;
  logic pf_fill_taken;
  logic demand_offered;
  vt_fill_t demand_fill;
  vt_update_t no_update;
  logic evt_issued;
  logic [VPF_DROP_WIDTH-1:0] evt_dropped;
  logic evt_filled;

  assign no_update = '0;

  gl_vt u_vt (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_lookup_valid(lookup_valid),
      .i_lookup_va(lookup_va),
      .o_lookup_hit(lookup_hit),
      .o_lookup_data(lookup_data),
      .i_probe_va(probe_va),
      .o_probe_hit(probe_hit),
      .i_ls2(ls2),
      .i_dc_ls3(dc_ls3),
      .i_pf_fill(pf_fill),
      .o_pf_fill_taken(pf_fill_taken),
      .i_demand_offered(demand_offered),
      .i_demand_fill(demand_fill),
      .i_demand_enable(demand_enable),
      .i_update(update),
      .i_update_amo(no_update),
      .i_snoop_valid(snoop_valid),
      .i_snoop_set(snoop_set),
      .i_evict_valid(alloc_valid),
      .i_evict_set(alloc_set),
      .i_evict_way(alloc_way),
      .i_clear(context_change)
  );

  gl_vpf u_vpf (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_enable(vpf_enable),
      .i_cancel(context_change),
      .i_cand_valid(cand_valid),
      .i_cand_va(cand_va),
      .o_probe_va(probe_va),
      .i_probe_hit(probe_hit),
      .o_pf_valid(pf_valid),
      .i_pf_ready(pf_ready),
      .i_pf_held(pf_held),
      .o_pf_va(pf_va),
      .i_ls2(ls2),
      .i_dc_ls3(dc_ls3),
      .i_sbuf_fwd(sbuf_fwd),
      .o_miss(ls3_miss),
      .i_miss_rsp_valid(miss_rsp_valid),
      .i_miss_rsp(miss_rsp),
      .i_fill_done(fill_done),
      .o_vt_fill(pf_fill),
      .i_vt_fill_taken(pf_fill_taken),
      .o_evt_issued(evt_issued),
      .o_evt_dropped(evt_dropped),
      .o_evt_filled(evt_filled)
  );

  // Demand loads: every core load in LS3 offers a fill, pipe 0 first, and the offered one fills
  // the table if it hit with nothing from the store buffer, as the load queue does
  always_comb begin
    demand_offered = 1'b0;
    demand_fill = '0;
    for (int p = LD_PIPES - 1; p >= 0; p--) begin
      if (ls3_load_valid_r[p]) begin
        demand_offered = 1'b1;
        demand_fill = '{
            valid: dc_ls3[p].hit && (sbuf_fwd[p].mask == '0),
            va: ls3_load_va_r[p],
            dw: ls3_load_pa_r[p][PA_WIDTH-1:DW_OFFSET_WIDTH],
            data: dc_ls3[p].data
        };
      end
    end
  end

  logic [LD_PIPES-1:0] ls3_load_valid_r;
  vaddr_t ls3_load_va_r[LD_PIPES];
  paddr_t ls3_load_pa_r[LD_PIPES];

  always_ff @(posedge clk) begin
    for (int p = 0; p < LD_PIPES; p++) begin
      ls3_load_valid_r[p] <= rst_n && ls2[p].valid && !ls2[p].prefetch && !ls2[p].exc;
      ls3_load_va_r[p] <= ls2[p].va;
      ls3_load_pa_r[p] <= ls2[p].pa;
    end
  end

  // Counters and checks
  int issued;
  int dropped;
  int filled;
  int errors;
  string first_error;
  string test_name;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued  <= 0;
      dropped <= 0;
      filled  <= 0;
    end else begin
      issued  <= issued + int'(evt_issued);
      dropped <= dropped + int'(evt_dropped);
      filled  <= filled + int'(evt_filled);
    end
  end

  task automatic fail(input string message);
    if (errors == 0) begin
      first_error = message;
    end
    errors++;
    $display("[%0t] ERROR %s", $time, message);
  endtask

  // The table drops an evicted entry one cycle after the allocation
  logic evict_late_r;
  dc_set_t evict_set_late_r;
  dc_way_t evict_way_late_r;

  always_ff @(posedge clk) begin
    evict_late_r <= rst_n && alloc_valid;
    evict_set_late_r <= alloc_set;
    evict_way_late_r <= alloc_way;
  end

  // Every valid entry sits on a line the cache holds, or was evicted in the cycle before, and
  // carries the committed value
  always @(negedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < VT_ENTRIES; e++) begin
        if (u_vt.valid_r[e]) begin
          dw_addr_t dw;
          line_addr_t line;
          dc_set_t set;
          xlen_t rows[DEC_LOADS];
          dw   = {u_vt.entry_r[e].pa, vt_set_t'(e / VT_WAYS)};
          line = dw[DW_ADDR_WIDTH-1:LINE_OFFSET_WIDTH-DW_OFFSET_WIDTH];
          set  = line_set_of(line, u_vt.entry_r[e].colour);
          if ((!cache_valid[set][u_vt.entry_r[e].way] ||
               cache_line[set][u_vt.entry_r[e].way] != line) &&
              !(evict_late_r && (set == evict_set_late_r) &&
                (u_vt.entry_r[e].way == evict_way_late_r))) begin
            fail($sformatf("entry %0d holds dw %h of a line the cache does not hold there", e, dw));
          end
          // Each lane's data macro holds its own copy of the row
          rows[0] = u_vt.g_data[0].u_data.g_flops.mem_r[e];
          rows[1] = u_vt.g_data[1].u_data.g_flops.mem_r[e];
          for (int l = 0; l < DEC_LOADS; l++) begin
            if (rows[l] != committed(dw)) begin
              fail($sformatf(
                   "entry %0d holds %h in lane %0d for dw %h, memory holds %h",
                   e,
                   rows[l],
                   l,
                   dw,
                   committed(
                       dw
                   )
                   ));
            end
          end
        end
      end
    end
  end

  // The value of a hit comes from the macro one cycle after the lookup, and must be the memory
  // that the lookup saw
  logic [DEC_LOADS-1:0] lookup_check_r;
  vaddr_t lookup_check_va_r[DEC_LOADS];
  xlen_t lookup_check_value_r[DEC_LOADS];

  always @(posedge clk) begin
    for (int l = 0; l < DEC_LOADS; l++) begin
      lookup_check_r[l] <= rst_n && lookup_valid[l] && lookup_hit[l];
      lookup_check_va_r[l] <= lookup_va[l];
      lookup_check_value_r[l] <= committed(dw_of(lookup_va[l]));
    end
  end

  always @(negedge clk) begin
    for (int l = 0; l < DEC_LOADS; l++) begin
      if (rst_n && lookup_check_r[l] && lookup_data[l] != lookup_check_value_r[l]) begin
        fail($sformatf(
             "lookup of %h on lane %0d returned %h, memory held %h",
             lookup_check_va_r[l],
             l,
             lookup_data[l],
             lookup_check_value_r[l]
             ));
      end
    end
  end

  // An eviction never takes a way that another MSHR will fill
  always @(negedge clk) begin
    logic [DC_WAYS-1:0] reserved;
    reserved = reserved_ways(alloc_set);
    if (rst_n && alloc_valid && reserved[alloc_way]) begin
      fail($sformatf("eviction of set %h way %0d, which an MSHR will fill", alloc_set, alloc_way));
    end
  end

  // Address-table update queue on four banks in flops, with no lookups
  localparam int UPDATE_SOURCES = UPDATE_QUEUE_DEPTH;

  at_train_t at_train[TRAIN_LANES];
  logic [AT_BANKS-1:0] at_read_en;
  at_row_t at_read_row[AT_BANKS];
  at_entry_t at_read_data[AT_BANKS];
  logic [AT_BANKS-1:0] at_read_valid;
  logic [AT_BANKS-1:0] at_write_en;
  at_row_t at_write_row[AT_BANKS];
  at_entry_t at_write_data[AT_BANKS];
  wtb_slot_t at_write_slot[AT_BANKS];
  at_entry_t at_wtb_entry[WTB_DEPTH];
  logic [UPDATE_SOURCES-1:0] at_key_valid;
  pc_key_t at_key[UPDATE_SOURCES];
  logic [UPDATE_SOURCES-1:0] at_key_hold;
  at_entry_t at_bank[AT_BANKS][AT_ROWS];
  logic at_bank_written[AT_BANKS][AT_ROWS];

  gl_at_update u_at_update (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_train(at_train),
      .i_lookup_banks('0),
      .o_read_en(at_read_en),
      .o_read_row(at_read_row),
      .i_read_data(at_read_data),
      .i_read_valid(at_read_valid),
      .o_write_en(at_write_en),
      .o_write_row(at_write_row),
      .o_write_data(at_write_data),
      .o_write_slot(at_write_slot),
      .o_wtb_entry(at_wtb_entry),
      .o_key_valid(at_key_valid),
      .o_key(at_key),
      .o_key_hold(at_key_hold)
  );

  always_ff @(posedge clk) begin
    for (int b = 0; b < AT_BANKS; b++) begin
      if (at_read_en[b]) begin
        at_read_data[b]  <= at_bank[b][at_read_row[b]];
        at_read_valid[b] <= at_bank_written[b][at_read_row[b]];
      end
      if (!rst_n) begin
        for (int r = 0; r < AT_ROWS; r++) begin
          at_bank_written[b][r] <= 1'b0;
        end
      end else if (at_write_en[b]) begin
        at_bank[b][at_write_row[b]] <= at_write_data[b];
        at_bank_written[b][at_write_row[b]] <= 1'b1;
      end
    end
  end

  // Reference of the queue, written from the rules of the predictor specification: a cycle's
  // records fit while the queue has room for them, counting one leaving record from 4 queued up,
  // and the newest that do not fit are discarded. A discarded record marks every queued record
  // of its load, and the older records of its cycle, as wrong, with its STQ flag added. Without
  // lookups the oldest two leave together when they are in different banks or of one entry.
  typedef struct {
    at_train_t rec;
    pc_key_t   key;
  } model_rec_t;

  typedef logic [PC_KEY_WIDTH:0] key_hold_t;

  model_rec_t model_queue[$];
  model_rec_t model_u1[$];
  int model_discarded;
  int model_discarded_flagged;
  int model_marked_in_cycle;
  int model_max_queued;
  int model_left;

  function automatic pc_key_t train_key_of(input at_train_t rec);
    return {rec.tag[KEY_TAG_BITS-1:0], rec.index};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_queue.delete();
      model_u1.delete();
      model_discarded = 0;
      model_discarded_flagged = 0;
      model_marked_in_cycle = 0;
      model_max_queued = 0;
      model_left = 0;
    end else begin
      int room;
      int leave;
      model_rec_t incoming[$];

      incoming.delete();
      room = UPDATE_QUEUE_DEPTH - model_queue.size() + ((model_queue.size() >= 4) ? 1 : 0);
      for (int lane = 0; lane < TRAIN_LANES; lane++) begin
        if (at_train[lane].valid) begin
          incoming.push_back('{rec: at_train[lane], key: train_key_of(at_train[lane])});
        end
      end
      for (int n = incoming.size() - 1; n >= room; n--) begin
        model_discarded++;
        model_discarded_flagged += int'(incoming[n].rec.used_wrong || incoming[n].rec.from_stq);
        for (int i = 0; i < model_queue.size(); i++) begin
          if (model_queue[i].key == incoming[n].key) begin
            model_queue[i].rec.used_wrong = 1'b1;
            model_queue[i].rec.from_stq |= incoming[n].rec.from_stq;
          end
        end
        for (int older = 0; older < n; older++) begin
          if (incoming[older].key == incoming[n].key) begin
            model_marked_in_cycle++;
            incoming[older].rec.used_wrong = 1'b1;
            incoming[older].rec.from_stq |= incoming[n].rec.from_stq;
          end
        end
        incoming.pop_back();
      end

      model_u1.delete();
      leave = 0;
      if (model_queue.size() >= 1) leave = 1;
      if (model_queue.size() >= 2 &&
          ((model_queue[0].rec.index == model_queue[1].rec.index) ||
           (model_queue[0].rec.index[AT_BANK_WIDTH-1:0] != model_queue[1].rec.index[AT_BANK_WIDTH-1:0]))) begin
        leave = 2;
      end
      repeat (leave) model_u1.push_back(model_queue.pop_front());
      model_left += leave;
      foreach (incoming[i]) model_queue.push_back(incoming[i]);
      if (model_queue.size() > model_max_queued) model_max_queued = model_queue.size();
    end
  end

  // Training rules of the specification, for a record that leaves alone
  function automatic at_entry_t model_train(input at_entry_t old, input logic hit,
                                            input at_train_t rec);
    at_entry_t entry;
    vaddr_t diff;
    logic fits;
    logic same;
    if (!hit) begin
      return
      '{
          valid: 1'b1,
          tag: rec.tag,
          last: rec.va,
          stride: '0,
          conf: '0,
          distance: 3'd1,
          store_dep: rec.from_stq
      }
      ;
    end
    diff = rec.va - old.last;
    fits = (diff[VA_WIDTH-1:STRIDE_WIDTH-1] == '0) || (diff[VA_WIDTH-1:STRIDE_WIDTH-1] == '1);
    same = fits && (diff[STRIDE_WIDTH-1:0] == old.stride);
    entry = old;
    entry.last = rec.va;
    entry.stride = same ? old.stride : diff[STRIDE_WIDTH-1:0];
    entry.conf = (!same || rec.used_wrong || rec.from_stq) ? '0 :
        ((old.conf == '1) ? old.conf : old.conf + 1'b1);
    entry.distance = !same ? 3'd1 :
        ((rec.confident && rec.pred_right && !rec.vt_hit && old.distance != '1) ?
         old.distance + 1'b1 : old.distance);
    entry.store_dep = old.store_dep || rec.from_stq;
    return entry;
  endfunction

  // The records in U1 write their entries as the reference trains them, a chained pair once,
  // and every record in flight shows its key and hold as the reference has them
  at_entry_t model_entry[AT_ENTRIES];
  logic model_entry_valid[AT_ENTRIES];
  int at_writes;

  always @(negedge clk) begin
    if (!rst_n) begin
      at_writes = 0;
      for (int e = 0; e < AT_ENTRIES; e++) model_entry_valid[e] = 1'b0;
    end else begin
      logic [AT_BANKS-1:0] want_write;
      at_row_t want_row[AT_BANKS];
      at_entry_t want_data[AT_BANKS];
      key_hold_t want_keys[$];
      key_hold_t seen_keys[$];

      want_write = '0;
      want_keys.delete();
      seen_keys.delete();
      foreach (model_u1[i]) begin
        int e;
        at_bank_t b;
        e = int'(model_u1[i].rec.index);
        b = index_bank(model_u1[i].rec.index);
        model_entry[e] = model_train(
          model_entry[e],
          model_entry_valid[e] && (model_entry[e].tag == model_u1[i].rec.tag),
          model_u1[i].rec
        );
        model_entry_valid[e] = 1'b1;
        want_write[b] = 1'b1;
        want_row[b] = index_row(model_u1[i].rec.index);
        want_data[b] = model_entry[e];
      end
      for (int b = 0; b < AT_BANKS; b++) begin
        if (at_write_en[b] != want_write[b] ||
            (want_write[b] && (at_write_row[b] != want_row[b] || at_write_data[b] != want_data[b]))) begin
          fail($sformatf(
               "bank %0d write %b row %0d data %h, the reference writes %b row %0d data %h",
               b,
               at_write_en[b],
               at_write_row[b],
               at_write_data[b],
               want_write[b],
               want_row[b],
               want_data[b]
               ));
        end
        at_writes += int'(at_write_en[b]);
      end

      foreach (model_queue[i]) begin
        want_keys.push_back(
            {model_queue[i].key, model_queue[i].rec.used_wrong || model_queue[i].rec.from_stq});
      end
      for (int i = 0; i < UPDATE_SOURCES; i++) begin
        if (at_key_valid[i]) seen_keys.push_back({at_key[i], at_key_hold[i]});
      end
      want_keys.sort();
      seen_keys.sort();
      if (want_keys != seen_keys) begin
        fail($sformatf(
             "records in flight show keys and holds %p, the reference has %p", seen_keys, want_keys
             ));
      end
    end
  end

  // Stimulus helpers, all driven on the falling edge
  task automatic idle_inputs();
    issue_valid = '0;
    for (int lane = 0; lane < TRAIN_LANES; lane++) begin
      at_train[lane] = '0;
    end
    cand_valid = '0;
    lookup_valid = '0;
    update = '0;
    snoop_valid = 1'b0;
    context_change = 1'b0;
    deny_grant = 1'b0;
    for (int p = 0; p < LD_PIPES; p++) begin
      issue_base[p] = '0;
      cand_va[p] = '0;
      lookup_va[p] = '0;
    end
    snoop_set = '0;
    snoop_line = '0;
    install_valid = 1'b0;
    install_va = '0;
    hold_set = '0;
    hold_clear = '0;
  endtask

  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_all();
    idle_inputs();
    vpf_enable = 1'b1;
    demand_enable = 1'b0;
    fill_error = 1'b0;
    rst_n = 1'b0;
    for (int i = 0; i < SBUF_MODEL; i++) begin
      sbuf_valid[i] = 1'b0;
    end
    mem_written.delete();
    cycles(4);
    rst_n = 1'b1;
    cycles(2);
  endtask

  function automatic dw_addr_t dw_of(input vaddr_t va);
    return dw_addr_t'(va >> DW_OFFSET_WIDTH);
  endfunction

  function automatic line_addr_t line_of(input vaddr_t va);
    return line_addr_t'(va >> LINE_OFFSET_WIDTH);
  endfunction

  task automatic install(input vaddr_t va);
    install_valid = 1'b1;
    install_va = va;
    cycles(1);
    install_valid = 1'b0;
  endtask

  task automatic candidate(input vaddr_t va);
    cand_valid[0] = 1'b1;
    cand_va[0] = va;
    cycles(1);
    cand_valid[0] = 1'b0;
  endtask

  // One cycle of a store entering the store buffer; its bytes forward from the next cycle
  task automatic store(input vaddr_t va, input byte_mask_t mask, input xlen_t data);
    int slot;
    slot = -1;
    for (int i = SBUF_MODEL - 1; i >= 0; i--) begin
      if (!sbuf_valid[i]) begin
        slot = i;
      end
    end
    if (slot < 0) begin
      fail("store-buffer model full");
      return;
    end
    update = '{valid: 1'b1, dw: dw_of(va), mask: mask, data: data};
    sbuf_valid[slot] = 1'b1;
    sbuf_since[slot] = cycle;
    sbuf_dw[slot] = dw_of(va);
    sbuf_mask[slot] = mask;
    sbuf_data[slot] = data;
    cycles(1);
    update = '0;
  endtask

  // The drain writes the store buffer's bytes of one doubleword into the cache
  task automatic drain(input vaddr_t va);
    dw_addr_t dw;
    dw = dw_of(va);
    mem_written[dw] = committed(dw);
    for (int i = 0; i < SBUF_MODEL; i++) begin
      if (sbuf_valid[i] && sbuf_dw[i] == dw) begin
        sbuf_valid[i] = 1'b0;
      end
    end
  endtask

  task automatic snoop(input vaddr_t va);
    snoop_valid = 1'b1;
    snoop_line  = line_of(va);
    snoop_set   = va[LINE_OFFSET_WIDTH+:DC_SET_WIDTH];
    cycles(1);
    snoop_valid = 1'b0;
  endtask

  // The hit is known in the lookup cycle and the data in the next one
  task automatic lookup(input vaddr_t va, output logic hit, output xlen_t data, output xlen_t seen);
    lookup_valid[0] = 1'b1;
    lookup_va[0] = va;
    #1;
    hit  = lookup_hit[0];
    seen = committed(dw_of(va));
    cycles(1);
    lookup_valid[0] = 1'b0;
    data = lookup_data[0];
  endtask

  task automatic expect_lookup(input vaddr_t va, input logic want_hit, input string what);
    logic  hit;
    xlen_t data;
    xlen_t seen;
    lookup(va, hit, data, seen);
    if (hit != want_hit) begin
      fail($sformatf("%s: lookup of %h hit=%0b, expected %0b", what, va, hit, want_hit));
    end else if (hit && data != seen) begin
      fail($sformatf("%s: lookup of %h returned %h, memory holds %h", what, va, data, seen));
    end
  endtask

  // Wait until no prefetch is outstanding and no fill is pending
  task automatic settle(input string what);
    int waited;
    waited = 0;
    cycles(2);
    while ((u_vpf.busy != '0 || u_vpf.cand_valid_r != '0 || (mshr_valid & ~mshr_hold) != '0) &&
           waited < SETTLE_LIMIT) begin
      cycles(1);
      waited++;
    end
    if (waited >= SETTLE_LIMIT) begin
      fail($sformatf("%s: prefetches still outstanding after %0d cycles", what, SETTLE_LIMIT));
    end
    cycles(4);
  endtask

  task automatic expect_counts(input int want_issued, input int want_dropped, input int want_filled,
                               input string what);
    if (issued != want_issued || dropped != want_dropped || filled != want_filled) begin
      fail($sformatf(
           "%s: issued/dropped/filled %0d/%0d/%0d, expected %0d/%0d/%0d",
           what,
           issued,
           dropped,
           filled,
           want_issued,
           want_dropped,
           want_filled
           ));
    end
  endtask

  // Wait for the prefetch to enter a pipe, leaving us on the falling edge of its LS0 cycle
  task automatic wait_issue(input string what);
    int waited;
    waited = 0;
    while (!(pf_valid && pf_ready) && waited < 100) begin
      cycles(1);
      waited++;
    end
    if (waited >= 100) begin
      fail($sformatf("%s: prefetch never issued", what));
    end
  endtask

  // Tests
  localparam vaddr_t BASE = 48'h0000_1234_5000;

  task automatic test_pf_hit_fill();
    vaddr_t va;
    va = BASE + 48'h48;
    install(va);
    expect_lookup(va, 1'b0, "before the prefetch");
    candidate(va);
    settle("pf_hit_fill");
    expect_lookup(va, 1'b1, "after the prefetch");
    expect_counts(1, 0, 1, "pf_hit_fill");
    if (allocations != 0) fail("a hit allocated an MSHR");

    // A candidate the table already covers is not issued again
    candidate(va + 48'h4);
    settle("covered");
    expect_counts(1, 0, 1, "covered candidate");
  endtask

  // A store enters the store buffer at each offset from the prefetch's LS0 cycle. Up to LS3 it
  // drops the prefetch; later it updates the entry the prefetch made.
  task automatic test_store_race();
    for (int offset = -2; offset <= 5; offset++) begin
      vaddr_t va;
      int want_filled;
      va = BASE + 48'h1000 * (offset + 3) + 48'h10;
      install(va);
      want_filled = filled + ((offset > 3) ? 1 : 0);
      fork
        candidate(va);
        begin
          if (offset < 0) begin
            cycles(2 + offset);
          end else begin
            wait_issue("store_race");
            cycles(offset);
          end
          store(va, 8'h0f, {32'h0, 32'hc0de_0000 | 32'(offset + 2)});
        end
      join
      settle("store_race");
      if (filled != want_filled) begin
        fail($sformatf("store at offset %0d: filled %0d, expected %0d", offset, filled, want_filled
             ));
      end
      expect_lookup(va, offset > 3, $sformatf("store at offset %0d", offset));
    end
  endtask

  // A snoop invalidation at each offset from the prefetch's LS0 cycle: the table never keeps an
  // entry of the snooped line, and a prefetch that read the line before the snoop is dropped
  task automatic test_snoop_race();
    for (int offset = 0; offset <= 5; offset++) begin
      vaddr_t va;
      int start_filled;
      va = BASE + 48'h1000 * (offset + 16) + 48'h28;
      install(va);
      start_filled = filled;
      fork
        candidate(va);
        begin
          wait_issue("snoop_race");
          cycles(offset);
          snoop(va);
        end
      join
      cycles(2);
      expect_lookup(va, 1'b0, $sformatf("snoop at offset %0d", offset));
      settle("snoop_race");
      // A snoop before the read makes the prefetch miss, fetch the line again and fill legally;
      // one from the read to LS3 drops it, and a later one removes the entry it made
      if (filled != start_filled + ((offset == 0 || offset > 3) ? 1 : 0)) begin
        fail($sformatf(
             "snoop at offset %0d: %0d fills, expected %0d",
             offset,
             filled - start_filled,
             (offset == 0 || offset > 3) ? 1 : 0
             ));
      end
    end
  endtask

  // Core issue takes both pipes for a long burst, as after a flush; queued prefetches and one
  // waiting on its MSHR all complete afterwards
  task automatic test_flush_keeps_prefetches();
    vaddr_t miss_va;
    miss_va = BASE + 48'h2_0000;
    for (int i = 0; i < 4; i++) begin
      install(BASE + 48'h3_0008 + 48'h1008 * i);
    end
    candidate(miss_va);
    wait_issue("flush");
    cycles(5);
    issue_valid   = '1;
    issue_base[0] = 64'(BASE + 48'h4_0000);
    issue_base[1] = 64'(BASE + 48'h4_0040);
    for (int i = 0; i < 4; i++) begin
      candidate(BASE + 48'h3_0008 + 48'h1008 * i);
    end
    cycles(40);
    if (issued != 1) fail($sformatf("%0d prefetches issued while the pipes were busy", issued));
    issue_valid = '0;
    settle("flush");
    expect_counts(5, 0, 5, "flush");
    expect_lookup(miss_va, 1'b1, "missed prefetch after the burst");
    for (int i = 0; i < 4; i++) begin
      expect_lookup(BASE + 48'h3_0008 + 48'h1008 * i, 1'b1, "queued prefetch after the burst");
    end
  endtask

  // A context change clears the table and cancels queued, in-pipe and missing prefetches
  task automatic test_satp_cancels();
    vaddr_t hit_va;
    hit_va = BASE + 48'h5_0008;
    install(hit_va);
    candidate(hit_va);
    settle("satp first fill");
    expect_lookup(hit_va, 1'b1, "before the change");

    candidate(BASE + 48'h6_0000);
    wait_issue("satp miss");
    cycles(6);
    for (int i = 0; i < 3; i++) begin
      install(BASE + 48'h7_0000 + 48'h1000 * i);
      candidate(BASE + 48'h7_0000 + 48'h1000 * i);
    end
    // Now one prefetch waits on its MSHR and the others are queued or in the pipe
    context_change = 1'b1;
    lookup_valid[0] = 1'b1;
    lookup_va[0] = hit_va;
    #1;
    if (lookup_hit[0]) fail("lookup hit in the cycle of the change");
    cycles(1);
    context_change  = 1'b0;
    lookup_valid[0] = 1'b0;
    if (u_vpf.busy != '0) fail("prefetches outstanding after the change");
    settle("satp");
    expect_lookup(hit_va, 1'b0, "entry from before the change");
    expect_lookup(BASE + 48'h6_0000, 1'b0, "cancelled miss after its fill");
    for (int i = 0; i < 3; i++) begin
      expect_lookup(BASE + 48'h7_0000 + 48'h1000 * i, 1'b0, "cancelled prefetch");
    end
    if (filled != 1) fail($sformatf("%0d fills, expected only the first", filled));
    if (dropped != issued - 1) fail($sformatf("%0d issued, %0d dropped", issued, dropped));
  endtask

  // A prefetch miss takes an MSHR only while fewer than four are busy
  task automatic test_mshr_gate();
    vaddr_t va;
    hold_set = MSHR_NUM'((1 << VPF_MSHR_LIMIT) - 1);
    cycles(1);
    hold_set = '0;
    va = BASE + 48'h8_0010;
    candidate(va);
    settle("gate closed");
    expect_counts(1, 1, 0, "gate closed");
    if (allocations != 0) fail("a prefetch allocated with four MSHRs busy");
    expect_lookup(va, 1'b0, "gate closed");

    hold_clear[VPF_MSHR_LIMIT-1] = 1'b1;
    cycles(1);
    hold_clear = '0;
    candidate(va);
    settle("gate open");
    expect_counts(2, 1, 1, "gate open");
    if (allocations != 1) fail($sformatf("%0d allocations with three MSHRs busy", allocations));
    expect_lookup(va, 1'b1, "gate open");

    // A fill error ends the prefetch
    fill_error = 1'b1;
    candidate(va + 48'h1000);
    settle("fill error");
    fill_error = 1'b0;
    expect_counts(3, 2, 1, "fill error");
    expect_lookup(va + 48'h1000, 1'b0, "fill error");
  endtask

  // DTLB-free drops: an I/O region, no region, a bank not granted is issued again
  task automatic test_pf_drops();
    candidate(IO_BASE + 48'h40);
    candidate(NO_REGION + 48'h40);
    settle("drops");
    expect_counts(2, 2, 0, "I/O and no region");
    if (allocations != 0) fail("a dropped prefetch allocated");

    install(BASE + 48'h9_0000);
    deny_grant = 1'b1;
    candidate(BASE + 48'h9_0000);
    cycles(12);
    deny_grant = 1'b0;
    settle("bank");
    expect_counts(3, 2, 1, "bank not granted");
    expect_lookup(BASE + 48'h9_0000, 1'b1, "bank not granted");
  endtask

  // With the engine off, a loop-invariant load fills the table again and again but only ever
  // holds one entry for its doubleword, and stores between instances keep it current
  task automatic test_demand_fill_one_entry();
    vaddr_t va;
    vaddr_t alias_va;
    va = BASE + 48'ha_0018;
    alias_va = va + 48'h0000_0100_0000;
    vpf_enable = 1'b0;
    demand_enable = 1'b1;
    install(va);
    for (int i = 0; i < 16; i++) begin
      issue_valid[0] = 1'b1;
      issue_base[0]  = 64'(va);
      cycles(1);
      issue_valid[0] = 1'b0;
      cycles(i % 4);
      if (i % 3 == 1) begin
        store(va, 8'hf0, {32'h1000_0000 | 32'(i), 32'h0});
        cycles(1);
        drain(va);
      end
      cycles(5);
      expect_lookup(va, 1'b1, $sformatf("instance %0d", i));
    end
    cycles(4);
    begin
      int copies;
      copies = 0;
      for (int e = 0; e < VT_ENTRIES; e++) begin
        if (u_vt.valid_r[e] && {u_vt.entry_r[e].pa, vt_set_t'(e / VT_WAYS)} == dw_of(va)) begin
          copies++;
        end
      end
      if (copies != 1) fail($sformatf("%0d entries hold the doubleword", copies));
    end
    expect_lookup(alias_va, 1'b0, "other address in the set");
    if (issued != 0) fail("the disabled engine issued");
  endtask

  // Every lookup of the watched doubleword, on lane 1, hits only with the committed value
  logic watch_valid;
  vaddr_t watch_va;
  int watch_hits;

  always @(negedge clk) begin
    if (rst_n && watch_valid) begin
      lookup_valid[1] = 1'b1;
      lookup_va[1] = watch_va;
      #1;
      if (lookup_hit[1]) begin
        watch_hits++;
      end
    end
  end

  // Cycle of the next table write by a prefetch fill of the given doubleword
  int fill_seen;

  task automatic wait_fill(input dw_addr_t dw, input string what);
    int waited;
    waited = 0;
    while (!(pf_fill.valid && pf_fill_taken && pf_fill.dw == dw) && waited < 100) begin
      cycles(1);
      waited++;
    end
    if (waited >= 100) fail($sformatf("%s: no fill of dw %h", what, dw));
    fill_seen = cycle;
  endtask

  // A store to D enters the store buffer at each offset from the cycle in which a prefetch fill of
  // another doubleword takes the write bus. Either D already has an entry, which must be
  // invalidated or updated, or a prefetch of D reads the cache around the store and must not fill
  // the old bytes
  task automatic test_update_beside_fill();
    int latency;
    int store_seen;
    int start_allocations;
    vaddr_t first;

    // Issue-to-write latency of a prefetch that hits
    first = BASE + 48'h30_0008;
    install(first);
    fork
      candidate(first);
      begin
        int issued_at;
        wait_issue("calibration");
        issued_at = cycle;
        wait_fill(dw_of(first), "calibration");
        latency = fill_seen - issued_at;
      end
    join
    settle("calibration");
    $display("prefetch fill %0d cycles after issue", latency);

    for (int held = 0; held < 2; held++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        vaddr_t other;
        vaddr_t stored;
        int slot;
        slot = 5 * held + offset + 2;
        other = BASE + 48'h31_0000 + 48'h40 * slot + 48'h10;
        stored = BASE + 48'h41_0400 + 48'h40 * slot + 48'h28;
        install(other);
        install(stored);
        if (held == 1) begin
          candidate(stored);
          settle("update_beside_fill entry");
          expect_lookup(stored, 1'b1, "entry before the store");
        end

        start_allocations = allocations;
        watch_va = stored;
        watch_valid = 1'b1;
        fork
          begin
            cand_valid = '1;
            cand_va[0] = other;
            cand_va[1] = stored;
            cycles(1);
            cand_valid = '0;
          end
          begin
            int waited;
            waited = 0;
            while (!(pf_valid && pf_ready && pf_va == (other & ~vaddr_t'(7))) && waited < 100) begin
              cycles(1);
              waited++;
            end
            if (waited >= 100) fail("update_beside_fill: prefetch of the other dw never issued");
            cycles(latency + offset);
            store_seen = cycle;
            store(stored, 8'h3c, {32'h5eed_0000 | 32'(slot), 32'h0bad_f00d});
          end
          wait_fill(dw_of(other), "update_beside_fill");
        join
        settle("update_beside_fill");
        watch_valid = 1'b0;
        lookup_valid[1] = 1'b0;
        expect_lookup(other, 1'b1, $sformatf("other dw, store at offset %0d", offset));
        if (allocations != start_allocations) begin
          fail($sformatf("offset %0d: a prefetch missed in the cache", offset));
        end
        if (store_seen - fill_seen != offset) begin
          fail($sformatf("store meant for offset %0d came %0d cycles from the fill", offset,
                         store_seen - fill_seen));
        end

        // The entry is updated in place, except beside the fill, where it must be invalidated
        if (held == 1) begin
          expect_lookup(stored, offset != 0, $sformatf("held entry, store at offset %0d", offset));
        end

        drain(stored);
        cycles(2);
      end
    end
    $display("update_beside_fill: %0d checked lookup hits", watch_hits);
  endtask

  // Lookups on both lanes in one cycle. The data of every hit is checked in the next cycle by the
  // lookup check above
  task automatic lookup_pair(input vaddr_t va0, input vaddr_t va1, output logic [DEC_LOADS-1:0] hit);
    lookup_valid = '1;
    lookup_va[0] = va0;
    lookup_va[1] = va1;
    #1;
    hit = lookup_hit;
    cycles(1);
    lookup_valid = '0;
  endtask

  // Doublewords of VT set 3 (address bits 6:3), each on its own cache line
  function automatic vaddr_t set_member(input int index);
    return BASE + 48'h50_0000 + 48'h80 * index + 48'h18;
  endfunction

  // Prefetch one doubleword into the table and wait until it is there
  task automatic prefetch_into_table(input vaddr_t va, input string what);
    install(va);
    candidate(va);
    settle(what);
    expect_lookup(va, 1'b1, what);
  endtask

  // Fill one set with four members from first on
  task automatic fill_value_set(input int first, output vaddr_t residents[VT_WAYS]);
    for (int w = 0; w < VT_WAYS; w++) begin
      residents[w] = set_member(first + w);
      prefetch_into_table(residents[w], "fill the set");
    end
  endtask

  // Wait for the falling edge of the cycle in which a prefetch fill of dw takes the write bus
  task automatic wait_fill_cycle(input dw_addr_t dw, input string what);
    int waited;
    waited = 0;
    #1;
    while (!(pf_fill.valid && pf_fill_taken && pf_fill.dw == dw) && waited < 200) begin
      cycles(1);
      #1;
      waited++;
    end
    if (waited >= 200) fail($sformatf("%s: no fill of dw %h", what, dw));
  endtask

  // Which of the set's residents a fill replaced: those that no longer hit
  task automatic residents_missing(input vaddr_t residents[VT_WAYS], output logic [VT_WAYS-1:0] gone);
    for (int w = 0; w < VT_WAYS; w++) begin
      logic  hit;
      xlen_t data;
      xlen_t seen;
      lookup(residents[w], hit, data, seen);
      gone[w] = !hit;
    end
  endtask

  // A prefetch fill of a new doubleword O into a full set, with a store to a resident S in the
  // fill cycle. Sometimes the fill replaces S's own way, otherwise another one, and S's entry is
  // invalidated either way. Lookups of S and O run in the fill cycle and in the next
  task automatic test_update_beside_fill_rows();
    localparam int ATTEMPTS = 16;
    vaddr_t residents[VT_WAYS];
    int next_member;
    int same_row;
    int other_row;

    fill_value_set(0, residents);
    next_member = VT_WAYS;
    same_row = 0;
    other_row = 0;

    for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
      int stored_way;
      vaddr_t stored;
      vaddr_t fresh;
      logic [DEC_LOADS-1:0] hit_same;
      logic [DEC_LOADS-1:0] hit_next;
      logic [VT_WAYS-1:0] gone;
      int victim;
      string what;

      // The stored resident moves on by one each round and skips one more every four rounds, so
      // that whatever way the replacement pointer starts at, some rounds store to its victim
      stored_way = (attempt + attempt / VT_WAYS) % VT_WAYS;
      stored = residents[stored_way];
      fresh = set_member(next_member++);
      what = $sformatf("attempt %0d", attempt);
      install(fresh);

      fork
        candidate(fresh);
        begin
          wait_fill_cycle(dw_of(fresh), what);
          fork
            store(stored, 8'hff, {32'h5eed_0000 | 32'(attempt), 32'h0bad_f00d});
            lookup_pair(stored, fresh, hit_same);
          join
          lookup_pair(stored, fresh, hit_next);
        end
      join
      settle(what);

      // The fill took one way, and the update invalidated S's entry if the fill did not replace it
      residents_missing(residents, gone);
      victim = -1;
      for (int w = 0; w < VT_WAYS; w++) begin
        if (gone[w] && w != stored_way) victim = w;
      end
      if (!gone[stored_way]) begin
        fail($sformatf("%s: the entry of %h survived a store beside the fill", what, stored));
      end
      if ($countones(gone) != (victim < 0 ? 1 : 2)) begin
        fail($sformatf("%s: residents gone %b after one fill and one update", what, gone));
      end

      if (victim < 0) begin
        same_row++;
        if (hit_same[0]) begin
          fail($sformatf("%s: lookup of %h hit in the cycle its row was written", what, stored));
        end
      end else begin
        other_row++;
      end
      if (hit_same[1]) fail($sformatf("%s: %h hit before its fill was written", what, fresh));
      if (hit_next[0]) fail($sformatf("%s: %h hit after the store beside the fill", what, stored));
      if (!hit_next[1]) fail($sformatf("%s: %h missed in the cycle after its fill", what, fresh));

      // Bring S back into the way it left, so the set is full again
      drain(stored);
      cycles(2);
      residents[victim < 0 ? stored_way : victim] = fresh;
      if (victim >= 0) prefetch_into_table(stored, {what, ", refill"});
    end
    $display("update_beside_fill_rows: %0d fills replaced the stored entry's row, %0d another row",
             same_row, other_row);
    if (same_row == 0 || other_row == 0) begin
      fail($sformatf("the fills replaced the stored row %0d times and another row %0d times",
                     same_row, other_row));
    end
  endtask

  // A lookup whose row is written at the edge that ends its cycle makes no prediction: by a store's
  // update, by a fill that replaces the way, and by a demand fill that rewrites its own way. In the
  // next cycle the row reads back the value just written
  task automatic test_same_row_read_write();
    byte_mask_t masks[3];
    vaddr_t residents[VT_WAYS];
    vaddr_t held;
    int collisions;

    // Update
    masks = '{8'hff, 8'h3c, 8'h01};
    held = BASE + 48'h60_0028;
    prefetch_into_table(held, "update");
    foreach (masks[m]) begin
      logic [DEC_LOADS-1:0] hit_same;
      logic [DEC_LOADS-1:0] hit_next;
      fork
        store(held, masks[m], {32'h7777_0000 | 32'(m), 32'h1357_9bdf});
        lookup_pair(held, held, hit_same);
      join
      lookup_pair(held, held, hit_next);
      if (hit_same != '0) begin
        fail($sformatf("update mask %h: lookup hit %b in the cycle of the update", masks[m], hit_same));
      end
      if (hit_next != '1) begin
        fail($sformatf("update mask %h: lookup hit %b in the cycle after it", masks[m], hit_next));
      end
      drain(held);
      cycles(2);
    end

    // Fill over a valid way: two residents looked up in the fill cycle, the one replaced must miss
    fill_value_set(16, residents);
    collisions = 0;
    for (int attempt = 0; attempt < 2 * VT_WAYS; attempt++) begin
      int first;
      int second;
      vaddr_t fresh;
      logic [DEC_LOADS-1:0] hit_same;
      logic [VT_WAYS-1:0] gone;
      string what;

      first = attempt % VT_WAYS;
      second = (attempt + 1 + attempt / VT_WAYS) % VT_WAYS;
      fresh = set_member(24 + attempt);
      what = $sformatf("fill %0d", attempt);
      install(fresh);
      fork
        candidate(fresh);
        begin
          wait_fill_cycle(dw_of(fresh), what);
          lookup_pair(residents[first], residents[second], hit_same);
        end
      join
      settle(what);
      residents_missing(residents, gone);
      if ($countones(gone) != 1) fail($sformatf("%s: residents gone %b after one fill", what, gone));
      for (int w = 0; w < VT_WAYS; w++) begin
        if (gone[w]) begin
          if ((w == first && hit_same[0]) || (w == second && hit_same[1])) begin
            fail($sformatf("%s: lookup of %h hit in the cycle its way was replaced", what,
                           residents[w]));
          end
          if (w == first || w == second) collisions++;
          residents[w] = fresh;
        end
      end
      expect_lookup(fresh, 1'b1, what);
    end
    if (collisions == 0) fail("no lookup met the fill that replaced its way");

    // Demand fill that rewrites the way of its own doubleword
    vpf_enable = 1'b0;
    demand_enable = 1'b1;
    held = BASE + 48'h61_0010;
    install(held);
    for (int pass = 0; pass < 4; pass++) begin
      logic [DEC_LOADS-1:0] hit_same;
      logic [DEC_LOADS-1:0] hit_next;
      int waited;
      issue_valid[0] = 1'b1;
      issue_base[0] = 64'(held);
      cycles(1);
      issue_valid[0] = 1'b0;
      waited = 0;
      #1;
      while (!demand_fill.valid && waited < 20) begin
        cycles(1);
        #1;
        waited++;
      end
      if (waited >= 20) fail($sformatf("demand pass %0d never filled", pass));
      lookup_pair(held, held, hit_same);
      lookup_pair(held, held, hit_next);
      if (pass > 0 && hit_same != '0) begin
        fail($sformatf("demand pass %0d: lookup hit %b in the cycle of the fill", pass, hit_same));
      end
      if (hit_next != '1) begin
        fail($sformatf("demand pass %0d: lookup hit %b in the cycle after it", pass, hit_next));
      end
      cycles(3);
    end
    $display("same_row_read_write: %0d lookups met the fill that replaced their way", collisions);
  endtask

  // A store to a held entry in the LS3 cycle of a demand load whose fill is offered and then
  // dropped, because the store buffer holds bytes of its doubleword. The update must invalidate the
  // held entry, in a lookup in that cycle and after it
  task automatic test_update_beside_dropped_fill();
    vaddr_t held;
    vaddr_t other;
    held  = BASE + 48'h62_0010;
    other = BASE + 48'h63_0020;
    prefetch_into_table(held, "held entry");
    install(other);
    vpf_enable = 1'b0;
    demand_enable = 1'b1;
    store(other, 8'h0f, {32'h0, 32'h2468_ace0});

    for (int pass = 0; pass < 2; pass++) begin
      logic [DEC_LOADS-1:0] hit_same;
      int waited;
      string what;
      what = $sformatf("pass %0d", pass);
      issue_valid[0] = 1'b1;
      issue_base[0]  = 64'(other);
      cycles(1);
      issue_valid[0] = 1'b0;
      waited = 0;
      #1;
      while (!(demand_offered && demand_fill.dw == dw_of(other)) && waited < 20) begin
        cycles(1);
        #1;
        waited++;
      end
      if (waited >= 20) fail($sformatf("%s: the load of %h offered no fill", what, other));
      if (demand_fill.valid) fail($sformatf("%s: the load of %h filled past the store buffer", what,
                                            other));
      fork
        store(held, 8'h3c, {32'h0bad_0000 | 32'(pass), 32'h1357_9bdf});
        lookup_pair(held, held, hit_same);
      join
      if (hit_same != '0) begin
        fail($sformatf("%s: lookup hit %b in the cycle of the update", what, hit_same));
      end
      expect_lookup(held, 1'b0, {what, ", after the update"});
      drain(held);
      cycles(2);

      // Bring the entry back for the next pass
      vpf_enable = 1'b1;
      demand_enable = 1'b0;
      prefetch_into_table(held, {what, ", refill"});
      vpf_enable = 1'b0;
      demand_enable = 1'b1;
    end
    drain(other);
  endtask

  // Two records a cycle for two entries of AT bank 0 (rows 4 and 0) for 32 cycles, as from a
  // full LDQ committing two loads a cycle. The records alternate between the two loads, so no two
  // of one entry meet at the head. One single record halfway swaps the lanes, so each load is the
  // second of its cycle for 16 cycles, and each carries a flag once while the queue is full. In two
  // of the full cycles both lanes commit one load, so the discarded record marks its own lane 0. The
  // reference above checks every write, key and hold.
  task automatic test_update_queue_full();
    localparam int COMMIT_CYCLES = 32;
    localparam int FLAG_STQ_CYCLE = 12;
    localparam int FLAG_WRONG_CYCLE = 26;
    localparam int SAME_LOAD_FIRST = 9;
    localparam int SAME_LOAD_CYCLES = 2;
    localparam at_index_t INDEX_A = {7'd4, 2'd0};
    localparam at_index_t INDEX_B = {7'd0, 2'd0};
    int records;
    int instance_a;
    int instance_b;
    instance_a = 0;
    instance_b = 0;
    records = 0;
    for (int c = 0; c <= COMMIT_CYCLES; c++) begin
      for (int lane = 0; lane < TRAIN_LANES; lane++) begin
        logic load_b;
        load_b = (c < COMMIT_CYCLES / 2) ? (lane == 1) : (lane == 0);
        if ((c >= SAME_LOAD_FIRST) && (c < SAME_LOAD_FIRST + SAME_LOAD_CYCLES)) begin
          load_b = 1'b1;
        end
        at_train[lane] = '0;
        if (c == COMMIT_CYCLES / 2) begin
          load_b = 1'b0;
          if (lane == 1) continue;
        end
        at_train[lane].valid = 1'b1;
        at_train[lane].index = load_b ? INDEX_B : INDEX_A;
        at_train[lane].tag = load_b ? 16'h5a5a : 16'h1234;
        at_train[lane].va = load_b ? vaddr_t'(48'h9000 + 16 * instance_b) :
            vaddr_t'(48'h8000 + 8 * instance_a);
        at_train[lane].from_stq = load_b && (c == FLAG_STQ_CYCLE);
        at_train[lane].used_wrong = !load_b && (c == FLAG_WRONG_CYCLE);
        if (load_b) begin
          instance_b++;
        end else begin
          instance_a++;
        end
        records++;
      end
      cycles(1);
    end
    for (int lane = 0; lane < TRAIN_LANES; lane++) begin
      at_train[lane] = '0;
    end
    cycles(20);

    $display(
        "update_queue_full: %0d records, %0d discarded, %0d marked their own lane 0, %0d bank writes, at most %0d queued",
        records, model_discarded, model_marked_in_cycle, at_writes, model_max_queued);
    if (model_discarded_flagged != 2 || model_max_queued != UPDATE_QUEUE_DEPTH) begin
      fail($sformatf(
           "%0d flagged records discarded and at most %0d queued, so the stimulus misses the case",
           model_discarded_flagged,
           model_max_queued
           ));
    end
    if (model_marked_in_cycle == 0) begin
      fail("no discarded record marked the first record of its own cycle");
    end
    if (model_left != records - model_discarded || model_queue.size() != 0 || model_u1.size() != 0) begin
      fail($sformatf("%0d records trained of %0d kept", model_left, records - model_discarded));
    end
    if (u_at_update.stat_discarded != longint'(model_discarded)) begin
      fail($sformatf(
           "the report counts %0d discarded records, the reference %0d",
           u_at_update.stat_discarded,
           model_discarded
           ));
    end
    if (!model_entry[INDEX_B].store_dep) begin
      fail(
          "the discarded record that took STQ bytes left its entry without the store-dependent bit");
    end
  endtask

  // Cycle in which each prefetch entered a pipe, by its address, sampled after the cycle's inputs
  int pf_issue_cycle[vaddr_t];

  always @(negedge clk) begin
    #2;
    if (rst_n && pf_valid && pf_ready) begin
      pf_issue_cycle[pf_va] = cycle;
    end
  end

  task automatic expect_issue_by(input vaddr_t va, input int latest, input string what);
    vaddr_t dw_va;
    dw_va = va & ~vaddr_t'(DW_BYTES - 1);
    if (!pf_issue_cycle.exists(dw_va)) begin
      fail($sformatf("%s: prefetch of %h never issued", what, va));
    end else if (pf_issue_cycle[dw_va] > latest) begin
      fail($sformatf("%s: prefetch of %h issued in cycle %0d, expected by %0d", what, va,
                     pf_issue_cycle[dw_va], latest));
    end
  endtask

  // A loop load on pipe 0 reads bank 0 of set 0x40 in every cycle, so gl_agu must hold back a
  // prefetch of bank 0 in set 0x8d for the whole loop. Holding it back costs one cycle, so the
  // loop's own prefetch (same set) and one of bank 1, taken a cycle later, issue at most one and two
  // cycles later than a lone prefetch would. The held prefetch issues in the first cycle without
  // the loop load.
  task automatic test_held_back_prefetch();
    localparam int LOOP_CYCLES = 60;
    vaddr_t lone_va;
    vaddr_t loop_va;
    vaddr_t held_va;
    vaddr_t other_va;
    int alone;
    int start;
    int loop_end;

    lone_va = BASE + 48'h13_0010;
    loop_va = BASE + 48'h14_0000;
    held_va = BASE + 48'h14_1340;
    other_va = BASE + 48'h15_2008;
    install(lone_va);
    install(loop_va);
    install(held_va);
    install(other_va);

    // Candidate-to-issue latency of a prefetch with idle pipes
    start = cycle;
    candidate(lone_va);
    settle("lone prefetch");
    if (!pf_issue_cycle.exists(lone_va)) begin
      fail("lone prefetch never issued");
      return;
    end
    alone = pf_issue_cycle[lone_va] - start;
    $display("held_back_prefetch: a lone prefetch issues %0d cycles after its candidate", alone);

    issue_valid[0] = 1'b1;
    issue_base[0]  = 64'(loop_va);
    cycles(2);
    start = cycle;
    candidate(held_va);
    cand_valid = '1;
    cand_va[0] = loop_va;
    cand_va[1] = other_va;
    cycles(1);
    cand_valid = '0;
    cycles(LOOP_CYCLES);

    expect_issue_by(loop_va, start + 1 + alone + 1, "loop's own prefetch behind the held one");
    expect_issue_by(other_va, start + 1 + alone + 2, "other bank behind the held one");
    if (pf_issue_cycle.exists(held_va)) begin
      fail($sformatf("prefetch of %h issued in cycle %0d beside a load of its bank in another set",
                     held_va, pf_issue_cycle[held_va]));
    end
    expect_lookup(loop_va, 1'b1, "loop's own doubleword during the loop");
    expect_lookup(other_va, 1'b1, "other bank during the loop");
    expect_lookup(held_va, 1'b0, "held doubleword during the loop");

    loop_end = cycle;
    issue_valid[0] = 1'b0;
    settle("held_back_prefetch");
    expect_issue_by(held_va, loop_end, "held prefetch after the loop");
    expect_lookup(held_va, 1'b1, "held doubleword after the loop");
    expect_counts(4, 0, 4, "held_back_prefetch");
  endtask

  // Random candidates, stores, drains, snoops, core loads, fill errors, context changes and
  // engine switches over a small set of lines, checked by the per-cycle entry check and by the
  // counters adding up at the end
  task automatic test_random(input int seed);
    localparam int PF_LINES = 12;
    localparam int DEMAND_LINES = 4;
    localparam int STEPS = 6000;
    vaddr_t pf_pool[PF_LINES];
    vaddr_t demand_pool[DEMAND_LINES];
    int stores_pending;
    void'($urandom(seed));
    // Lines share four cache sets, so allocations evict each other
    for (int i = 0; i < PF_LINES; i++) begin
      pf_pool[i] = BASE + 48'h10_0000 + 48'h1_0000 * (i % 6) + 48'h40 * (i / 6);
    end
    for (int i = 0; i < DEMAND_LINES; i++) begin
      demand_pool[i] = BASE + 48'h20_0000 + 48'h1_0000 * i;
      install(demand_pool[i]);
    end
    stores_pending = 0;
    for (int step = 0; step < STEPS; step++) begin
      int pick;
      vaddr_t va;
      pick = $urandom_range(999);
      va   = pf_pool[$urandom_range(PF_LINES-1)] + vaddr_t'($urandom_range(7) * 8);
      if ($urandom_range(99) < 30) begin
        cand_valid[0] = 1'b1;
        cand_va[0] = va;
        cand_valid[1] = ($urandom_range(3) == 0);
        cand_va[1] = pf_pool[$urandom_range(PF_LINES-1)] + vaddr_t'($urandom_range(7) * 8);
      end
      if ($urandom_range(99) < 10) begin
        issue_valid[0] = 1'b1;
        issue_base[0] =
            64'(demand_pool[$urandom_range(DEMAND_LINES-1)] + vaddr_t'($urandom_range(7) * 8));
      end
      if ($urandom_range(99) < 5) begin
        lookup_valid[1] = 1'b1;
        lookup_va[1] = ($urandom_range(1) == 0) ? va :
            demand_pool[$urandom_range(DEMAND_LINES-1)] + vaddr_t'($urandom_range(7) * 8);
      end
      if (pick < 40) begin
        snoop_valid = 1'b1;
        snoop_line  = line_of(va);
        snoop_set   = va[LINE_OFFSET_WIDTH+:DC_SET_WIDTH];
      end
      deny_grant = ($urandom_range(99) < 3);
      fill_error = ($urandom_range(99) < 5);
      context_change = (pick >= 995);
      #1;
      if (pick >= 40 && pick < 120) begin
        vaddr_t store_va;
        store_va = ($urandom_range(1) == 0) ? va :
            demand_pool[$urandom_range(DEMAND_LINES-1)] + vaddr_t'($urandom_range(7) * 8);
        store(store_va, byte_mask_t'($urandom_range(255)) | 8'h01, {$urandom, $urandom});
        stores_pending++;
      end else begin
        cycles(1);
      end
      idle_inputs();
      if (stores_pending > 8 || (stores_pending > 0 && $urandom_range(99) < 10)) begin
        for (int i = 0; i < SBUF_MODEL; i++) begin
          if (sbuf_valid[i] && sbuf_since[i] < cycle) begin
            drain(vaddr_t'(sbuf_dw[i]) << DW_OFFSET_WIDTH);
            stores_pending = 0;
            for (int j = 0; j < SBUF_MODEL; j++) begin
              stores_pending += int'(sbuf_valid[j]);
            end
            break;
          end
        end
      end
      if (pick >= 990 && pick < 995) begin
        vpf_enable = !vpf_enable;
        demand_enable = !vpf_enable;
      end
    end
    vpf_enable = 1'b1;
    fill_error = 1'b0;
    settle("random");
    if (issued != dropped + filled) begin
      fail($sformatf("%0d issued, %0d dropped and %0d filled", issued, dropped, filled));
    end
    $display("random seed %0d: %0d issued, %0d dropped, %0d filled, %0d allocations", seed, issued,
             dropped, filled, allocations);
    if (filled == 0 || dropped == 0 || allocations == 0) begin
      fail("the random run filled, dropped or allocated nothing");
    end
  endtask

  initial begin
    int seed;
    errors = 0;
    watch_valid = 1'b0;
    watch_hits = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    first_error = "";
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "pf_hit_fill";
    end
    reset_all();
    case (test_name)
      "pf_hit_fill": test_pf_hit_fill();
      "store_race": test_store_race();
      "snoop_race": test_snoop_race();
      "flush_keeps_prefetches": test_flush_keeps_prefetches();
      "satp_cancels": test_satp_cancels();
      "mshr_gate": test_mshr_gate();
      "pf_drops": test_pf_drops();
      "demand_fill_one_entry": test_demand_fill_one_entry();
      "random": test_random(seed);
      "update_beside_fill": test_update_beside_fill();
      "update_beside_fill_rows": test_update_beside_fill_rows();
      "update_beside_dropped_fill": test_update_beside_dropped_fill();
      "same_row_read_write": test_same_row_read_write();
      "update_queue_full": test_update_queue_full();
      "held_back_prefetch": test_held_back_prefetch();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    cycles(10);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1, "test failed");
    end
  end

endmodule
