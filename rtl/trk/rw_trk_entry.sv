// =============================================================================
// rw_trk_entry.sv
// Tracker entry state flops behind one clock gate
// =============================================================================

module rw_trk_entry
  import rw_pkg::*;
(
  input  logic      i_clk,
  input  logic      i_rst_n,
  input  logic      i_en,
  input  logic      i_clear,
  input  rw_state_t i_state,
  input  rw_frel_e  i_frel,
  output logic      o_stamped,
  output rw_state_t o_state,
  output rw_frel_e  o_frel
);

  logic      entry_clk;
  logic      stamped_r;
  rw_state_t state_r;
  rw_frel_e  frel_r;

  rw_cg u_cg (
    .i_clk(i_clk),
    .i_en (i_en),
    .o_clk(entry_clk)
  );

  // The gate opens for every change, so the flops load without a hold
  // multiplexer. A clear loads the idle values, any other opening the write.
  always_ff @(posedge entry_clk) begin
    stamped_r <= !i_clear;
    if (i_clear) begin
      state_r <= ST_IDLE;
      frel_r  <= FREL_NONE;
    end else begin
      state_r <= i_state;
      frel_r  <= i_frel;
    end
  end

  assign o_stamped = stamped_r;
  assign o_state   = state_r;
  assign o_frel    = frel_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_en
  ) || ((o_stamped == !$past(
      i_clear
  )) && (o_state == ($past(
      i_clear
  ) ? ST_IDLE : $past(
      i_state
  ))) && (o_frel == ($past(
      i_clear
  ) ? FREL_NONE : $past(
      i_frel
  )))));

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_en
  ) || ({o_stamped, o_state, o_frel} == $past(
      {o_stamped, o_state, o_frel}
  )));

endmodule
