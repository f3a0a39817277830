// PMA region match over the selected physical address bits
module gl_agu_pma
  import gl_pkg::*;
#(
    parameter paddr_t MEM_BASE = 56'h0,
    parameter paddr_t MEM_MASK = 56'h3f_ffff_ffff,
    parameter paddr_t IO_BASE  = 56'h40_0000_0000,
    parameter paddr_t IO_MASK  = 56'h00_3fff_ffff
) (
    input  paddr_t i_pa,
    input  paddr_t i_care,
    output logic   o_mem,
    output logic   o_io
);

  // Masked compare. The DTLB matches a translated address in two parts (PPN bits and in-page VA
  // bits) selected by i_care, and ANDs them after the hit select.
  assign o_mem = ((i_pa ^ MEM_BASE) & ~MEM_MASK & i_care) == '0;
  assign o_io  = ((i_pa ^ IO_BASE) & ~IO_MASK & i_care) == '0;

`ifndef SYNTHESIS
  // Region shape
  if (((MEM_MASK + 1'b1) & MEM_MASK) != '0 || (MEM_BASE & MEM_MASK) != '0) begin : g_mem_shape
    $error("PMA memory region must be a naturally aligned power of two");
  end
  if (((IO_MASK + 1'b1) & IO_MASK) != '0 || (IO_BASE & IO_MASK) != '0) begin : g_io_shape
    $error("PMA I/O region must be a naturally aligned power of two");
  end
  if (MEM_MASK[PAGE_OFFSET_WIDTH-1:0] != '1 || IO_MASK[PAGE_OFFSET_WIDTH-1:0] != '1)
  begin : g_page_size
    $error("PMA regions must be at least one 4 KiB page");
  end
  if ((MEM_BASE & ~(MEM_MASK | IO_MASK)) == (IO_BASE & ~(MEM_MASK | IO_MASK))) begin : g_overlap
    $error("PMA memory and I/O regions overlap");
  end
`endif

endmodule
