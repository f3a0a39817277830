// Cache-local types and helpers of gl_dc
package gl_dc_pkg;
  import gl_pkg::*;

  // A fill beat or a line read covers one half of the banks
  localparam int DC_HALVES = L2_BEATS;
  localparam int HALF_BANKS = DC_BANKS / DC_HALVES;
  localparam int HALF_WIDTH = $clog2(DC_HALVES);

  // Set bits below the colour, equal to PA[11:6]
  localparam int SET_LOW_WIDTH = PAGE_OFFSET_WIDTH - LINE_OFFSET_WIDTH;

  // Tree PLRU: bit 0 picks the pair, bits 1 and 2 pick inside the pair
  localparam int PLRU_WIDTH = DC_WAYS - 1;
  localparam int PLRU_ROOT = 0;
  localparam int PLRU_LOW = 1;
  localparam int PLRU_HIGH = 2;

  typedef logic [DC_WAYS-1:0] way_mask_t;
  typedef logic [PLRU_WIDTH-1:0] plru_t;
  typedef logic [DC_HALVES-1:0] half_mask_t;

  // Line state flops of one set, one bit per way
  typedef struct packed {
    way_mask_t valid;
    way_mask_t excl;
    way_mask_t dirty;
  } set_state_t;

  // One line read by the eviction and snoop engine
  typedef struct packed {
    logic snoop;
    dc_set_t set;
    dc_way_t way;
    logic need_tag;
    half_mask_t need_half;
    logic writeback;
    wbb_id_t wbb_id;
  } line_op_t;

  // A state-flop update of one line
  typedef struct packed {
    logic valid;
    dc_set_t set;
    dc_way_t way;
  } line_ref_t;

  // Each helper takes the whole line address and uses only its own field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dc_set_t line_set(input line_addr_t line, input colour_t colour);
    return {colour, line[SET_LOW_WIDTH-1:0]};
  endfunction

  function automatic dc_tag_t line_tag(input line_addr_t line);
    return line[LINE_ADDR_WIDTH-1:SET_LOW_WIDTH];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Array row of a set in a build with fewer sets than DC_SETS. The colour
  // stays on top of the low_width lowest set bits, and the set bits between
  // them are dropped.
  function automatic dc_set_t set_row(input dc_set_t set, input int low_width);
    return (dc_set_t'(set[DC_SET_WIDTH-1-:COLOUR_WIDTH]) << low_width) |
        (set & ((dc_set_t'(1) << low_width) - dc_set_t'(1)));
  endfunction

  function automatic line_state_e way_state(input set_state_t state, input dc_way_t way);
    if (!state.valid[way]) begin
      return LINE_I;
    end else if (!state.excl[way]) begin
      return LINE_S;
    end else if (!state.dirty[way]) begin
      return LINE_E;
    end
    return LINE_M;
  endfunction

  function automatic dc_way_t way_encode(input way_mask_t mask);
    dc_way_t way;
    way = '0;
    for (int w = 0; w < DC_WAYS; w++) begin
      if (mask[w]) begin
        way = dc_way_t'(w);
      end
    end
    return way;
  endfunction

  function automatic dc_way_t way_first(input way_mask_t mask);
    dc_way_t way;
    way = '0;
    for (int w = DC_WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        way = dc_way_t'(w);
      end
    end
    return way;
  endfunction

  // Point the tree away from the way just used
  function automatic plru_t plru_touch(input plru_t plru, input dc_way_t way);
    plru_t next;
    next = plru;
    next[PLRU_ROOT] = !way[1];
    if (way[1]) begin
      next[PLRU_HIGH] = !way[0];
    end else begin
      next[PLRU_LOW] = !way[0];
    end
    return next;
  endfunction

  // Follow the tree, turning aside where a subtree has no allowed way
  function automatic dc_way_t plru_pick(input plru_t plru, input way_mask_t allowed);
    logic low_ok;
    logic high_ok;
    logic go_high;
    logic pick;
    low_ok  = allowed[0] || allowed[1];
    high_ok = allowed[2] || allowed[3];
    go_high = plru[PLRU_ROOT] ? high_ok : !low_ok;
    if (go_high) begin
      pick = plru[PLRU_HIGH] ? allowed[3] || !allowed[2] : !allowed[2];
    end else begin
      pick = plru[PLRU_LOW] ? allowed[1] || !allowed[0] : !allowed[0];
    end
    return {go_high, pick};
  endfunction

endpackage
