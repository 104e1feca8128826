// =============================================================================
// rw_lnk_rx_queue.sv
// Deep receive queue in RAM with empty bypass
// =============================================================================

module rw_lnk_rx_queue #(
  parameter int DEPTH = 128,
  parameter int WIDTH = 80
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_push,
  input  logic [          WIDTH-1:0] i_data,
  input  logic                       i_pop,
  output logic                       o_vld,
  output logic [          WIDTH-1:0] o_data,
  output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam int PRE_Q = 3;
  localparam int PRE_W = $clog2(PRE_Q + 1);

  // ---------------------------------------------------------------------------
  // Prefetch stage
  // ---------------------------------------------------------------------------

  // The head sits in a three-entry flop stage. Three entries cover the read
  // in flight and let the RAM issue a read every cycle from registered state
  // alone, so the engine pop is not on the RAM enable path.
  logic             pre_push;
  logic [WIDTH-1:0] pre_data;
  logic [PRE_W-1:0] pre_count;

  rw_port_fifo #(
    .DEPTH(PRE_Q),
    .WIDTH(WIDTH)
  ) u_prefetch (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (pre_push),
    .i_data (pre_data),
    .i_pop  (i_pop),
    .o_vld  (o_vld),
    .o_data (o_data),
    .o_count(pre_count)
  );

  // ---------------------------------------------------------------------------
  // RAM part
  // ---------------------------------------------------------------------------

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] ram_count_r;
  logic [CNT_W-1:0] ram_count_nxt;
  logic             flight_r;
  logic             bypass;
  logic             ram_we;
  logic             ram_re;
  logic [WIDTH-1:0] ram_rdata;

  // A push goes to the prefetch stage only when nothing older is in the RAM
  // or on its way out of it.
  assign bypass   = (ram_count_r == '0) && !flight_r && (int'(pre_count) < PRE_Q);
  assign ram_we   = i_push && !bypass;
  assign ram_re   = (ram_count_r != '0) && ((int'(pre_count) + int'(flight_r)) < PRE_Q);

  assign pre_push = (i_push && bypass) || flight_r;
  assign pre_data = flight_r ? ram_rdata : i_data;

  rw_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .STORE(rw_ram_pkg::STORE_MACRO)
  ) u_ram (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_re   (ram_re),
    .i_raddr(rd_ptr_r),
    .o_rdata(ram_rdata),
    .i_we   (ram_we),
    .i_waddr(wr_ptr_r),
    .i_wdata(i_data)
  );

  always_comb begin
    ram_count_nxt = ram_count_r;
    case ({
      ram_we, ram_re
    })
      2'b10:   ram_count_nxt = ram_count_r + 1'b1;
      2'b01:   ram_count_nxt = ram_count_r - 1'b1;
      default: ram_count_nxt = ram_count_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      ram_count_r <= '0;
      flight_r    <= 1'b0;
    end else begin
      if (ram_we) begin
        wr_ptr_r <= (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
      end
      if (ram_re) begin
        rd_ptr_r <= (rd_ptr_r == LAST) ? '0 : rd_ptr_r + 1'b1;
      end
      ram_count_r <= ram_count_nxt;
      flight_r    <= ram_re;
    end
  end

  assign o_count = ram_count_r + CNT_W'(flight_r) + CNT_W'(pre_count);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (int'(o_count) < DEPTH) || i_pop
  );

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_vld);

  a_one_prefetch_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && bypass && flight_r));

  a_no_read_of_write :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    ram_re && ram_we |-> (rd_ptr_r != wr_ptr_r)
  );
`endif

endmodule
