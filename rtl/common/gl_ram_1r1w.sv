// Register-file wrapper with a bit write mask
module gl_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    parameter bit MACRO_64X64 = 1'b0,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_re,
    input logic [ADDR_WIDTH-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata,
    input logic i_we,
    input logic [ADDR_WIDTH-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata,
    input logic [WIDTH-1:0] i_wmask
);

`ifdef GL_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif
  // ASAP7 fakeregfile_128x64 tiles for arrays above TILE_MIN_BITS, or one fakeregfile_64x64
  localparam int TILE_DEPTH = 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_MIN_BITS = 4096;
  localparam int SMALL_DEPTH = 64;
  localparam int SMALL_WIDTH = 64;
  localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int BYTES = (WIDTH + 7) / 8;
  localparam bit USE_64X64 = MACROS && MACRO_64X64;
  localparam bit USE_TILES = MACROS && !MACRO_64X64 && (DEPTH * WIDTH > TILE_MIN_BITS);

  if (MACRO_64X64 && ((DEPTH != SMALL_DEPTH) || (WIDTH != SMALL_WIDTH))) begin : g_bad_64x64
    $error("gl_ram_1r1w: MACRO_64X64 needs DEPTH 64 and WIDTH 64");
  end
  if (USE_TILES && (DEPTH != TILE_DEPTH)) begin : g_bad_depth
    $error("gl_ram_1r1w: fakeregfile_128x64 tiles need DEPTH 128");
  end

  if (USE_64X64) begin : g_macro_64x64
    fakeregfile_64x64 u_macro (
        .rclk(i_clk),
        .wclk(i_clk),
        .ren_in(i_re),
        .raddr_in(i_raddr),
        .rdata_out(o_rdata),
        .wen_in(i_we),
        .waddr_in(i_waddr),
        .wdata_in(i_wdata),
        .wmask_in(i_wmask)
    );
  end else if (USE_TILES) begin : g_tiles
    logic [COLUMNS*TILE_WIDTH-1:0] wdata_padded;
    logic [COLUMNS*TILE_WIDTH-1:0] wmask_padded;
    logic [COLUMNS*TILE_WIDTH-1:0] rdata_padded;

    assign wdata_padded = {{(COLUMNS * TILE_WIDTH - WIDTH) {1'b0}}, i_wdata};
    assign wmask_padded = {{(COLUMNS * TILE_WIDTH - WIDTH) {1'b0}}, i_wmask};
    assign o_rdata = rdata_padded[WIDTH-1:0];

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk(i_clk),
          .wclk(i_clk),
          .ren_in(i_re),
          .raddr_in(i_raddr),
          .rdata_out(rdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
          .wen_in(i_we),
          .waddr_in(i_waddr),
          .wdata_in(wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in(wmask_padded[column*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;
    logic [WIDTH-1:0] merged;

    assign merged = (i_wdata & i_wmask) | (mem_r[i_waddr] & ~i_wmask);

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= merged;
      end
    end

`ifdef SYNTHESIS
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end
`else
    // A read of the row written at the same edge is undefined, and no user may depend on it. We
    // return X, or in Verilator, which has no X, a pattern that differs from the old and the new
    // row in every byte so that such a dependence fails in tests. A one-bit top byte can only
    // differ from the old bit.
    logic [WIDTH-1:0] collision_data;

`ifdef VERILATOR
    always_comb begin
      logic [BYTES*8-1:0] old_row;
      logic [BYTES*8-1:0] new_row;
      // The pad bits of a short top byte are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      logic [BYTES*8-1:0] pattern;
      /* verilator lint_on UNUSEDSIGNAL */
      old_row = (BYTES * 8)'(mem_r[i_raddr]);
      new_row = (BYTES * 8)'(merged);
      for (int b = 0; b < BYTES; b++) begin
        logic [7:0] keep;
        logic [7:0] first;
        logic [7:0] second;
        keep = (b == BYTES - 1) ? 8'((9'h100 >> (BYTES * 8 - WIDTH)) - 1'b1) : 8'hff;
        first = (old_row[b*8+:8] ^ 8'ha5) & keep;
        second = (old_row[b*8+:8] ^ 8'h5a) & keep;
        pattern[b*8+:8] = (first != (new_row[b*8+:8] & keep)) ? first : second;
      end
      collision_data = pattern[WIDTH-1:0];
    end
`else
    assign collision_data = 'x;
`endif

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= (i_we && (i_waddr == i_raddr)) ? collision_data : mem_r[i_raddr];
      end
    end
`endif

    assign o_rdata = rdata_r;
  end

endmodule
