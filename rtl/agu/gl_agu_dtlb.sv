// Fully associative data TLB in flops, with one lookup port per address pipe. Every entry
// compares its VPN above its page size with each lookup, and we check permissions and PMA region
// per entry in parallel, so that a port only selects the results of the entry that hits. A walk
// result goes into the lowest invalid entry, else the round-robin victim, and removes every entry
// that covers the same page, so that no lookup hits twice.
module gl_agu_dtlb
  import gl_pkg::*;
  import gl_agu_pkg::*;
#(
    parameter int PORTS = 3,
    parameter bit [PORTS-1:0] PORT_STORE = '0,
    parameter paddr_t PMA_MEM_BASE = 56'h0,
    parameter paddr_t PMA_MEM_MASK = 56'h3f_ffff_ffff,
    parameter paddr_t PMA_IO_BASE = 56'h40_0000_0000,
    parameter paddr_t PMA_IO_MASK = 56'h00_3fff_ffff
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookups
    input vpn_t i_lookup_vpn[PORTS],
    output logic [PORTS-1:0] o_lookup_hit,
    output ppn_t o_lookup_ppn[PORTS],
    output logic [PORTS-1:0] o_lookup_perm_ok,
    output logic [PORTS-1:0] o_lookup_mem,
    output logic [PORTS-1:0] o_lookup_io,

    // Address space and access rights
    input logic [ASID_WIDTH-1:0] i_asid,
    input priv_e i_priv,
    input logic i_sum,
    input logic i_mxr,
    input logic [PORTS-1:0] i_lookup_read,

    // Install a walk result
    input logic i_install_valid,
    input vpn_t i_install_vpn,
    input ppn_t i_install_ppn,
    input pte_level_e i_install_level,
    input logic [PTE_PERM_WIDTH-1:0] i_install_perm,

    // Invalidation
    input logic i_flush_all,
    input logic i_sfence_valid,
    input logic i_sfence_rs1_valid,
    input vpn_t i_sfence_vpn,
    input logic i_sfence_rs2_valid,
    input logic [ASID_WIDTH-1:0] i_sfence_asid
);

  localparam int ENTRIES = DTLB_ENTRIES;
  localparam int INDEX_WIDTH = $clog2(ENTRIES);

  // Entry storage
  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0] valid_nxt;
  vpn_t vpn_r[ENTRIES];
  ppn_t ppn_r[ENTRIES];
  pte_level_e level_r[ENTRIES];
  logic [ASID_WIDTH-1:0] asid_r[ENTRIES];
  logic [ENTRIES-1:0] global_r;
  logic [ENTRIES-1:0] user_r;
  logic [ENTRIES-1:0] read_r;
  logic [ENTRIES-1:0] write_r;
  logic [ENTRIES-1:0] exec_r;
  logic [ENTRIES-1:0] accessed_r;
  logic [ENTRIES-1:0] dirty_r;
  logic [ENTRIES-1:0] pte_valid_r;
  logic [INDEX_WIDTH-1:0] rr_r;

  // Per-entry terms
  vpn_t low_mask[ENTRIES];
  logic [ENTRIES-1:0] asid_ok;
  logic [ENTRIES-1:0] user_ok;
  logic [ENTRIES-1:0] load_ok;
  logic [ENTRIES-1:0] store_ok;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      low_mask[e] = page_low_mask(level_r[e]);
      asid_ok[e]  = global_r[e] || (asid_r[e] == i_asid);
      case (i_priv)
        PRIV_U:  user_ok[e] = user_r[e];
        PRIV_S:  user_ok[e] = !user_r[e] || i_sum;
        default: user_ok[e] = 1'b1;
      endcase
      load_ok[e] = pte_valid_r[e] && accessed_r[e] && user_ok[e] &&
          (read_r[e] || (exec_r[e] && i_mxr));
      store_ok[e] = pte_valid_r[e] && accessed_r[e] && dirty_r[e] && user_ok[e] && write_r[e];
    end
  end

  // Match the PMA regions in two parts, the PPN bits per entry and the in-page VPN bits per port
  // and page size, to keep the physical address off the region path
  localparam int LEVELS = 2 ** PTE_LEVEL_WIDTH;

  logic [ENTRIES-1:0] page_mem;
  logic [ENTRIES-1:0] page_io;
  logic [ LEVELS-1:0] offset_mem[PORTS];
  logic [ LEVELS-1:0] offset_io [PORTS];

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry_pma
    gl_agu_pma #(
        .MEM_BASE(PMA_MEM_BASE),
        .MEM_MASK(PMA_MEM_MASK),
        .IO_BASE (PMA_IO_BASE),
        .IO_MASK (PMA_IO_MASK)
    ) u_pma (
        .i_pa  ({ppn_r[e], {PAGE_OFFSET_WIDTH{1'b0}}}),
        .i_care({~PPN_WIDTH'(low_mask[e]), {PAGE_OFFSET_WIDTH{1'b0}}}),
        .o_mem (page_mem[e]),
        .o_io  (page_io[e])
    );
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port_pma
    for (genvar level = 0; level < LEVELS; level++) begin : g_level
      gl_agu_pma #(
          .MEM_BASE(PMA_MEM_BASE),
          .MEM_MASK(PMA_MEM_MASK),
          .IO_BASE (PMA_IO_BASE),
          .IO_MASK (PMA_IO_MASK)
      ) u_pma (
          .i_pa  ({PPN_WIDTH'(i_lookup_vpn[p]), {PAGE_OFFSET_WIDTH{1'b0}}}),
          .i_care({PPN_WIDTH'(page_low_mask(pte_level_e'(level))), {PAGE_OFFSET_WIDTH{1'b0}}}),
          .o_mem (offset_mem[p][level]),
          .o_io  (offset_io[p][level])
      );
    end
  end

  // Lookup CAM
  logic [ENTRIES-1:0] match[PORTS];

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      ppn_t ppn_sel;
      vpn_t low_sel;
      ppn_sel = '0;
      low_sel = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        match[p][e] = valid_r[e] && asid_ok[e] &&
            (((vpn_r[e] ^ i_lookup_vpn[p]) & ~low_mask[e]) == '0);
        if (match[p][e]) begin
          ppn_sel = ppn_sel | ppn_r[e];
          low_sel = low_sel | low_mask[e];
        end
      end
      o_lookup_hit[p] = |match[p];
      o_lookup_ppn[p] = ppn_sel | PPN_WIDTH'(i_lookup_vpn[p] & low_sel);
      o_lookup_perm_ok[p] = |(match[p] & ((PORT_STORE[p] && !i_lookup_read[p]) ? store_ok : load_ok));
      o_lookup_mem[p] = 1'b0;
      o_lookup_io[p] = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        o_lookup_mem[p] |= match[p][e] && page_mem[e] && offset_mem[p][level_r[e]];
        o_lookup_io[p] |= match[p][e] && page_io[e] && offset_io[p][level_r[e]];
      end
    end
  end

  // Install victim and overlaps
  vpn_t install_mask;
  logic [ENTRIES-1:0] overlap;
  logic [ENTRIES-1:0] lowest_free;
  logic [ENTRIES-1:0] rr_onehot;
  logic [ENTRIES-1:0] victim_onehot;
  logic victim_from_rr;

  assign install_mask   = page_low_mask(i_install_level);
  assign victim_from_rr = valid_r == '1;
  assign victim_onehot  = victim_from_rr ? rr_onehot : lowest_free;

  always_comb begin
    lowest_free = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        lowest_free = '0;
        lowest_free[e] = 1'b1;
      end
    end
    rr_onehot = '0;
    rr_onehot[rr_r] = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      overlap[e] = valid_r[e] && asid_ok[e] &&
          (((vpn_r[e] ^ i_install_vpn) & ~(low_mask[e] | install_mask)) == '0);
    end
  end

  // SFENCE.VMA match
  logic [ENTRIES-1:0] sfence_hit;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic address_hit;
      logic asid_hit;
      address_hit = ((vpn_r[e] ^ i_sfence_vpn) & ~low_mask[e]) == '0;
      asid_hit = !global_r[e] && (asid_r[e] == i_sfence_asid);
      sfence_hit[e] = (!i_sfence_rs1_valid || address_hit) && (!i_sfence_rs2_valid || asid_hit);
    end
  end

  // Valid bits. An entry installed in an invalidation cycle stays invalid, because the
  // invalidation may cover it.
  always_comb begin
    valid_nxt = valid_r;
    if (i_flush_all) begin
      valid_nxt = '0;
    end else if (i_sfence_valid) begin
      valid_nxt = valid_r & ~sfence_hit;
      if (i_install_valid) begin
        valid_nxt = valid_nxt & ~victim_onehot;
      end
    end else if (i_install_valid) begin
      valid_nxt = (valid_r & ~overlap) | victim_onehot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      rr_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      if (i_install_valid && victim_from_rr) begin
        rr_r <= rr_r + 1'b1;
      end
    end
  end

  // Entry contents. A superpage PPN is stored with its in-page bits cleared, because the lookup
  // ORs the VPN bits into them.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_install_valid && victim_onehot[e]) begin
        vpn_r[e] <= i_install_vpn;
        ppn_r[e] <= i_install_ppn & ~PPN_WIDTH'(install_mask);
        level_r[e] <= i_install_level;
        asid_r[e] <= i_asid;
        global_r[e] <= i_install_perm[PTE_G];
        user_r[e] <= i_install_perm[PTE_U];
        read_r[e] <= i_install_perm[PTE_R];
        write_r[e] <= i_install_perm[PTE_W];
        exec_r[e] <= i_install_perm[PTE_X];
        accessed_r[e] <= i_install_perm[PTE_A];
        dirty_r[e] <= i_install_perm[PTE_D];
        pte_valid_r[e] <= i_install_perm[PTE_V];
      end
    end
  end

`ifndef SYNTHESIS
  // Entries that one lookup could both hit
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (valid_r[i] && valid_r[j] && asid_ok[i] && asid_ok[j] &&
            (((vpn_r[i] ^ vpn_r[j]) & ~(low_mask[i] | low_mask[j])) == '0)) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port_assert
    a_hit_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match[p]));
  end

  a_no_duplicate_after_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_install_valid |=> !duplicate);
`endif

endmodule
