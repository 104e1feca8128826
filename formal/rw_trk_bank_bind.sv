// =============================================================================
// rw_trk_bank_bind.sv
// Tracker checks on every tracker bank
// =============================================================================

bind rw_trk_bank rw_trk_bank_prop #(
  .BASE(BASE),
  .CNT0(CNT0),
  .CNT1(CNT1),
  .CNT2(CNT2)
) u_bank_prop (.*);
