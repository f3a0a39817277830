// Store-to-load forwarding for one load pipe. LS1 keeps the older stores
// whose page offset and bytes overlap the load, LS2 compares the rest of the
// physical address and picks, for every byte, the youngest older store that
// writes it, and LS3 reads the picked stores' data. Whether a picked store
// still lacks its data is decided in LS3, so data written up to the end of LS2
// is used, and data that comes later is announced by a wake after LS3.
module gl_stq_fwd
  import gl_pkg::*;
  import gl_stq_pkg::*;
#(
    parameter int ENTRIES = STQ_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entries
    input stq_ptr_t i_head,
    input stq_vec_t i_entry_ready,
    input stq_vec_t i_entry_wrap,
    input page_dw_t i_entry_page_dw[STQ_DEPTH],
    input dc_tag_t i_entry_tag[STQ_DEPTH],
    input byte_mask_t i_entry_mask[STQ_DEPTH],
    input xlen_t i_entry_data[STQ_DEPTH],
    input stq_vec_t i_data_valid,

    // LS1
    input logic i_ls1_valid,
    input logic [PAGE_OFFSET_WIDTH-1:0] i_ls1_offset,
    input mem_size_e i_ls1_size,
    input stq_ptr_t i_ls1_stq_ptr,

    // LS2
    input logic i_ls2_valid,
    input dc_tag_t i_ls2_tag,

    // LS3
    output stq_fwd_t o_ls3_fwd
);

  localparam int BYTE_BITS = 8;
  localparam stq_vec_t HELD_MASK = stq_vec_t'({ENTRIES{1'b1}});

  // LS1 candidates
  byte_mask_t ls1_mask;
  stq_vec_t   ls1_older;
  stq_vec_t   ls1_cand;
  stq_vec_t   ls1_low;

  always_comb begin
    ls1_mask  = size_mask(i_ls1_size, i_ls1_offset[DW_OFFSET_WIDTH-1:0]);
    ls1_older = stq_range(i_head, i_ls1_stq_ptr);
    ls1_low   = ~stq_at_or_above(i_ls1_stq_ptr.idx);
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      ls1_cand[entry] = i_ls1_valid && HELD_MASK[entry] && i_entry_ready[entry] && ls1_older[entry] &&
          (i_entry_page_dw[entry] == i_ls1_offset[PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH]) &&
          ((i_entry_mask[entry] & ls1_mask) != '0);
    end
  end

  // LS1 to LS2
  stq_vec_t   cand_r;
  stq_vec_t   low_r;
  byte_mask_t load_mask_r;
  stq_ptr_t   boundary_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r <= '0;
    end else begin
      cand_r <= ls1_cand;
    end
  end

  always_ff @(posedge i_clk) begin
    low_r <= ls1_low;
    load_mask_r <= ls1_mask;
    boundary_r <= i_ls1_stq_ptr;
  end

  // LS2 address match
  stq_vec_t ls2_match;

  always_comb begin
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      ls2_match[entry] = i_ls2_valid && cand_r[entry] && (i_entry_tag[entry] == i_ls2_tag);
    end
  end

  // Youngest older writer of every byte. Slots below the boundary are the
  // younger part of the age range when it wraps, so they are searched first.
  stq_vec_t ls2_writers[DW_BYTES];
  stq_vec_t ls2_pick[DW_BYTES];
  byte_mask_t ls2_fwd_mask;

  always_comb begin
    for (int b = 0; b < DW_BYTES; b++) begin
      for (int entry = 0; entry < STQ_DEPTH; entry++) begin
        ls2_writers[b][entry] = ls2_match[entry] && load_mask_r[b] && i_entry_mask[entry][b];
      end
      if ((ls2_writers[b] & low_r) != '0) begin
        ls2_pick[b] = stq_highest(ls2_writers[b] & low_r);
      end else begin
        ls2_pick[b] = stq_highest(ls2_writers[b]);
      end
      ls2_fwd_mask[b] = (ls2_writers[b] != '0);
    end
  end

  // LS2 to LS3
  stq_vec_t sel_r[DW_BYTES];
  byte_mask_t fwd_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_mask_r <= '0;
    end else begin
      fwd_mask_r <= ls2_fwd_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    sel_r <= ls2_pick;
  end

  // LS3 data read
  stq_vec_t data_column[XLEN];
  xlen_t ls3_data;

  always_comb begin
    for (int bit_pos = 0; bit_pos < XLEN; bit_pos++) begin
      for (int entry = 0; entry < STQ_DEPTH; entry++) begin
        data_column[bit_pos][entry] = i_entry_data[entry][bit_pos];
      end
    end
    for (int bit_pos = 0; bit_pos < XLEN; bit_pos++) begin
      ls3_data[bit_pos] = |(sel_r[bit_pos/BYTE_BITS] & data_column[bit_pos]);
    end
  end

  // LS3 data pending
  stq_vec_t picked_any;
  stq_vec_t pending_slots;

  always_comb begin
    picked_any = '0;
    for (int b = 0; b < DW_BYTES; b++) begin
      picked_any = picked_any | sel_r[b];
    end
    pending_slots = picked_any & ~i_data_valid;
  end

  always_comb begin
    o_ls3_fwd.mask = fwd_mask_r;
    o_ls3_fwd.data = ls3_data;
    o_ls3_fwd.data_pending = (pending_slots != '0);
    o_ls3_fwd.pending_idx = stq_encode(stq_lowest(pending_slots));
    o_ls3_fwd.any_from_stq = (fwd_mask_r != '0);
  end

`ifndef SYNTHESIS
  // No store at or after the load's boundary is ever picked
  stq_vec_t ls2_picked_any;
  stq_vec_t ls2_not_older;

  always_comb begin
    ls2_picked_any = '0;
    for (int b = 0; b < DW_BYTES; b++) begin
      ls2_picked_any = ls2_picked_any | ls2_pick[b];
    end
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      ls2_not_older[entry] = !stq_older({i_entry_wrap[entry], STQ_IDX_WIDTH'(entry)}, boundary_r);
    end
  end

  // Every byte comes from exactly one writer, the nearest one below the
  // load's boundary counted back around the ring, which is the youngest older store
  localparam int DISTANCE_WIDTH = STQ_IDX_WIDTH + 1;

  logic [DISTANCE_WIDTH-1:0] back_distance[STQ_DEPTH];
  logic [DW_BYTES-1:0] pick_youngest;

  always_comb begin
    for (int entry = 0; entry < STQ_DEPTH; entry++) begin
      if (STQ_IDX_WIDTH'(entry) < boundary_r.idx) begin
        back_distance[entry] = DISTANCE_WIDTH'(boundary_r.idx) - DISTANCE_WIDTH'(entry);
      end else begin
        back_distance[entry] = DISTANCE_WIDTH'(boundary_r.idx) + DISTANCE_WIDTH'(ENTRIES) -
            DISTANCE_WIDTH'(entry);
      end
    end
    for (int b = 0; b < DW_BYTES; b++) begin
      logic [DISTANCE_WIDTH-1:0] picked;
      picked = '0;
      for (int entry = 0; entry < STQ_DEPTH; entry++) begin
        picked |= ls2_pick[b][entry] ? back_distance[entry] : '0;
      end
      pick_youngest[b] = ((ls2_pick[b] & (ls2_pick[b] - 1'b1)) == '0) &&
          ((ls2_pick[b] & ~ls2_writers[b]) == '0) && ((ls2_pick[b] != '0) == (ls2_writers[b] != '0));
      for (int entry = 0; entry < STQ_DEPTH; entry++) begin
        pick_youngest[b] &= !(ls2_writers[b][entry] && (back_distance[entry] < picked));
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      f_pick_youngest : assert (pick_youngest == '1);
      f_no_younger_forward : assert ((ls2_picked_any & ls2_not_older) == '0);
    end
  end
`else
  a_no_younger_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ls2_picked_any & ls2_not_older) == '0);
  a_pick_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_youngest == '1);
`endif
`endif

endmodule
