# =============================================================================
# trk_bank.sby
# Tracker bank proofs
# =============================================================================

# The bank tasks read the entry flops as enable flops, and the entry task
# proves the gated flops against them with the gate cell's latch, in
# multiclock mode

[tasks]
otrk
itrk
entry

[options]
mode prove
entry: multiclock on
timeout 300

[engines]
abc pdr

[script]
otrk: read_slang -D FORMAL -D RW_SMALL -G BASE=0 -G CNT0=4 --top rw_trk_bank rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv rw_ram_sp_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_prio_enc.sv rw_fv_trk_entry.sv rw_trk_bank.sv rw_trk_bank_prop.sv rw_trk_bank_bind.sv rw_fv_reset.sv
itrk: read_slang -D FORMAL -D RW_SMALL -G BASE=4 -G CNT0=4 -G CNT1=1 -G CNT2=1 --top rw_trk_bank rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv rw_ram_sp_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_prio_enc.sv rw_fv_trk_entry.sv rw_trk_bank.sv rw_trk_bank_prop.sv rw_trk_bank_bind.sv rw_fv_reset.sv
entry: read_slang -D FORMAL -D RW_SMALL --top rw_trk_entry rw_cfg_pkg.sv rw_pkg.sv rw_cg.sv rw_fv_icg.sv rw_trk_entry.sv rw_fv_reset.sv rw_fv_entry_reset.sv
prep

[files]
rtl/pkg/rw_cfg_pkg.sv
rtl/pkg/rw_pkg.sv
rtl/ram/rw_ram_pkg.sv
rtl/ram/rw_ram_sp_macro.sv
rtl/ram/macros/fakeregfile_128x64.sv
rtl/ram/macros/fakeregfile_64x64.sv
rtl/ram/macros/fakeregfile_32x46.sv
rtl/ram/rw_ram_1r1w_macro.sv
rtl/ram/rw_ram_1r1w.sv
rtl/trk/rw_prio_enc.sv
rtl/trk/rw_trk_bank.sv
rtl/trk/rw_trk_entry.sv
rtl/ram/rw_cg.sv
formal/rw_trk_bank_prop.sv
formal/rw_trk_bank_bind.sv
formal/rw_fv_reset.sv
formal/rw_fv_trk_entry.sv
formal/rw_fv_icg.sv
formal/rw_fv_entry_reset.sv
