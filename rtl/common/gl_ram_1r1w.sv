// Two-port RAM wrapper, one read and one write port. A read returns data in
// the next cycle, and a read of the address written in the same cycle returns
// the old data. Arrays over 4,096 bits map onto ASAP7 fakeregfile_128x64 tiles
// when GL_ASAP7_MACROS is defined.
module gl_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_re,
    input logic [ADDR_WIDTH-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata,
    input logic i_we,
    input logic [ADDR_WIDTH-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata
);

`ifdef GL_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam bit USE_MACRO = MACROS && (DEPTH * WIDTH > 4096);

  if (USE_MACRO) begin : g_macro
    if (DEPTH != MACRO_DEPTH) begin : g_bad_depth
      $error("gl_ram_1r1w: macro mapping needs DEPTH 128");
    end

    logic [COLUMNS*MACRO_WIDTH-1:0] wdata_padded;
    logic [COLUMNS*MACRO_WIDTH-1:0] rdata_padded;

    assign wdata_padded = {{(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};
    assign o_rdata = rdata_padded[WIDTH-1:0];

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk(i_clk),
          .wclk(i_clk),
          .ren_in(i_re),
          .raddr_in(i_raddr),
          .rdata_out(rdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wen_in(i_we),
          .waddr_in(i_waddr),
          .wdata_in(wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in({MACRO_WIDTH{1'b1}})
      );
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
