# =============================================================================
# sf.sby
# Snoop filter bounded proof
# =============================================================================

[tasks]
sets4

# Bounded at 8 cycles from reset, four of them past the reset sweep. Each
# further step costs minutes. A write merged into a pending write of the
# same set is read through the entry by a lookup in the next cycle, so this
# depth reaches it.
[options]
mode bmc
depth 8
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D RW_SMALL --top rw_sf rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeram7_128x64.sv rw_ram_sp_macro.sv rw_ram_sp.sv rw_sf_wbuf.sv rw_sf.sv rw_sf_prop.sv rw_sf_bind.sv rw_fv_reset.sv
prep

[files]
rtl/pkg/rw_cfg_pkg.sv
rtl/pkg/rw_pkg.sv
rtl/ram/rw_ram_pkg.sv
rtl/ram/macros/fakeram7_128x64.sv
rtl/ram/rw_ram_sp_macro.sv
rtl/ram/rw_ram_sp.sv
rtl/sf/rw_sf_wbuf.sv
rtl/sf/rw_sf.sv
formal/rw_sf_prop.sv
formal/rw_sf_bind.sv
formal/rw_fv_reset.sv
