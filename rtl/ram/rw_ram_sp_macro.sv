// =============================================================================
// rw_ram_sp_macro.sv
// One single-port macro tile of a chosen kind
// =============================================================================

module rw_ram_sp_macro
  import rw_ram_pkg::*;
#(
    parameter  rw_mac_e MACRO      = MAC_SP_64X256,
    localparam int      MAC_DEPTH  = mac_depth(MACRO),
    localparam int      MAC_WIDTH  = mac_width(MACRO),
    localparam int      MAC_ADDR_W = $clog2(MAC_DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_ce,
    input  logic                  i_we,
    input  logic [MAC_ADDR_W-1:0] i_addr,
    input  logic [ MAC_WIDTH-1:0] i_wdata,
    output logic [ MAC_WIDTH-1:0] o_rdata
);

  case (MACRO)
    MAC_SP_256X256: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    MAC_SP_64X256: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    MAC_SP_2048X39: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    MAC_SP_128X64: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    MAC_SP_256X32: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    MAC_SP_256X34: begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    MAC_SP_64X21: begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    MAC_SP_64X25: begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    MAC_SP_64X28: begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    default:
    begin : g_none
      $error("rw_ram_sp_macro: kind %0d is not a single-port macro", MACRO);
    end
  endcase

endmodule
