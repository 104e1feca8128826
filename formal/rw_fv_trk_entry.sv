// =============================================================================
// rw_fv_trk_entry.sv
// Tracker entry flops as enable flops for the proofs
// =============================================================================

// The bank proofs read this model in place of the gated entry, so that they
// run on one clock. The entry task of the bank proofs shows that the gated
// flops load and hold as this model does.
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

  logic      stamped_r;
  rw_state_t state_r;
  rw_frel_e  frel_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      stamped_r <= !i_clear;
      state_r   <= i_clear ? ST_IDLE : i_state;
      frel_r    <= i_clear ? FREL_NONE : i_frel;
    end
  end

  assign o_stamped = stamped_r;
  assign o_state   = state_r;
  assign o_frel    = frel_r;

endmodule
