// =============================================================================
// rw_dbuf_rd.sv
// Data buffer line read port, two beats per grant
// =============================================================================

module rw_dbuf_rd
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
    parameter  int BANKS  = 3,
    localparam int BANK_W = $clog2(BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request, granted by the bank arbiter in the same cycle
    input  logic     i_vld,
    input  rw_slot_t i_slot,
    input  logic     i_free,
    input  logic     i_gnt,
    output logic     o_ready,

    // Line read from the bank in the cycle after the grant
    input logic [BANKS-1:0][LINE_W-1:0] i_bank_rdata,

    // Beats out
    output logic     o_dvld,
    output logic     o_beat,
    output rw_beat_t o_data,

    // Free after the second beat
    output logic     o_free_vld,
    output rw_slot_t o_free_id
);

  localparam int ROW_W = SLOT_IDX_W - BANK_W;

  // ---------------------------------------------------------------------------
  // Beat 0, straight from the bank
  // ---------------------------------------------------------------------------

  logic                  beat0_r;
  logic     [BANK_W-1:0] bank_r;
  rw_slot_t              slot0_r;
  logic                  free0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat0_r <= 1'b0;
    end else begin
      beat0_r <= i_vld && i_gnt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_vld && i_gnt) begin
      bank_r  <= i_slot[SLOT_IDX_W-1:ROW_W];
      slot0_r <= i_slot;
      free0_r <= i_free;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat 1, staged
  // ---------------------------------------------------------------------------

  logic     beat1_r;
  rw_beat_t beat1_data_r;
  rw_slot_t slot1_r;
  logic     free1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat1_r <= 1'b0;
      free1_r <= 1'b0;
    end else begin
      beat1_r <= beat0_r;
      free1_r <= beat0_r && free0_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat0_r) begin
      beat1_data_r <= i_bank_rdata[bank_r][LINE_W-1:BEAT_W];
      slot1_r      <= slot0_r;
    end
  end

  // A grant in the cycle after another would put its beat 0 on top of the
  // earlier beat 1
  assign o_ready    = !beat0_r;
  assign o_dvld     = beat0_r || beat1_r;
  assign o_beat     = beat1_r;
  assign o_data     = beat1_r ? beat1_data_r : i_bank_rdata[bank_r][BEAT_W-1:0];
  assign o_free_vld = free1_r;
  assign o_free_id  = slot1_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_gnt_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_gnt || (i_vld && o_ready)))
  else $error("rw_dbuf_rd: grant while busy or idle");

  a_beats_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!beat0_r || !beat1_r))
  else $error("rw_dbuf_rd: two beats in one cycle");

endmodule
