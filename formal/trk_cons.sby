# =============================================================================
# trk_cons.sby
# Tracker free-once and sweep order proofs
# =============================================================================

[tasks]
otrk
itrk
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 12
timeout 300

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
otrk: read_slang -D FORMAL -D RW_SMALL -G BASE=0 -G CNT0=4 --top rw_trk_bank rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv rw_ram_sp_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_prio_enc.sv rw_fv_trk_entry.sv rw_trk_bank.sv rw_trk_cons_prop.sv rw_trk_cons_bind.sv rw_fv_reset.sv
cover: read_slang -D FORMAL -D RW_SMALL -G BASE=0 -G CNT0=4 --top rw_trk_bank rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv rw_ram_sp_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_prio_enc.sv rw_fv_trk_entry.sv rw_trk_bank.sv rw_trk_cons_prop.sv rw_trk_cons_bind.sv rw_fv_reset.sv
itrk: read_slang -D FORMAL -D RW_SMALL -G BASE=4 -G CNT0=4 -G CNT1=1 -G CNT2=1 --top rw_trk_bank rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv rw_ram_sp_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_prio_enc.sv rw_fv_trk_entry.sv rw_trk_bank.sv rw_trk_cons_prop.sv rw_trk_cons_bind.sv rw_fv_reset.sv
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
formal/rw_trk_cons_prop.sv
formal/rw_trk_cons_bind.sv
formal/rw_fv_reset.sv
formal/rw_fv_trk_entry.sv
