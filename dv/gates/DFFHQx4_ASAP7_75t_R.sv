// ASAP7 rising-edge flop for Verilator

// The unit tests on a netlist use this model of the Liberty function instead of the PDK model,
// a UDP clocked through the delayed signals of $setuphold. With the PDK model the synthesized
// ingest netlist failed its unit tests in Verilator 5.052, and with this one it passed them.
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) begin
    Q <= D;
  end

endmodule
