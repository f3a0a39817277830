// The address table predicts a load's address at decode from the last committed address of its
// PC, the stride and the number of older instances still in flight. Two lookups per cycle read
// four banks of register-file macros, and a confident entry's predicted address looks up the
// value table. Committed loads train the entries through the update queue of gl_at_update.
module gl_at
  import gl_pkg::*;
  import gl_at_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_vp_enable,

    // Decode lookups
    input logic [DEC_LOADS-1:0] i_dec_valid,
    input vaddr_t i_dec_pc[DEC_LOADS],
    input mem_size_e i_dec_size[DEC_LOADS],
    input logic [DEC_LOADS-1:0] i_dec_signed,
    input logic [DEC_TAG_WIDTH-1:0] i_dec_tag[DEC_LOADS],
    input logic i_flush_valid,

    // Stores from decode to dispatch
    input logic i_dec_st_valid,
    input logic [DEC_TAG_WIDTH-1:0] i_dec_st_tag,
    input logic i_disp_st_valid,
    input logic [DEC_TAG_WIDTH-1:0] i_disp_st_dec_tag,

    // Lookup information at dispatch
    input logic [DEC_LOADS-1:0] i_disp_valid,
    input logic [DEC_TAG_WIDTH-1:0] i_disp_dec_tag[DEC_LOADS],
    output at_lookup_info_t o_disp_info[DEC_LOADS],

    // Older instances in the LDQ
    input logic [LDQ_DEPTH-1:0] i_ldq_key_valid,
    input pc_key_t i_ldq_key[LDQ_DEPTH],
    input logic [LDQ_DEPTH-1:0] i_ldq_key_hold,

    // Training at commit
    input at_train_t i_train[TRAIN_LANES],

    // Value table lookup in P2
    output logic [DEC_LOADS-1:0] o_vt_lookup_valid,
    output vaddr_t o_vt_lookup_va[DEC_LOADS],
    input logic [DEC_LOADS-1:0] i_vt_lookup_hit,
    input xlen_t i_vt_lookup_data[DEC_LOADS],

    // Store-set gate in P2
    input logic [DEC_LOADS-1:0] i_mdp_block,

    // Stores and atomics in flight
    input logic [STQ_DEPTH-1:0] i_stq_addr_valid,
    input logic [STQ_DEPTH-1:0] i_stq_addr_pending,
    input page_dw_t i_stq_dw[STQ_DEPTH],
    input logic [STQ_DEPTH-1:0] i_stq_atomic,

    // Store and atomic VT writes
    input logic [VT_WRITERS-1:0] i_vt_write_valid,
    input page_dw_t i_vt_write_dw[VT_WRITERS],

    // Prefetch candidates in P2
    output logic [DEC_LOADS-1:0] o_pf_cand_valid,
    output vaddr_t o_pf_cand_va[DEC_LOADS],

    // Prediction to the core
    output logic [DEC_LOADS-1:0] o_pred_valid,
    output logic [DEC_TAG_WIDTH-1:0] o_pred_tag[DEC_LOADS],
    output xlen_t o_pred_value[DEC_LOADS]
);

  localparam int BYTE_BITS = 8;
  localparam int PF_OFFSET_WIDTH = STRIDE_WIDTH + PF_DIST_WIDTH;

  // Address tree rows, count bits first
  localparam int STRIDE_ROW = COUNT_WIDTH;
  localparam int LAST_ROW = COUNT_WIDTH + 1;
  localparam int SUM_ROWS = LAST_ROW + 1;

  // Low sum and guard bits
  localparam int LOW_WIDTH = STRIDE_WIDTH + COUNT_WIDTH;
  localparam int GUARD_WIDTH = 2;
  localparam int LOW_SUM_WIDTH = LOW_WIDTH + GUARD_WIDTH;
  localparam int HIGH_WIDTH = VA_WIDTH - LOW_WIDTH;
  localparam logic [GUARD_WIDTH-1:0] GUARD_UP = 2'b01;
  localparam logic [GUARD_WIDTH-1:0] GUARD_DOWN = 2'b11;

  typedef logic [DEC_TAG_WIDTH-1:0] dec_tag_t;
  typedef logic [PF_OFFSET_WIDTH-1:0] pf_offset_t;
  typedef logic [LOW_SUM_WIDTH-1:0] low_sum_t;
  typedef logic [HIGH_WIDTH-1:0] high_t;

  // P0
  at_index_t p0_index[DEC_LOADS];
  at_tag_t p0_tag[DEC_LOADS];
  pc_key_t p0_key[DEC_LOADS];
  logic [DEC_LOADS-1:0] p0_bank_free;
  logic [DEC_LOADS-1:0] p0_granted;
  logic [AT_BANKS-1:0] lookup_banks;
  at_count_t p0_count[DEC_LOADS];
  logic [DEC_LOADS-1:0] p0_hold;
  logic [DEC_LOADS-1:0] p0_row_written;
  wtb_slot_t p0_written_slot[DEC_LOADS];

  // P1
  logic [DEC_LOADS-1:0] p1_valid_r;
  logic [DEC_LOADS-1:0] p1_granted_r;
  logic [DEC_LOADS-1:0] p1_bypass_r;
  wtb_slot_t p1_bypass_slot_r[DEC_LOADS];
  at_index_t p1_index_r[DEC_LOADS];
  at_tag_t p1_tag_r[DEC_LOADS];
  at_count_t p1_count_r[DEC_LOADS];
  logic [DEC_LOADS-1:0] p1_hold_r;
  mem_size_e p1_size_r[DEC_LOADS];
  logic [DEC_LOADS-1:0] p1_signed_r;
  dec_tag_t p1_dec_tag_r[DEC_LOADS];
  at_entry_t p1_entry[DEC_LOADS];
  logic [DEC_LOADS-1:0] p1_entry_valid;
  logic [DEC_LOADS-1:0] p1_confident;
  vaddr_t p1_pred_va[DEC_LOADS];
  pf_offset_t p1_pf_offset[DEC_LOADS];

  // P2
  logic [DEC_LOADS-1:0] p2_valid_r;
  logic [DEC_LOADS-1:0] p2_confident_r;
  logic [DEC_LOADS-1:0] p2_stride_zero_r;
  logic [DEC_LOADS-1:0] p2_hold_r;
  logic [DEC_LOADS-1:0] p2_store_dep_r;
  vaddr_t p2_pred_va_r[DEC_LOADS];
  pf_offset_t p2_pf_offset_r[DEC_LOADS];
  mem_size_e p2_size_r[DEC_LOADS];
  logic [DEC_LOADS-1:0] p2_signed_r;
  dec_tag_t p2_dec_tag_r[DEC_LOADS];
  logic [DEC_LOADS-1:0] p2_vt_hit;
  logic [DEC_LOADS-1:0] p2_usable;
  logic [DEC_LOADS-1:0] p2_store_match;
  logic p2_atomic_in_flight;
  logic p2_store_unaddressed;
  logic [DEC_LOADS-1:0] p2_use;
  low_sum_t pf_low_sum[DEC_LOADS];

  // Prediction flops
  logic [DEC_LOADS-1:0] pred_valid_r;
  dec_tag_t pred_tag_r[DEC_LOADS];
  byte_mask_t pred_byte_select_r[DEC_LOADS][DW_BYTES];
  byte_mask_t pred_sign_select_r[DEC_LOADS];
  byte_mask_t pred_fill_r[DEC_LOADS];
  byte_mask_t byte_select_nxt[DEC_LOADS][DW_BYTES];
  byte_mask_t sign_select_nxt[DEC_LOADS];
  byte_mask_t fill_nxt[DEC_LOADS];

  // Store window, by decode tag
  logic [WINDOW_DEPTH-1:0] store_window_r;

  // Load window, by decode tag
  logic [WINDOW_DEPTH-1:0] window_valid_r;
  pc_key_t window_key_r[WINDOW_DEPTH];
  logic [WINDOW_DEPTH-1:0] window_info_valid_r;
  at_lookup_info_t window_info_r[WINDOW_DEPTH];

  // Banks
  logic [AT_BANKS-1:0] bank_re;
  at_row_t bank_raddr[AT_BANKS];
  at_entry_t bank_rdata[AT_BANKS];
  logic [AT_BANKS-1:0] update_re;
  at_row_t update_raddr[AT_BANKS];
  logic [AT_BANKS-1:0] update_we;
  at_row_t update_waddr[AT_BANKS];
  at_entry_t update_wdata[AT_BANKS];
  wtb_slot_t update_wslot[AT_BANKS];
  at_entry_t wtb_entry[WTB_DEPTH];
  logic [AT_BANKS-1:0] bank_we;
  at_row_t bank_waddr[AT_BANKS];
  at_entry_t bank_wdata[AT_BANKS];
  logic [AT_BANKS-1:0] bank_swept_r;
  logic [AT_BANKS-1:0] bank_rvalid;

  // Reset sweep
  logic sweep_r;
  at_row_t sweep_row_r;

  // Update keys for the count
  logic [UPDATE_QUEUE_DEPTH-1:0] update_key_valid;
  pc_key_t update_key[UPDATE_QUEUE_DEPTH];
  logic [UPDATE_QUEUE_DEPTH-1:0] update_key_hold;

  // Carry-save tree depth
  function automatic int csa_rows(input int rows, input int levels);
    int remaining;
    remaining = rows;
    for (int level = 0; level < levels; level++) begin
      remaining = 2 * (remaining / 3) + remaining % 3;
    end
    return remaining;
  endfunction

  function automatic int csa_levels(input int rows);
    int levels;
    levels = 0;
    while (csa_rows(
        rows, levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int CSA_LEVELS = csa_levels(SUM_ROWS);

  // The tree sums only the low LOW_WIDTH bits of the last address, because the stride products
  // fit in that many signed bits. Its guard bits then move the upper bits by -1, 0 or +1, so no
  // carry runs through them.
  function automatic vaddr_t add_upper(input high_t base_high, input low_sum_t low_sum);
    high_t high;
    high = base_high;
    case (low_sum[LOW_SUM_WIDTH-1:LOW_WIDTH])
      GUARD_UP: high = high + 1'b1;
      GUARD_DOWN: high = high - 1'b1;
      default: ;
    endcase
    return {high, low_sum[LOW_WIDTH-1:0]};
  endfunction

  // Last + stride x (count + 1)
  function automatic vaddr_t predict(input vaddr_t last, input stride_t stride,
                                     input at_count_t count);
    low_sum_t rows[CSA_LEVELS+1][SUM_ROWS];
    low_sum_t stride_ext;
    stride_ext = LOW_SUM_WIDTH'(signed'(stride));
    rows = '{default: '0};
    for (int bit_index = 0; bit_index < COUNT_WIDTH; bit_index++) begin
      rows[0][bit_index] = count[bit_index] ? (stride_ext << bit_index) : '0;
    end
    rows[0][STRIDE_ROW] = stride_ext;
    rows[0][LAST_ROW]   = LOW_SUM_WIDTH'(last[LOW_WIDTH-1:0]);
    for (int level = 0; level < CSA_LEVELS; level++) begin
      for (int g = 0; g < SUM_ROWS / 3; g++) begin
        if (3 * g + 2 < csa_rows(SUM_ROWS, level)) begin
          low_sum_t a;
          low_sum_t b;
          low_sum_t c;
          a = rows[level][3*g];
          b = rows[level][3*g+1];
          c = rows[level][3*g+2];
          rows[level+1][2*g] = a ^ b ^ c;
          rows[level+1][2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
        end
      end
      for (int r = 0; r < SUM_ROWS; r++) begin
        if ((r >= 3 * (csa_rows(SUM_ROWS, level) / 3)) && (r < csa_rows(SUM_ROWS, level))) begin
          rows[level+1][r-csa_rows(SUM_ROWS, level)/3] = rows[level][r];
        end
      end
    end
    return add_upper(last[VA_WIDTH-1:LOW_WIDTH], rows[CSA_LEVELS][0] + rows[CSA_LEVELS][1]);
  endfunction

  // P0 hash
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      p0_index[lane] = at_index(i_dec_pc[lane]);
      p0_tag[lane]   = at_tag(i_dec_pc[lane]);
      p0_key[lane]   = pc_key(p0_index[lane], p0_tag[lane]);
    end
  end

  // Bank arbitration, lane 0 first
  always_comb begin
    lookup_banks = '0;
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      p0_bank_free[lane] = !lookup_banks[index_bank(p0_index[lane])];
      if (i_dec_valid[lane]) begin
        lookup_banks[index_bank(p0_index[lane])] = 1'b1;
      end
    end
  end

  // Update reads take their banks first
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      p0_granted[lane] = i_dec_valid[lane] && p0_bank_free[lane] &&
          !update_re[index_bank(p0_index[lane])];
    end
  end

  always_comb begin
    for (int bank = 0; bank < AT_BANKS; bank++) begin
      bank_re[bank] = update_re[bank];
      bank_raddr[bank] = update_raddr[bank];
      for (int lane = DEC_LOADS - 1; lane >= 0; lane--) begin
        if (p0_granted[lane] && (index_bank(p0_index[lane]) == at_bank_t'(bank))) begin
          bank_re[bank] = 1'b1;
          bank_raddr[bank] = index_row(p0_index[lane]);
        end
      end
    end
  end

  // A lookup whose row the update writes at its read edge gets undefined data from the macro. P1
  // takes the written entry from the buffer slot that the write names instead, which needs no
  // index compare.
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      at_bank_t bank;
      bank = index_bank(p0_index[lane]);
      p0_row_written[lane] = update_we[bank] && (update_waddr[bank] == index_row(p0_index[lane]));
      p0_written_slot[lane] = update_wslot[bank];
    end
  end

  // Banks
  for (genvar bank = 0; bank < AT_BANKS; bank++) begin : g_bank
    gl_ram_1r1w #(
        .DEPTH(AT_ROWS),
        .WIDTH(AT_ENTRY_WIDTH)
    ) u_ram (
        .i_clk(i_clk),
        .i_re(bank_re[bank]),
        .i_raddr(bank_raddr[bank]),
        .o_rdata(bank_rdata[bank]),
        .i_we(bank_we[bank]),
        .i_waddr(bank_waddr[bank]),
        .i_wdata(bank_wdata[bank]),
        .i_wmask('1)
    );
  end

  // After reset every bank writes an invalid entry into one row a cycle, because the valid bits
  // sit in the macros. Reads count as invalid until the sweep ends. The sweep drops update writes,
  // because a loop that commits every cycle would otherwise hold it off.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= 1'b1;
      sweep_row_r <= '0;
    end else if (sweep_r) begin
      sweep_row_r <= sweep_row_r + 1'b1;
      if (sweep_row_r == at_row_t'(AT_ROWS - 1)) begin
        sweep_r <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < AT_BANKS; bank++) begin
      bank_we[bank] = update_we[bank] || sweep_r;
      bank_waddr[bank] = sweep_r ? sweep_row_r : update_waddr[bank];
      bank_wdata[bank] = sweep_r ? '0 : update_wdata[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < AT_BANKS; bank++) begin
      if (bank_re[bank]) begin
        bank_swept_r[bank] <= !sweep_r;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < AT_BANKS; bank++) begin
      bank_rvalid[bank] = bank_swept_r[bank] && bank_rdata[bank].valid;
    end
  end

  // In-flight count and training
  gl_at_count u_count (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_lookup_valid(i_dec_valid),
      .i_lookup_key(p0_key),
      .i_ldq_valid(i_ldq_key_valid),
      .i_ldq_key(i_ldq_key),
      .i_ldq_hold(i_ldq_key_hold),
      .i_window_valid(window_valid_r),
      .i_window_key(window_key_r),
      .i_update_valid(update_key_valid),
      .i_update_key(update_key),
      .i_update_hold(update_key_hold),
      .o_count(p0_count),
      .o_hold(p0_hold)
  );

  gl_at_update u_update (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_train(i_train),
      .i_lookup_banks(lookup_banks),
      .o_read_en(update_re),
      .o_read_row(update_raddr),
      .i_read_data(bank_rdata),
      .i_read_valid(bank_rvalid),
      .o_write_en(update_we),
      .o_write_row(update_waddr),
      .o_write_data(update_wdata),
      .o_write_slot(update_wslot),
      .o_wtb_entry(wtb_entry),
      .o_key_valid(update_key_valid),
      .o_key(update_key),
      .o_key_hold(update_key_hold)
  );

  // P0 to P1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= '0;
    end else begin
      p1_valid_r <= i_dec_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_granted_r <= p0_granted;
    p1_bypass_r <= p0_row_written;
    p1_bypass_slot_r <= p0_written_slot;
    p1_hold_r <= p0_hold;
    p1_signed_r <= i_dec_signed;
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      p1_index_r[lane] <= p0_index[lane];
      p1_tag_r[lane] <= p0_tag[lane];
      p1_count_r[lane] <= p0_count[lane];
      p1_size_r[lane] <= i_dec_size[lane];
      p1_dec_tag_r[lane] <= i_dec_tag[lane];
    end
  end

  // P1 entry and predicted address
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      at_bank_t bank;
      bank = index_bank(p1_index_r[lane]);
      p1_entry[lane] = p1_bypass_r[lane] ? wtb_entry[p1_bypass_slot_r[lane]] : bank_rdata[bank];
      p1_entry_valid[lane] = bank_swept_r[bank] && p1_entry[lane].valid;
    end
  end

  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      p1_confident[lane] = p1_valid_r[lane] && p1_granted_r[lane] && p1_entry_valid[lane] &&
          (p1_entry[lane].tag == p1_tag_r[lane]) && (p1_entry[lane].conf == CONF_MAX);
      p1_pred_va[lane] = predict(p1_entry[lane].last, p1_entry[lane].stride, p1_count_r[lane]);
      p1_pf_offset[lane] = pf_offset_t'(signed'(PF_OFFSET_WIDTH'(signed'(p1_entry[lane].stride))) *
                                        signed'(PF_OFFSET_WIDTH'(p1_entry[lane].distance)));
    end
  end

  // P1 to P2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= '0;
    end else begin
      p2_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_confident_r <= p1_confident;
    p2_hold_r <= p1_hold_r;
    p2_signed_r <= p1_signed_r;
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      p2_store_dep_r[lane] <= p1_entry[lane].store_dep;
      p2_stride_zero_r[lane] <= p1_entry[lane].stride == '0;
      p2_pred_va_r[lane] <= p1_pred_va[lane];
      p2_pf_offset_r[lane] <= p1_pf_offset[lane];
      p2_size_r[lane] <= p1_size_r[lane];
      p2_dec_tag_r[lane] <= p1_dec_tag_r[lane];
    end
  end

  // P2 stores to the predicted doubleword
  // We match the doubleword within the page, because the STQ holds physical addresses and these
  // bits are the same in the virtual one. The VT writes of the cycle are matched too, because the
  // store buffer writes a store into the VT a cycle after it leaves the STQ.
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      page_dw_t page_dw;
      page_dw = p2_pred_va_r[lane][PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH];
      p2_store_match[lane] = 1'b0;
      for (int entry = 0; entry < STQ_DEPTH; entry++) begin
        if (i_stq_addr_valid[entry] && (i_stq_dw[entry] == page_dw)) begin
          p2_store_match[lane] = 1'b1;
        end
      end
      for (int writer = 0; writer < VT_WRITERS; writer++) begin
        if (i_vt_write_valid[writer] && (i_vt_write_dw[writer] == page_dw)) begin
          p2_store_match[lane] = 1'b1;
        end
      end
    end
  end

  assign p2_atomic_in_flight  = |i_stq_atomic;
  assign p2_store_unaddressed = (store_window_r != '0) || (i_stq_addr_pending != '0);

  // P2 value table and use rule
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      o_vt_lookup_valid[lane] = p2_valid_r[lane] && p2_confident_r[lane];
      o_vt_lookup_va[lane] = p2_pred_va_r[lane];
      p2_vt_hit[lane] = o_vt_lookup_valid[lane] && i_vt_lookup_hit[lane];
      p2_usable[lane] = p2_vt_hit[lane] && i_vp_enable && !i_mdp_block[lane] &&
          !p2_hold_r[lane] && !crosses_dw(p2_size_r[lane], p2_pred_va_r[lane][DW_OFFSET_WIDTH-1:0]);
      p2_use[lane] = p2_usable[lane] && !p2_store_match[lane] && !p2_atomic_in_flight &&
          !(p2_store_dep_r[lane] && p2_store_unaddressed);

      // Prefetch candidate, registered in gl_vpf
      pf_low_sum[lane] = LOW_SUM_WIDTH'(p2_pred_va_r[lane][LOW_WIDTH-1:0]) +
          LOW_SUM_WIDTH'(signed'(p2_pf_offset_r[lane]));
      o_pf_cand_valid[lane] = p2_valid_r[lane] && p2_confident_r[lane];
      o_pf_cand_va[lane] = add_upper(p2_pred_va_r[lane][VA_WIDTH-1:LOW_WIDTH], pf_low_sum[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pred_valid_r <= '0;
    end else begin
      pred_valid_r <= p2_use;
    end
  end

  // Byte selects for D+3
  // We decode the offset, size and sign into one-hot selects here, so that in D+3 every result byte
  // is one AND-OR over the macro's bytes and the sign bit is picked beside them.
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      logic [DW_OFFSET_WIDTH-1:0] offset;
      byte_mask_t kept;
      logic extend;
      offset = p2_pred_va_r[lane][DW_OFFSET_WIDTH-1:0];
      kept   = size_mask(p2_size_r[lane], '0);
      extend = p2_signed_r[lane] && (p2_size_r[lane] != SIZE_D);
      for (int result = 0; result < DW_BYTES; result++) begin
        for (int source = 0; source < DW_BYTES; source++) begin
          byte_select_nxt[lane][result][source] = kept[result] && (source == result + int'(offset));
        end
      end
      sign_select_nxt[lane] = extend ?
          size_mask(p2_size_r[lane], offset) & ~(size_mask(p2_size_r[lane], offset) >> 1) : '0;
      fill_nxt[lane] = extend ? ~kept : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      pred_tag_r[lane] <= p2_dec_tag_r[lane];
      pred_byte_select_r[lane] <= byte_select_nxt[lane];
      pred_sign_select_r[lane] <= sign_select_nxt[lane];
      pred_fill_r[lane] <= fill_nxt[lane];
    end
  end

  assign o_pred_valid = pred_valid_r;
  assign o_pred_tag   = pred_tag_r;

  // D+3 byte select and sign
  // This is a late output, valid about 0.7 ns into the cycle at WC, and the SDC gives it its own
  // output delay.
  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      logic sign;
      sign = 1'b0;
      for (int source = 0; source < DW_BYTES; source++) begin
        sign |= pred_sign_select_r[lane][source] &&
            i_vt_lookup_data[lane][source*BYTE_BITS+BYTE_BITS-1];
      end
      for (int result = 0; result < DW_BYTES; result++) begin
        logic [BYTE_BITS-1:0] value_byte;
        value_byte = {BYTE_BITS{pred_fill_r[lane][result] && sign}};
        for (int source = 0; source < DW_BYTES; source++) begin
          value_byte |= {BYTE_BITS{pred_byte_select_r[lane][result][source]}} &
              i_vt_lookup_data[lane][source*BYTE_BITS+:BYTE_BITS];
        end
        o_pred_value[lane][result*BYTE_BITS+:BYTE_BITS] = value_byte;
      end
    end
  end

  // Load window
  // A lookup in the cycle of a flush is not entered, because it is on the flushed path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_valid_r <= '0;
    end else if (i_flush_valid) begin
      window_valid_r <= '0;
    end else begin
      for (int lane = 0; lane < DEC_LOADS; lane++) begin
        if (i_disp_valid[lane]) begin
          window_valid_r[i_disp_dec_tag[lane]] <= 1'b0;
        end
      end
      for (int lane = 0; lane < DEC_LOADS; lane++) begin
        if (i_dec_valid[lane]) begin
          window_valid_r[i_dec_tag[lane]] <= 1'b1;
        end
      end
    end
  end

  // Store window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_window_r <= '0;
    end else if (i_flush_valid) begin
      store_window_r <= '0;
    end else begin
      if (i_disp_st_valid) begin
        store_window_r[i_disp_st_dec_tag] <= 1'b0;
      end
      if (i_dec_st_valid) begin
        store_window_r[i_dec_st_tag] <= 1'b1;
      end
    end
  end

  // What P2 learned, by decode tag
  // A new lookup of the tag clears the slot's valid bit, which wins over a P2 write of the cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_info_valid_r <= '0;
    end else begin
      for (int lane = 0; lane < DEC_LOADS; lane++) begin
        if (p2_valid_r[lane]) begin
          window_info_valid_r[p2_dec_tag_r[lane]] <= 1'b1;
        end
      end
      for (int lane = 0; lane < DEC_LOADS; lane++) begin
        if (i_dec_valid[lane]) begin
          window_info_valid_r[i_dec_tag[lane]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      if (p2_valid_r[lane]) begin
        window_info_r[p2_dec_tag_r[lane]] <= '{
            confident: p2_confident_r[lane],
            stride_zero: p2_stride_zero_r[lane],
            vt_hit: p2_vt_hit[lane],
            pred_check: addr_check(p2_pred_va_r[lane])
        };
      end
      if (i_dec_valid[lane]) begin
        window_key_r[i_dec_tag[lane]] <= p0_key[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      o_disp_info[lane] = (window_valid_r[i_disp_dec_tag[lane]] &&
                           window_info_valid_r[i_disp_dec_tag[lane]]) ?
          window_info_r[i_disp_dec_tag[lane]] : '0;
    end
  end

`ifndef SYNTHESIS
  // Simulation report
  longint stat_lookups;
  longint stat_lost_lane;
  longint stat_lost_update;
  longint stat_bypassed;
  longint stat_confident;
  longint stat_vt_hits;
  longint stat_predictions;
  longint stat_store_withheld;
  longint stat_atomic_withheld;
  longint stat_unaddressed_withheld;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_lookups <= 0;
      stat_lost_lane <= 0;
      stat_lost_update <= 0;
      stat_bypassed <= 0;
      stat_confident <= 0;
      stat_vt_hits <= 0;
      stat_predictions <= 0;
      stat_store_withheld <= 0;
      stat_atomic_withheld <= 0;
      stat_unaddressed_withheld <= 0;
    end else begin
      stat_lookups <= stat_lookups + longint'($countones(i_dec_valid));
      stat_lost_lane <= stat_lost_lane + longint'($countones(i_dec_valid & ~p0_bank_free));
      stat_lost_update <= stat_lost_update + longint'($countones(
          i_dec_valid & p0_bank_free & ~p0_granted
      ));
      stat_bypassed <= stat_bypassed + longint'($countones(
          p1_valid_r & p1_granted_r & p1_bypass_r
      ));
      stat_confident <= stat_confident + longint'($countones(o_vt_lookup_valid));
      stat_vt_hits <= stat_vt_hits + longint'($countones(p2_vt_hit));
      stat_predictions <= stat_predictions + longint'($countones(p2_use));
      stat_store_withheld <= stat_store_withheld + longint'($countones(p2_usable & p2_store_match));
      stat_atomic_withheld <= stat_atomic_withheld + longint'($countones(
          p2_usable & ~p2_store_match & {DEC_LOADS{p2_atomic_in_flight}}
      ));
      stat_unaddressed_withheld <= stat_unaddressed_withheld + longint'($countones(
          p2_usable & ~p2_store_match & {DEC_LOADS{!p2_atomic_in_flight && p2_store_unaddressed}} &
          p2_store_dep_r
      ));
    end
  end

  final begin
    $display(
        "gl_at: lookups %0d lost to lane 0 %0d lost to updates %0d written entry taken %0d confident %0d vt hits %0d predictions %0d withheld for a store %0d for an atomic %0d for an unaddressed store %0d",
        stat_lookups, stat_lost_lane, stat_lost_update, stat_bypassed, stat_confident, stat_vt_hits,
        stat_predictions, stat_store_withheld, stat_atomic_withheld, stat_unaddressed_withheld);
  end

  logic [WINDOW_DEPTH-1:0] window_lookups;

  always_comb begin
    window_lookups = '0;
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      if (i_dec_valid[lane]) begin
        window_lookups[i_dec_tag[lane]] = 1'b1;
      end
    end
  end

  a_lookup_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (window_lookups & window_valid_r) == '0);
  a_lookup_tags_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &i_dec_valid |-> (i_dec_tag[0] != i_dec_tag[1]));
  a_flush_empties_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_valid |=> window_valid_r == '0);

  for (genvar bank = 0; bank < AT_BANKS; bank++) begin : g_bank_checks
    logic [DEC_LOADS:0] readers;
    always_comb begin
      readers[DEC_LOADS] = update_re[bank];
      for (int lane = 0; lane < DEC_LOADS; lane++) begin
        readers[lane] = p0_granted[lane] && (index_bank(p0_index[lane]) == at_bank_t'(bank));
      end
    end
    a_one_reader :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(readers));

    // U0 does not read an entry that U1 writes, and a read during the sweep counts as invalid
    a_update_read_not_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_re[bank] && bank_we[bank] && (update_raddr[bank] == bank_waddr[bank]) |-> sweep_r);
  end

  // Collided reads and written entries
  logic [AT_BANKS-1:0] read_collided_r;
  at_entry_t update_written_r[AT_BANKS];

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < AT_BANKS; bank++) begin
      read_collided_r[bank] <= bank_re[bank] && bank_we[bank] &&
          (bank_raddr[bank] == bank_waddr[bank]);
      update_written_r[bank] <= update_wdata[bank];
    end
  end

  logic [DEC_LOADS-1:0][DEC_TAG_WIDTH-1:0] dec_tags;

  always_comb begin
    for (int lane = 0; lane < DEC_LOADS; lane++) begin
      dec_tags[lane] = i_dec_tag[lane];
    end
  end

  // Lookups two cycles back
  logic [DEC_LOADS-1:0] lookup_d1_r;
  logic [DEC_LOADS-1:0] lookup_d2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_d1_r <= '0;
      lookup_d2_r <= '0;
    end else begin
      lookup_d1_r <= i_dec_valid;
      lookup_d2_r <= lookup_d1_r;
    end
  end

  a_p2_outputs_from_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_pf_cand_valid | o_vt_lookup_valid) & ~lookup_d2_r) == '0);

  for (genvar lane = 0; lane < DEC_LOADS; lane++) begin : g_lane_checks
    a_pred_three_after_lookup :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pred_valid[lane] |-> $past(
        p0_granted[lane], 3
    ) && (o_pred_tag[lane] == $past(
        dec_tags[lane], 3
    )));
    a_collided_lookup_unused :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p1_granted_r[lane] && read_collided_r[index_bank(
        p1_index_r[lane]
    )] |-> p1_bypass_r[lane] || !bank_swept_r[index_bank(
        p1_index_r[lane]
    )]);
    a_bypass_takes_written_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p1_granted_r[lane] && p1_bypass_r[lane] |-> p1_entry[lane] == update_written_r[index_bank(
        p1_index_r[lane]
    )]);
    a_pred_confident :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pred_valid[lane] |-> $past(
        p2_confident_r[lane] && p2_vt_hit[lane]
    ));
  end
`endif

endmodule
