// =============================================================================
// rw_ram_sp.sv
// Single-port RAM wrapper
// =============================================================================

module rw_ram_sp
  import rw_ram_pkg::*;
#(
    parameter int        DEPTH = 256,
    parameter int        WIDTH = 32,
    parameter rw_store_e STORE
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam rw_mac_e MACRO = pick_sp(DEPTH, WIDTH, STORE);

  logic rd;

  assign rd = i_en & ~i_we;

  // ---------------------------------------------------------------------------
  // Flop array
  // ---------------------------------------------------------------------------

  if (MACRO == MAC_FLOP) begin : g_flop

    logic [WIDTH-1:0] mem     [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (rd) begin
        rdata_r <= mem[i_addr];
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

    logic [MAC_ADDR_W-1:0] mac_addr;
    logic [      ROWS-1:0] row_sel;
    logic [      ROWS-1:0] row_sel_r;
    logic [     PAD_W-1:0] wdata;
    logic [     PAD_W-1:0] row_rdata [ROWS];
    // The pad bits of the last column are written as zero and never read back
    /* verilator lint_off UNUSEDSIGNAL */
    logic [     PAD_W-1:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata = PAD_W'(i_wdata);

    // Address split
    if (ROWS == 1) begin : g_one_row
      assign mac_addr = MAC_ADDR_W'(i_addr);
      assign row_sel  = 1'b1;
    end else begin : g_rows
      assign mac_addr = i_addr[MAC_ADDR_W-1:0];
      for (genvar r = 0; r < ROWS; r++) begin : g_sel
        assign row_sel[r] = (i_addr[ADDR_W-1:MAC_ADDR_W] == (ADDR_W - MAC_ADDR_W)'(r));
      end
    end

    // Tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        rw_ram_sp_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .i_clk  (i_clk),
            .i_ce   (i_en & row_sel[r]),
            .i_we   (i_we),
            .i_addr (mac_addr),
            .i_wdata(wdata[c*MAC_WIDTH+:MAC_WIDTH]),
            .o_rdata(row_rdata[r][c*MAC_WIDTH+:MAC_WIDTH])
        );
      end
    end

    // Read row select
    always_ff @(posedge i_clk) begin
      if (rd) begin
        row_sel_r <= row_sel;
      end
    end

    always_comb begin
      rdata = '0;
      for (int r = 0; r < ROWS; r++) begin
        rdata |= row_rdata[r] & {PAD_W{row_sel_r[r]}};
      end
    end

    assign o_rdata = rdata[WIDTH-1:0];

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  if (DEPTH < 2) begin : g_bad_depth
    $error("rw_ram_sp: DEPTH must be at least 2");
  end

  // The enable comes from control flops that hold random values until the
  // first clock edge of reset, so the range check starts after reset. It is
  // kept at every depth, where a power of two makes it always hold.
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en || (int'(i_addr) < DEPTH))
  else $error("rw_ram_sp: address %0d out of range", i_addr);

endmodule
