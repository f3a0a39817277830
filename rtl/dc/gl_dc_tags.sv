// Tag arrays of the cache, three copies of 4 ways x 256 x 44 bits in one-port
// macros. Copies 0 and 1 serve the load pipes, and copy 2 serves snoop and drain
// lookups and the line engine. A last fill beat writes its way in all copies.
module gl_dc_tags
  import gl_pkg::*;
  import gl_dc_pkg::*;
#(
    parameter int SETS = DC_SETS
) (
    input logic i_clk,

    // Last fill beat
    input logic i_tag_write,
    input dc_set_t i_fill_set,
    input dc_way_t i_fill_way,
    input dc_tag_t i_fill_tag,

    // Load pipes, one copy each
    input logic [LD_PIPES-1:0] i_load_grant,
    input dc_ls0_req_t i_load_req[LD_PIPES],

    // Write side: line engine reads one way, lookups read all four
    input logic i_op_tag_grant,
    input dc_set_t i_op_set,
    input dc_way_t i_op_way,
    input logic i_lookup_read,
    input dc_set_t i_lookup_set,

    // Macro outputs, valid in the cycle after the read
    output dc_tag_t o_rdata[TAG_COPIES][DC_WAYS]
);

  // A build with fewer sets leaves the upper rows of every macro unused
  localparam int ROW_LOW_WIDTH = $clog2(SETS) - COLOUR_WIDTH;

  for (genvar c = 0; c < TAG_COPIES; c++) begin : g_copy
    for (genvar w = 0; w < DC_WAYS; w++) begin : g_way
      logic ce;
      logic we;
      dc_set_t addr;

      if (c < LD_PIPES) begin : g_load_copy
        always_comb begin
          ce   = 1'b0;
          we   = 1'b0;
          addr = i_load_req[c].set;
          if (i_tag_write && i_fill_way == dc_way_t'(w)) begin
            ce   = 1'b1;
            we   = 1'b1;
            addr = i_fill_set;
          end else if (i_load_grant[c]) begin
            ce = 1'b1;
          end
        end
      end else begin : g_write_copy
        always_comb begin
          ce   = 1'b0;
          we   = 1'b0;
          addr = i_lookup_set;
          if (i_tag_write && i_fill_way == dc_way_t'(w)) begin
            ce   = 1'b1;
            we   = 1'b1;
            addr = i_fill_set;
          end else if (i_op_tag_grant && i_op_way == dc_way_t'(w)) begin
            ce   = 1'b1;
            addr = i_op_set;
          end else if (i_lookup_read) begin
            ce = 1'b1;
          end
        end
      end

      gl_ram_1p #(
          .DEPTH(DC_SETS),
          .WIDTH(DC_TAG_WIDTH)
      ) u_ram (
          .i_clk(i_clk),
          .i_ce(ce),
          .i_we(we),
          .i_addr(set_row(addr, ROW_LOW_WIDTH)),
          .i_wdata(i_fill_tag),
          .o_rdata(o_rdata[c][w])
      );
    end
  end

endmodule
