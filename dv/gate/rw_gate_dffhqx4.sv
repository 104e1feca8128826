// =============================================================================
// rw_gate_dffhqx4.sv
// Simulation model of the ASAP7 DFFHQx4 flop
// =============================================================================

// The platform model of this cell is built on a UDP table, which Verilator
// cannot read, and the flow's own dff.v covers only the DFFHQN cells
module DFFHQx4_ASAP7_75t_R (
  output logic Q,
  input  logic D,
  input  logic CLK
);

  always_ff @(posedge CLK) begin
    Q <= D;
  end

endmodule
