// =============================================================================
// rw_vca_live_bind.sv
// Bounded response checks on the VC arbiter
// =============================================================================

bind rw_vca rw_vca_live_prop #(
  .CNT_W   (CNT_W),
  .STARVE_W(STARVE_W),
  .SEQ_W   (SEQ_W)
) u_vca_live_prop (
  .*,
  .crd_req_r(g_credit[rw_pkg::VC_REQ].crd_r),
  .crd_snp_r(g_credit[rw_pkg::VC_SNP].crd_r),
  .crd_rsp_r(g_credit[rw_pkg::VC_RSP].crd_r),
  .crd_dat_r(g_credit[rw_pkg::VC_DAT].crd_r)
);
