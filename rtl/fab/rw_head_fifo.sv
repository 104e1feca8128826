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
  localparam int PTR_W = (ARR > 1) ? $clog2(ARR) : 1;
  localparam int ARR_CNT_W = $clog2(ARR + 1);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(ARR - 1);

  // ---------------------------------------------------------------------------
  // Head register
  // ---------------------------------------------------------------------------

  logic                 head_vld_r;
  logic [    WIDTH-1:0] head_r;
  logic [ARR_CNT_W-1:0] arr_count_r;
  logic                 arr_vld;
  logic                 head_load;
  logic                 arr_pop;
  logic                 arr_push;
  logic [    WIDTH-1:0] arr_head;

  // The head is refilled from the array, or from the input when the array is
  // empty, whenever it is empty or popped
  assign arr_vld   = (arr_count_r != '0);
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

  logic [    PTR_W-1:0] wr_ptr_r;
  logic [    PTR_W-1:0] rd_ptr_r;
  logic [ARR_CNT_W-1:0] arr_count_nxt;
  logic [    WIDTH-1:0] mem_r         [ARR];

  always_comb begin
    case ({
      arr_push, arr_pop
    })
      2'b10:   arr_count_nxt = arr_count_r + 1'b1;
      2'b01:   arr_count_nxt = arr_count_r - 1'b1;
      default: arr_count_nxt = arr_count_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      arr_count_r <= '0;
    end else begin
      if (arr_push) begin
        wr_ptr_r <= (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
      end
      if (arr_pop) begin
        rd_ptr_r <= (rd_ptr_r == LAST) ? '0 : rd_ptr_r + 1'b1;
      end
      arr_count_r <= arr_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (arr_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  assign arr_head = mem_r[rd_ptr_r];
  assign o_vld    = head_vld_r;
  assign o_data   = head_r;
  assign o_count  = CNT_W'(arr_count_r) + CNT_W'(head_vld_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    a_depth : assert (DEPTH >= 2);
  end

  a_no_overflow :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (int'(o_count) < DEPTH) || i_pop
  );

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_vld);

  a_array_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(arr_count_r) <= ARR);

  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arr_vld |-> head_vld_r);
`endif

endmodule
