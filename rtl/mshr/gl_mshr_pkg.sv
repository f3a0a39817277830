// Types shared by the MSHR unit's sub-modules
package gl_mshr_pkg;
  import gl_pkg::*;

  localparam int SECONDARY_WIDTH = $clog2(MSHR_SECONDARY + 1);
  localparam int SET_LINE_BITS = DC_SET_WIDTH - COLOUR_WIDTH;

  // Recent installs, snoop losses and evictions, checked against ownership requests
  localparam int OWN_HISTORY = 16;

  // Cycles a newly filled way is kept out of victim choice
  localparam int FRESH_CYCLES = 16;

  // MSHR named to the store buffer when its ownership request was stale
  localparam mshr_id_t STALE_MSHR_ID = '0;

  // State a write-back buffer hit reports: the line is no longer in the cache
  localparam line_state_e WBB_SNOOP_STATE = LINE_I;

  typedef enum logic [1:0] {
    MSHR_SEND = 2'd0,
    MSHR_WAIT = 2'd1,
    MSHR_FILL = 2'd2,
    MSHR_DONE = 2'd3
  } mshr_phase_e;

  // A new MSHR from the allocator
  typedef struct packed {
    logic valid;
    mshr_id_t id;
    line_addr_t line;
    colour_t colour;
    dc_way_t way;
    l2_req_op_e op;
    logic own;
    logic writeback;
    wbb_id_t wbb_id;
    logic [SECONDARY_WIDTH-1:0] count;
  } mshr_new_t;

  // A new write-back buffer entry, whose tag arrives later with the victim data
  typedef struct packed {
    logic valid;
    wbb_id_t id;
    dc_set_t set;
  } wbb_new_t;

  // The set is the colour above the line's page-offset bits
  function automatic dc_set_t set_of(input logic [SET_LINE_BITS-1:0] line_low,
                                     input colour_t colour);
    return {colour, line_low};
  endfunction

  function automatic dc_tag_t tag_of(input line_addr_t line);
    return DC_TAG_WIDTH'(line >> SET_LINE_BITS);
  endfunction

  // Index of the lowest set bit, which also encodes a one-hot vector
  function automatic mshr_id_t mshr_first(input logic [MSHR_NUM-1:0] vec);
    mshr_id_t index;
    index = '0;
    for (int k = MSHR_NUM - 1; k >= 0; k--) begin
      if (vec[k]) begin
        index = mshr_id_t'(k);
      end
    end
    return index;
  endfunction

  function automatic wbb_id_t wbb_first(input logic [WBB_NUM-1:0] vec);
    wbb_id_t index;
    index = '0;
    for (int k = WBB_NUM - 1; k >= 0; k--) begin
      if (vec[k]) begin
        index = wbb_id_t'(k);
      end
    end
    return index;
  endfunction

  function automatic paddr_t line_base(input line_addr_t line);
    return {line, {LINE_OFFSET_WIDTH{1'b0}}};
  endfunction

endpackage
