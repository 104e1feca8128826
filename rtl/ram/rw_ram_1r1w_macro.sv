// =============================================================================
// rw_ram_1r1w_macro.sv
// One register file macro tile of a chosen kind
// =============================================================================

module rw_ram_1r1w_macro
  import rw_ram_pkg::*;
#(
    parameter  rw_mac_e MACRO      = MAC_RF_128X64,
    localparam int      MAC_DEPTH  = mac_depth(MACRO),
    localparam int      MAC_WIDTH  = mac_width(MACRO),
    localparam int      MAC_ADDR_W = $clog2(MAC_DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_re,
    input  logic [MAC_ADDR_W-1:0] i_raddr,
    output logic [ MAC_WIDTH-1:0] o_rdata,
    input  logic                  i_we,
    input  logic [MAC_ADDR_W-1:0] i_waddr,
    input  logic [ MAC_WIDTH-1:0] i_wdata
);

  // Whole words only
  logic [MAC_WIDTH-1:0] wmask;

  assign wmask = '1;

  case (MACRO)
    MAC_RF_128X64: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (wmask),
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata)
      );
    end
    MAC_RF_64X64: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (wmask),
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata)
      );
    end
    MAC_RF_32X46: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (wmask),
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata)
      );
    end
    default:
    begin : g_none
      $error("rw_ram_1r1w_macro: kind %0d is not a register file macro", MACRO);
    end
  endcase

endmodule
