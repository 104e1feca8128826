// =============================================================================
// rw_ram_1r1w.sv
// One-read one-write RAM wrapper
// =============================================================================

module rw_ram_1r1w #(
  parameter int DEPTH = 128,
  parameter int WIDTH = 64
) (
  input  logic                     i_clk,
  input  logic                     i_re,
  input  logic [$clog2(DEPTH)-1:0] i_raddr,
  output logic [WIDTH-1:0]         o_rdata,
  input  logic                     i_we,
  input  logic [$clog2(DEPTH)-1:0] i_waddr,
  input  logic [WIDTH-1:0]         i_wdata
);

endmodule
