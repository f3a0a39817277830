// Value table and value prefetch engine types
package gl_vt_pkg;

  import gl_pkg::*;

  // Not every build uses every constant
  /* verilator lint_off UNUSEDPARAM */

  // Set index inside the page offset, where virtual and physical addresses agree
  localparam int VT_SET_WIDTH = 4;
  localparam int VT_WAY_WIDTH = 2;
  localparam int VT_SET_LSB = DW_OFFSET_WIDTH;
  localparam int VT_TAG_LSB = VT_SET_LSB + VT_SET_WIDTH;
  localparam int VT_HASH_WIDTH = 16;
  localparam int VT_HASH_FOLDS = 3;
  localparam int VT_PA_WIDTH = PA_WIDTH - VT_TAG_LSB;
  localparam int VT_VA_TAG_WIDTH = VA_WIDTH - VT_TAG_LSB;

  // Cache set bits below the colour
  localparam int SET_LOW_WIDTH = PAGE_OFFSET_WIDTH - LINE_OFFSET_WIDTH;

  // Prefetch entries and event counts
  localparam int VPF_ID_WIDTH = $clog2(VPF_OUTSTANDING);
  localparam int VPF_DROP_WIDTH = $clog2(VPF_OUTSTANDING + 1);

  // An LS3 hit and, without a value table, the fill of another prefetch's MSHR
  localparam int VPF_FILL_ENDS = 2;
  localparam int VPF_FILL_WIDTH = $clog2(VPF_FILL_ENDS + 1);

  typedef logic [VT_SET_WIDTH-1:0] vt_set_t;
  typedef logic [VT_WAY_WIDTH-1:0] vt_way_t;
  typedef logic [VT_HASH_WIDTH-1:0] vt_hash_t;
  typedef logic [VT_PA_WIDTH-1:0] vt_pa_t;
  typedef logic [VPF_ID_WIDTH-1:0] vpf_id_t;
  typedef logic [VA_WIDTH-DW_OFFSET_WIDTH-1:0] va_dw_t;

  // Entry flops, without the set index bits and the data
  typedef struct packed {
    vt_hash_t hash;
    vt_pa_t   pa;
    colour_t  colour;
    dc_way_t  way;
  } vt_entry_t;

  // Prefetch entry states
  typedef enum logic [1:0] {
    VPF_IDLE  = 2'd0,
    VPF_READY = 2'd1,
    VPF_PIPE  = 2'd2,
    VPF_FILL  = 2'd3
  } vpf_state_e;

  // Fold VA[47:7] into the virtual tag
  function automatic vt_hash_t vt_hash(input logic [VT_VA_TAG_WIDTH-1:0] tag);
    logic [VT_HASH_FOLDS*VT_HASH_WIDTH-1:0] wide;
    vt_hash_t hash;
    wide = (VT_HASH_FOLDS * VT_HASH_WIDTH)'(tag);
    hash = '0;
    for (int fold = 0; fold < VT_HASH_FOLDS; fold++) begin
      hash = hash ^ wide[fold*VT_HASH_WIDTH+:VT_HASH_WIDTH];
    end
    return hash;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
