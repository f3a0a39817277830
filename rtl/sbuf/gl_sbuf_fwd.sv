// Store-buffer forwarding for one load pipe: the LS2 line match picks the
// doubleword of the matching line, registered into LS3.
module gl_sbuf_fwd
  import gl_pkg::*;
  import gl_sbuf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lines
    input sbuf_vec_t  i_line_valid,
    input line_addr_t i_line_addr [SBUF_LINES],
    input line_mask_t i_line_mask [SBUF_LINES],
    input line_data_t i_line_data [SBUF_LINES],

    // Bytes written to the cache in the previous cycle
    input logic i_recent_valid,
    input sbuf_id_t i_recent_line,
    input dc_bank_t i_recent_dw,
    input byte_mask_t i_recent_mask,

    // LS2
    input logic i_ls2_valid,
    input line_addr_t i_ls2_line,
    input dc_bank_t i_ls2_dw,

    // LS3
    output fwd_t o_ls3_fwd
);

  // Line match
  sbuf_vec_t hit;

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      hit[line] = i_ls2_valid && i_line_valid[line] && (i_line_addr[line] == i_ls2_line);
    end
  end

  // Doubleword select
  byte_mask_t dw_mask[SBUF_LINES];
  xlen_t dw_data[SBUF_LINES];
  sbuf_vec_t mask_column[DW_BYTES];
  sbuf_vec_t data_column[XLEN];
  byte_mask_t ls2_mask;
  xlen_t ls2_data;

  always_comb begin
    for (int line = 0; line < SBUF_LINES; line++) begin
      dw_mask[line] = i_line_mask[line][i_ls2_dw*DW_BYTES+:DW_BYTES];
      dw_data[line] = i_line_data[line][i_ls2_dw*XLEN+:XLEN];
      for (int b = 0; b < DW_BYTES; b++) begin
        mask_column[b][line] = dw_mask[line][b];
      end
      for (int bit_pos = 0; bit_pos < XLEN; bit_pos++) begin
        data_column[bit_pos][line] = dw_data[line][bit_pos];
      end
    end
    for (int b = 0; b < DW_BYTES; b++) begin
      ls2_mask[b] = |(hit & mask_column[b]);
    end
    for (int bit_pos = 0; bit_pos < XLEN; bit_pos++) begin
      ls2_data[bit_pos] = |(hit & data_column[bit_pos]);
    end
    // The bytes drained last cycle still forward: a load whose LS2 is now read
    // its bank before that write landed.
    if (i_recent_valid && hit[i_recent_line] && (i_recent_dw == i_ls2_dw)) begin
      ls2_mask = ls2_mask | i_recent_mask;
    end
  end

  // LS2 to LS3
  byte_mask_t mask_r;
  xlen_t data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else begin
      mask_r <= ls2_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= ls2_data;
  end

  assign o_ls3_fwd.mask = mask_r;
  assign o_ls3_fwd.data = data_r;

`ifndef SYNTHESIS
  a_one_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit));
`endif

endmodule
