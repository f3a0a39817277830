// Two-port RAM wrapper with a bit write mask, one read and one write port. A read returns
// data in the next cycle. A read of the row written at the same edge returns undefined data,
// as the regfile macro does, so the user must not rely on it. A 64 x 64 array maps onto ASAP7
// fakeregfile_64x64 when GL_ASAP7_MACROS is defined.
module gl_ram_1r1w_mask #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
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
  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 64;

  // Only the exact macro shape is mapped. The general 4,096-bit rule of the other wrappers
  // would keep a 64 x 64 array in flops.
  localparam bit USE_MACRO = MACROS && (DEPTH == MACRO_DEPTH) && (WIDTH == MACRO_WIDTH);

  if (MACROS && !USE_MACRO && (DEPTH * WIDTH > 4096)) begin : g_bad_shape
    $error("gl_ram_1r1w_mask: macro mapping needs 64 x 64");
  end
  if (WIDTH % 8 != 0) begin : g_bad_width
    $error("gl_ram_1r1w_mask: WIDTH must be whole bytes");
  end

  if (USE_MACRO) begin : g_macro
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
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;
    logic [WIDTH-1:0] collision_data;

    // A colliding read returns X, or in Verilator, which has no X, a pattern that differs
    // from the old and the new row in every byte
    always_comb begin
`ifdef VERILATOR
      for (int b = 0; b < WIDTH; b += 8) begin
        logic [7:0] old_byte;
        logic [7:0] new_byte;
        old_byte = 8'(mem_r[i_raddr] >> b);
        new_byte = 8'(((i_wdata & i_wmask) | (mem_r[i_raddr] & ~i_wmask)) >> b);
        collision_data[b+:8] = ((old_byte ^ 8'ha5) != new_byte) ? old_byte ^ 8'ha5 :
            old_byte ^ 8'h5a;
      end
`else
      collision_data = 'x;
`endif
    end

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= (i_wdata & i_wmask) | (mem_r[i_waddr] & ~i_wmask);
      end
      if (i_re) begin
        rdata_r <= (i_we && (i_waddr == i_raddr)) ? collision_data : mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
