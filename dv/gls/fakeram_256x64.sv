// Simulation model of the ASAP7 fakeram_256x64 macro for gate-level runs
module fakeram_256x64 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  localparam int ROWS = 256;

  logic [63:0] mem_r[ROWS];

  // Inputs are sampled at the clock edge with no hold margin. This relies on the clock reaching the
  // macro no later than the flops that drive it, which holds for a netlist without a clock tree.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      // Unknown enable or address
      for (int row = 0; row < ROWS; row++) begin
        mem_r[row] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem_r[addr_in];
    end
  end

endmodule
