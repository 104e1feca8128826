// =============================================================================
// rw_dbuf_rd.sv
// Data buffer line read port, one beat at a time
// =============================================================================

module rw_dbuf_rd
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
  parameter  int N_RAM = 6,
  localparam int RAM_W = $clog2(N_RAM)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Line request, taken with the grant of beat 0
  input  logic     i_vld,
  input  rw_slot_t i_slot,
  input  logic     i_free,
  output logic     o_line_gnt,

  // Beat request to the RAM arbiter
  output logic                 o_ask,
  output rw_slot_t             o_ask_slot,
  output logic                 o_ask_beat,
  input  logic                 i_gnt,
  input  logic     [RAM_W-1:0] i_ram,

  // RAM read data, valid in the cycle after the grant
  input logic [N_RAM-1:0][BEAT_W-1:0] i_ram_rdata,

  // Beats out
  output logic     o_dvld,
  output logic     o_beat,
  output rw_beat_t o_data,

  // Free after the second beat
  output logic     o_free_vld,
  output rw_slot_t o_free_id
);

  // ---------------------------------------------------------------------------
  // Beat 1 pending
  // ---------------------------------------------------------------------------

  // Beat 1 is asked for from the cycle after beat 0 was granted until it is
  // granted itself. A new line waits until then, so the port returns at most
  // one beat a cycle and the beats of a line in order.
  logic     pend_r;
  rw_slot_t pend_slot_r;
  logic     pend_free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= 1'b0;
    end else if (i_gnt) begin
      pend_r <= !pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_gnt && !pend_r) begin
      pend_slot_r <= i_slot;
      pend_free_r <= i_free;
    end
  end

  assign o_ask      = pend_r || i_vld;
  assign o_ask_slot = pend_r ? pend_slot_r : i_slot;
  assign o_ask_beat = pend_r;
  assign o_line_gnt = i_gnt && !pend_r;

  // ---------------------------------------------------------------------------
  // Return and free
  // ---------------------------------------------------------------------------

  logic             dvld_r;
  logic             beat_r;
  logic [N_RAM-1:0] ram_hot_r;
  logic             free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dvld_r <= 1'b0;
      free_r <= 1'b0;
    end else begin
      dvld_r <= i_gnt;
      free_r <= i_gnt && pend_r && pend_free_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_gnt) begin
      beat_r <= pend_r;
    end
  end

  // The RAM of the returned beat is kept one-hot and loaded in every cycle,
  // so the read data passes one AND-OR level and no hold multiplexer
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N_RAM; r++) begin
      ram_hot_r[r] <= i_gnt && (i_ram == RAM_W'(r));
    end
  end

  always_comb begin
    o_data = '0;
    for (int r = 0; r < N_RAM; r++) begin
      o_data |= i_ram_rdata[r] & {BEAT_W{ram_hot_r[r]}};
    end
  end

  assign o_dvld     = dvld_r;
  assign o_beat     = beat_r;
  assign o_free_vld = free_r;
  assign o_free_id  = pend_slot_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_gnt_ask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_gnt || o_ask))
  else $error("rw_dbuf_rd: grant without a request");

  // A line request is held until beat 0 is granted
  logic     line_wait_r;
  rw_slot_t line_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_wait_r <= 1'b0;
    end else begin
      line_wait_r <= i_vld && !o_line_gnt;
    end
  end

  always_ff @(posedge i_clk) begin
    line_slot_r <= i_slot;
  end

  a_line_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!line_wait_r || (i_vld && (i_slot == line_slot_r))))
  else $error("rw_dbuf_rd: line request withdrawn before its grant");

endmodule
