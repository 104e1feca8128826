// =============================================================================
// rw_ram_1r1w.sv
// One-read one-write RAM wrapper
// =============================================================================

module rw_ram_1r1w
  import rw_ram_pkg::*;
#(
    parameter int        DEPTH = 128,
    parameter int        WIDTH = 64,
    parameter rw_store_e STORE
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam rw_mac_e MACRO = pick_1r1w(DEPTH, WIDTH, STORE);

  // ---------------------------------------------------------------------------
  // Flop array
  // ---------------------------------------------------------------------------

  if (MACRO == MAC_FLOP) begin : g_flop

    logic [WIDTH-1:0] mem     [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    // A read of the word being written returns the old word, as the macro does
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

    // ---------------------------------------------------------------------------
    // Macro tiles
    // ---------------------------------------------------------------------------

  end else begin : g_macro

    localparam int MAC_DEPTH = mac_depth(MACRO);
    localparam int MAC_WIDTH = mac_width(MACRO);
    localparam int MAC_ADDR_W = $clog2(MAC_DEPTH);
    localparam int ROWS = tile_rows(DEPTH, MACRO);
    localparam int COLS = tile_cols(WIDTH, MACRO);
    localparam int PAD_W = COLS * MAC_WIDTH;

    logic [MAC_ADDR_W-1:0] mac_raddr;
    logic [MAC_ADDR_W-1:0] mac_waddr;
    logic [      ROWS-1:0] rrow_sel;
    logic [      ROWS-1:0] wrow_sel;
    logic [      ROWS-1:0] rrow_sel_r;
    logic [     PAD_W-1:0] wdata;
    logic [     PAD_W-1:0] row_rdata  [ROWS];
    // The pad bits of the last column are written as zero and never read back
    /* verilator lint_off UNUSEDSIGNAL */
    logic [     PAD_W-1:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata = PAD_W'(i_wdata);

    // Address split
    if (ROWS == 1) begin : g_one_row
      assign mac_raddr = MAC_ADDR_W'(i_raddr);
      assign mac_waddr = MAC_ADDR_W'(i_waddr);
      assign rrow_sel  = 1'b1;
      assign wrow_sel  = 1'b1;
    end else begin : g_rows
      assign mac_raddr = i_raddr[MAC_ADDR_W-1:0];
      assign mac_waddr = i_waddr[MAC_ADDR_W-1:0];
      for (genvar r = 0; r < ROWS; r++) begin : g_sel
        assign rrow_sel[r] = (i_raddr[ADDR_W-1:MAC_ADDR_W] == (ADDR_W - MAC_ADDR_W)'(r));
        assign wrow_sel[r] = (i_waddr[ADDR_W-1:MAC_ADDR_W] == (ADDR_W - MAC_ADDR_W)'(r));
      end
    end

    // Tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        rw_ram_1r1w_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .i_clk  (i_clk),
            .i_re   (i_re & rrow_sel[r]),
            .i_raddr(mac_raddr),
            .o_rdata(row_rdata[r][c*MAC_WIDTH+:MAC_WIDTH]),
            .i_we   (i_we & wrow_sel[r]),
            .i_waddr(mac_waddr),
            .i_wdata(wdata[c*MAC_WIDTH+:MAC_WIDTH])
        );
      end
    end

    // Read row select
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rrow_sel_r <= rrow_sel;
      end
    end

    always_comb begin
      rdata = '0;
      for (int r = 0; r < ROWS; r++) begin
        rdata |= row_rdata[r] & {PAD_W{rrow_sel_r[r]}};
      end
    end

    assign o_rdata = rdata[WIDTH-1:0];

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  if (DEPTH < 2) begin : g_bad_depth
    $error("rw_ram_1r1w: DEPTH must be at least 2");
  end

  // The enables come from control flops that hold random values until the
  // first clock edge of reset, so the range checks start after reset. They
  // are kept at every depth, where a power of two makes them always hold.
  a_raddr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_re || (int'(i_raddr) < DEPTH))
  else $error("rw_ram_1r1w: read address %0d out of range", i_raddr);

  a_waddr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_we || (int'(i_waddr) < DEPTH))
  else $error("rw_ram_1r1w: write address %0d out of range", i_waddr);

endmodule
