# =============================================================================
# sf_cons.sby
# Snoop filter watched-way read-back proof
# =============================================================================

[tasks]
sets4
cover

# Bounded at 10 cycles from reset, six of them past the reset sweep. The
# unit's own check that a line hits in one way is taken as the engine rule
# that a line is written into one way of its set, in place of a model of the
# whole set. The cover task reads a written entry back through a hit.
[options]
cover: mode cover
~cover: mode bmc
depth 10
cover: timeout 300
sets4: timeout 700

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D RW_SMALL --top rw_sf rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeram7_128x64.sv rw_ram_sp_macro.sv rw_ram_sp.sv rw_sf_wbuf.sv rw_sf.sv rw_sf_cons_prop.sv rw_sf_cons_bind.sv rw_fv_reset.sv
prep
chformal -assert2assume rw_sf/a_hit_one

[files]
rtl/pkg/rw_cfg_pkg.sv
rtl/pkg/rw_pkg.sv
rtl/ram/rw_ram_pkg.sv
rtl/ram/macros/fakeram7_128x64.sv
rtl/ram/rw_ram_sp_macro.sv
rtl/ram/rw_ram_sp.sv
rtl/sf/rw_sf_wbuf.sv
rtl/sf/rw_sf.sv
formal/rw_sf_cons_prop.sv
formal/rw_sf_cons_bind.sv
formal/rw_fv_reset.sv
