// =============================================================================
// rw_trk_cons_bind.sv
// Tracker free-once and sweep order checks on every bank
// =============================================================================

bind rw_trk_bank rw_trk_cons_prop #(
  .BASE(BASE),
  .CNT0(CNT0),
  .CNT1(CNT1),
  .CNT2(CNT2)
) u_bank_cons_prop (.*);
