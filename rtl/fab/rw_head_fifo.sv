// =============================================================================
// rw_head_fifo.sv
// Flop FIFO whose oldest entry sits in a register
// =============================================================================

module rw_head_fifo #(
  parameter int DEPTH = 4,
  parameter int WIDTH = 64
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

  localparam int ARR = DEPTH - 1;
  localparam int ARR_CNT_W = $clog2(ARR + 1);
  localparam int CNT_W = $clog2(DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Head register
  // ---------------------------------------------------------------------------

  logic                 head_vld_r;
  logic [    WIDTH-1:0] head_r;
  logic [ARR_CNT_W-1:0] arr_count;
  logic                 arr_vld;
  logic                 head_load;
  logic                 arr_pop;
  logic                 arr_push;
  logic [    WIDTH-1:0] arr_head;

  // The head is refilled from the array, or from the input when the array is
  // empty, whenever it is empty or popped
  assign head_load = !head_vld_r || i_pop;
  assign arr_pop   = head_load && arr_vld;
  assign arr_push  = i_push && !(head_load && !arr_vld);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_vld_r <= 1'b0;
    end else if (head_load) begin
      head_vld_r <= arr_vld || i_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_r <= arr_vld ? arr_head : i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Array
  // ---------------------------------------------------------------------------

  rw_port_fifo #(
    .DEPTH(ARR),
    .WIDTH(WIDTH)
  ) u_array (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (arr_push),
    .i_data (i_data),
    .i_pop  (arr_pop),
    .o_vld  (arr_vld),
    .o_data (arr_head),
    .o_count(arr_count)
  );

  assign o_vld   = head_vld_r;
  assign o_data  = head_r;
  assign o_count = CNT_W'(arr_count) + CNT_W'(head_vld_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    a_depth : assert (DEPTH >= 3);
  end

  a_no_overflow :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (int'(o_count) < DEPTH) || i_pop
  );

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_vld);

  a_array_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(arr_count) <= ARR);

  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arr_vld |-> head_vld_r);
`endif

endmodule
