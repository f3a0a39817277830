// Simulation model of the ASAP7 fakeregfile macros (1R1W with a bit write mask) for gate-level runs
module gl_regfile_model #(
    parameter int ROWS = 128,
    parameter int WIDTH = 64,
    localparam int ADDR_WIDTH = $clog2(ROWS)
) (
    input logic rclk,
    input logic ren_in,
    input logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [ADDR_WIDTH-1:0] waddr_in,
    input logic [WIDTH-1:0] wdata_in,
    input logic [WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem_r[ROWS];
  int unsigned collisions_r;

  // The macro does not define a read of the row written at the same edge. Icarus returns X in the
  // written bits and Verilator, which has no X, returns random bits there.
  function automatic logic [WIDTH-1:0] undefined_word();
    logic [WIDTH-1:0] word;
`ifdef VERILATOR
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word[bit_index+:32] = $urandom();
    end
`else
    word = 'x;
`endif
    return word;
  endfunction

  // Write port
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int row = 0; row < ROWS; row++) begin
        mem_r[row] <= 'x;
      end
    end else if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read port
  // Both clocks come from one net in gl_ram_1r1w, so a write at this edge is seen here. Inputs are
  // sampled with no hold margin, which holds for a netlist without a clock tree.
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in && wen_in === 1'b1 && waddr_in == raddr_in && wmask_in != '0) begin
      rdata_out <= (mem_r[raddr_in] & ~wmask_in) | (undefined_word() & wmask_in);
      collisions_r <= collisions_r + 1;
    end else if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end
  end

  final begin
    if (collisions_r != 0) begin
      $display("%m: %0d reads of a row written at the same edge returned undefined bits",
               collisions_r);
    end
  end

endmodule
