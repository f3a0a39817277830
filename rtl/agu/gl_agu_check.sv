// LS1 physical address, exception and region of one access
module gl_agu_check
  import gl_pkg::*;
  import gl_agu_pkg::*;
#(
    parameter bit STORE = 1'b0,
    parameter paddr_t PMA_MEM_BASE = 56'h0,
    parameter paddr_t PMA_MEM_MASK = 56'h3f_ffff_ffff,
    parameter paddr_t PMA_IO_BASE = 56'h40_0000_0000,
    parameter paddr_t PMA_IO_MASK = 56'h00_3fff_ffff
) (
    // Access
    input vaddr_t i_va,
    input va_high_t i_va_high,
    input logic i_misaligned,
    input mem_size_e i_size,
    input logic i_atomic,

    // Mode
    input logic i_translate,
    input logic i_sv39,

    // DTLB and fault records
    input logic i_tlb_hit,
    input ppn_t i_tlb_ppn,
    input logic i_tlb_perm_ok,
    input logic i_tlb_mem,
    input logic i_tlb_io,
    input logic i_fault_hit,
    input logic i_fault_access,

    // Result
    output paddr_t o_pa,
    output logic o_tlb_miss,
    output logic o_exc,
    output exc_cause_e o_exc_cause,
    output logic o_io
);

  localparam int SV39_SIGN_BIT = 38;
  localparam int SV48_SIGN_OFFSET = VA_WIDTH - 1 - SV39_SIGN_BIT;
  localparam exc_cause_e CAUSE_MISALIGNED = STORE ? EXC_ST_MISALIGNED : EXC_LD_MISALIGNED;
  localparam exc_cause_e CAUSE_PAGE = STORE ? EXC_ST_PAGE : EXC_LD_PAGE;
  localparam exc_cause_e CAUSE_ACCESS = STORE ? EXC_ST_ACCESS : EXC_LD_ACCESS;

  // An atomic must also be aligned to its own size
  logic misaligned;

  assign misaligned = i_misaligned ||
      (i_atomic && ((i_va[DW_OFFSET_WIDTH-1:0] & ((DW_OFFSET_WIDTH'(1) << i_size) - 1'b1)) != '0));

  // Canonical form
  logic [XLEN-SV39_SIGN_BIT-1:0] sign_bits;
  logic canonical;
  logic high_zero;

  assign sign_bits = {i_va_high, i_va[VA_WIDTH-1:SV39_SIGN_BIT]};
  assign canonical = i_sv39 ? (sign_bits == '0 || sign_bits == '1) :
      (sign_bits[XLEN-SV39_SIGN_BIT-1:SV48_SIGN_OFFSET] == '0 ||
       sign_bits[XLEN-SV39_SIGN_BIT-1:SV48_SIGN_OFFSET] == '1);
  assign high_zero = i_va_high == '0;

  // Physical address and region
  logic direct_mem;
  logic direct_io;
  logic region_mem;
  logic region_io;

  assign o_pa = i_translate ? {i_tlb_ppn, i_va[PAGE_OFFSET_WIDTH-1:0]} : PA_WIDTH'(i_va);
  assign region_mem = i_translate ? i_tlb_mem : direct_mem;
  assign region_io = i_translate ? i_tlb_io : direct_io;

  gl_agu_pma #(
      .MEM_BASE(PMA_MEM_BASE),
      .MEM_MASK(PMA_MEM_MASK),
      .IO_BASE (PMA_IO_BASE),
      .IO_MASK (PMA_IO_MASK)
  ) u_pma (
      .i_pa  (PA_WIDTH'(i_va)),
      .i_care('1),
      .o_mem (direct_mem),
      .o_io  (direct_io)
  );

  // Misaligned, then page fault, then access fault
  always_comb begin
    o_tlb_miss = 1'b0;
    o_exc = 1'b1;
    o_exc_cause = EXC_NONE;
    if (misaligned) begin
      o_exc_cause = CAUSE_MISALIGNED;
    end else if (i_translate && !canonical) begin
      o_exc_cause = CAUSE_PAGE;
    end else if (i_translate && i_tlb_hit && !i_tlb_perm_ok) begin
      o_exc_cause = CAUSE_PAGE;
    end else if (i_translate && !i_tlb_hit && i_fault_hit) begin
      o_exc_cause = i_fault_access ? CAUSE_ACCESS : CAUSE_PAGE;
    end else if (i_translate && !i_tlb_hit) begin
      o_exc = 1'b0;
      o_tlb_miss = 1'b1;
    end else if (!i_translate && !high_zero) begin
      o_exc_cause = CAUSE_ACCESS;
    end else if (!region_mem && !region_io) begin
      o_exc_cause = CAUSE_ACCESS;
    end else begin
      o_exc = 1'b0;
    end
    o_io = !o_exc && !o_tlb_miss && region_io;
  end

`ifndef SYNTHESIS
  always_comb begin
    a_one_outcome : assert (!(o_exc && o_tlb_miss));
    a_miss_translated : assert (!o_tlb_miss || (i_translate && !i_tlb_hit));
  end
`endif

endmodule
