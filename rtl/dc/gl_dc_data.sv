// Data array of the cache in eight banks on VA[5:3], each one 256x64 one-port
// macro per way. The arbiter hands out banks and macros without overlap, so
// each macro here only picks its one user: fill, line engine, a load pipe or
// the drain, in that order.
module gl_dc_data
  import gl_pkg::*;
  import gl_dc_pkg::*;
#(
    parameter int SETS = DC_SETS
) (
    input logic i_clk,

    // Fill beat
    input logic i_fill_write,
    input dc_set_t i_fill_set,
    input dc_way_t i_fill_way,
    input logic i_fill_beat,
    input beat_data_t i_fill_data,

    // Line engine reads
    input half_mask_t i_op_half_grant,
    input dc_set_t i_op_set,
    input dc_way_t i_op_way,

    // Load pipes, all four ways of one bank
    input logic [LD_PIPES-1:0] i_load_grant,
    input dc_ls0_req_t i_load_req[LD_PIPES],

    // Drain
    input logic i_drain_read,
    input logic i_drain_write,
    input dc_set_t i_drain_set,
    input dc_way_t i_drain_way,
    input dc_bank_t i_drain_bank,
    input xlen_t i_drain_wdata,

    // Macro outputs, valid in the cycle after the read
    output xlen_t o_rdata[DC_BANKS][DC_WAYS]
);

  // A build with fewer sets leaves the upper rows of every macro unused
  localparam int ROW_LOW_WIDTH = $clog2(SETS) - COLOUR_WIDTH;

  for (genvar b = 0; b < DC_BANKS; b++) begin : g_bank
    localparam logic BANK_HALF = 1'(b / HALF_BANKS);
    localparam int BEAT_LSB = (b % HALF_BANKS) * XLEN;

    for (genvar w = 0; w < DC_WAYS; w++) begin : g_way
      logic ce;
      logic we;
      dc_set_t addr;
      xlen_t wdata;
      logic load_read;
      dc_set_t load_set;

      // Both pipes on one bank read one set, so pipe 0's address serves both
      always_comb begin
        load_read = 1'b0;
        load_set  = i_load_req[0].set;
        for (int p = LD_PIPES - 1; p >= 0; p--) begin
          if (i_load_grant[p] && i_load_req[p].bank == dc_bank_t'(b)) begin
            load_read = 1'b1;
            load_set  = i_load_req[p].set;
          end
        end
      end

      always_comb begin
        ce = 1'b0;
        we = 1'b0;
        addr = i_drain_set;
        wdata = i_drain_wdata;
        if (i_fill_write && i_fill_beat == BANK_HALF && i_fill_way == dc_way_t'(w)) begin
          ce = 1'b1;
          we = 1'b1;
          addr = i_fill_set;
          wdata = i_fill_data[BEAT_LSB+:XLEN];
        end else if (i_op_half_grant[BANK_HALF] && i_op_way == dc_way_t'(w)) begin
          ce   = 1'b1;
          addr = i_op_set;
        end else if (load_read) begin
          ce   = 1'b1;
          addr = load_set;
        end else if (i_drain_bank == dc_bank_t'(b) && i_drain_way == dc_way_t'(w)) begin
          ce = i_drain_read || i_drain_write;
          we = i_drain_write;
        end
      end

      gl_ram_1p #(
          .DEPTH(DC_SETS),
          .WIDTH(XLEN)
      ) u_ram (
          .i_clk(i_clk),
          .i_ce(ce),
          .i_we(we),
          .i_addr(set_row(addr, ROW_LOW_WIDTH)),
          .i_wdata(wdata),
          .o_rdata(o_rdata[b][w])
      );
    end
  end

endmodule
