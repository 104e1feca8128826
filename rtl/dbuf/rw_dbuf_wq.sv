// =============================================================================
// rw_dbuf_wq.sv
// Write staging, beat assembly and one pending line
// =============================================================================

module rw_dbuf_wq
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
    parameter string NAME = "wq"
) (
    input logic i_clk,
    input logic i_rst_n,

    // Beats, beat 0 then beat 1 of one slot
    input  logic     i_vld,
    input  rw_slot_t i_slot,
    input  logic     i_beat,
    input  rw_beat_t i_data,
    output logic     o_rdy,

    // Complete line, written when its bank is given
    output logic                  o_line_vld,
    output rw_slot_t              o_line_slot,
    output logic     [LINE_W-1:0] o_line_data,
    output logic                  o_urgent,
    input  logic                  i_go
);

  // ---------------------------------------------------------------------------
  // Beat 0
  // ---------------------------------------------------------------------------

  logic     b0_vld_r;
  rw_slot_t b0_slot_r;
  rw_beat_t b0_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b0_vld_r <= 1'b0;
    end else if (i_vld) begin
      b0_vld_r <= !i_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_vld && !i_beat) begin
      b0_slot_r <= i_slot;
      b0_data_r <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Pending line
  // ---------------------------------------------------------------------------

  logic                  line_vld_r;
  rw_slot_t              line_slot_r;
  logic     [LINE_W-1:0] line_data_r;
  logic                  wait_r;
  logic                  push;

  assign push = i_vld && i_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_vld_r <= 1'b0;
      wait_r     <= 1'b0;
    end else begin
      line_vld_r <= push || (line_vld_r && !i_go);
      wait_r     <= line_vld_r && !i_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      line_slot_r <= i_slot;
      line_data_r <= {i_data, b0_data_r};
    end
  end

  // Beat 1 needs the line register, which a write in this cycle frees
  assign o_rdy       = !(line_vld_r && b0_vld_r) || i_go;
  assign o_line_vld  = line_vld_r;
  assign o_line_slot = line_slot_r;
  assign o_line_data = line_data_r;
  assign o_urgent    = wait_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_b0_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_vld || i_beat || !b0_vld_r))
  else $error("rw_dbuf_wq %s: beat 0 while beat 0 of slot %0d waits", NAME, b0_slot_r);

  a_b1_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_vld || !i_beat || (b0_vld_r && (b0_slot_r == i_slot))))
  else $error("rw_dbuf_wq %s: beat 1 of slot %0d without its beat 0", NAME, i_slot);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!push || !line_vld_r || i_go))
  else $error("rw_dbuf_wq %s: line of slot %0d while the last one waits", NAME, i_slot);

  a_go_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_go || line_vld_r))
  else $error("rw_dbuf_wq %s: write with no line", NAME);

endmodule
