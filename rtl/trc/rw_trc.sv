// =============================================================================
// rw_trc.sv
// Transition trace port, verification build only
// =============================================================================

module rw_trc
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_trc_vld,
    input  rw_trc_t i_trc,
    output logic    o_trc_vld,
    output rw_trc_t o_trc
);

  // ---------------------------------------------------------------------------
  // Record register
  // ---------------------------------------------------------------------------

  logic    trc_vld_r;
  rw_trc_t trc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trc_vld_r <= 1'b0;
    end else begin
      trc_vld_r <= i_trc_vld;
    end
  end

  // Payload is qualified by the valid, so it needs no reset
  always_ff @(posedge i_clk) begin
    if (i_trc_vld) begin
      trc_r <= i_trc;
    end
  end

  // Gated by reset so that no record leaves in the first reset cycle
  assign o_trc_vld = trc_vld_r && i_rst_n;
  assign o_trc     = trc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic        seq_seen_r;
  logic [31:0] seq_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_seen_r <= 1'b0;
      seq_next_r <= '0;
    end else if (o_trc_vld) begin
      seq_seen_r <= 1'b1;
      seq_next_r <= o_trc.seq + 1'b1;
    end
  end

  a_no_record_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_trc_vld);

  a_first_seq_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trc_vld && !seq_seen_r |-> o_trc.seq == '0);

  a_seq_step_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trc_vld && seq_seen_r |-> o_trc.seq == seq_next_r);

  a_record_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trc_vld |-> !$isunknown(o_trc));
`endif

endmodule
