// Translation types and field positions of gl_agu
package gl_agu_pkg;
  import gl_pkg::*;

  // Effective-address bits above the VA
  localparam int VA_HIGH_WIDTH = XLEN - VA_WIDTH;

  // satp fields
  localparam int SATP_MODE_LSB = 60;
  localparam int SATP_MODE_WIDTH = 4;
  localparam int SATP_ASID_LSB = 44;

  // One VPN level of Sv39 and Sv48
  localparam int VPN_PART_WIDTH = 9;
  localparam int PTE_LEVEL_WIDTH = 2;

  // Leaf levels, up to an Sv48 512 GiB page
  typedef enum logic [PTE_LEVEL_WIDTH-1:0] {
    LEVEL_4K   = 2'd0,
    LEVEL_2M   = 2'd1,
    LEVEL_1G   = 2'd2,
    LEVEL_512G = 2'd3
  } pte_level_e;

  // Leaf PTE bits [7:0]
  localparam int PTE_PERM_WIDTH = 8;
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_G = 5;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;

  typedef logic [VPN_WIDTH-1:0] vpn_t;
  typedef logic [PPN_WIDTH-1:0] ppn_t;
  typedef logic [VA_HIGH_WIDTH-1:0] va_high_t;

  // In-page VPN bits of a level
  function automatic vpn_t page_low_mask(input pte_level_e level);
    case (level)
      LEVEL_4K: return '0;
      LEVEL_2M: return vpn_t'({VPN_PART_WIDTH{1'b1}});
      LEVEL_1G: return vpn_t'({2 * VPN_PART_WIDTH{1'b1}});
      default:  return vpn_t'({3 * VPN_PART_WIDTH{1'b1}});
    endcase
  endfunction

endpackage
