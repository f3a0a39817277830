// Flop of the ASAP7 sequential cell file for Verilator, which cannot read the cell file's UDP tables
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) begin
    Q <= D;
  end

endmodule
