// One-port RAM wrapper
module gl_ram_1p #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 64,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_ce,
    input logic i_we,
    input logic [ADDR_WIDTH-1:0] i_addr,
    input logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

`ifdef GL_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif
  // ASAP7 fakeram_256x64 columns for arrays above MACRO_MIN_BITS
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_MIN_BITS = 4096;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam bit USE_MACRO = MACROS && (DEPTH * WIDTH > MACRO_MIN_BITS);

  if (USE_MACRO) begin : g_macro
    if (DEPTH != MACRO_DEPTH) begin : g_bad_depth
      $error("gl_ram_1p: macro mapping needs DEPTH 256");
    end

    logic [COLUMNS*MACRO_WIDTH-1:0] wdata_padded;
    logic [COLUMNS*MACRO_WIDTH-1:0] rdata_padded;

    assign wdata_padded = {{(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};
    assign o_rdata = rdata_padded[WIDTH-1:0];

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeram_256x64 u_macro (
          .clk(i_clk),
          .ce_in(i_ce),
          .we_in(i_we),
          .addr_in(i_addr),
          .wd_in(wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out(rdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_ce && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
