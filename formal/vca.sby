# =============================================================================
# vca.sby
# VC arbiter bounded proof
# =============================================================================

[tasks]
small

# Bounded at 16 cycles from reset. The deepest calibration bug fails at
# step 14.
[options]
mode bmc
depth 16
timeout 800

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D RW_SMALL --top rw_vca rw_cfg_pkg.sv rw_pkg.sv rw_port_fifo.sv rw_head_fifo.sv rw_vca.sv rw_vca_prop.sv rw_vca_bind.sv rw_fv_reset.sv
prep
delete -port rw_vca/o_pk_msg
memory_map
splitcells
splitnets
opt_clean -purge

[files]
rtl/pkg/rw_cfg_pkg.sv
rtl/pkg/rw_pkg.sv
rtl/fab/rw_port_fifo.sv
rtl/fab/rw_head_fifo.sv
rtl/lnk/rw_vca.sv
formal/rw_vca_prop.sv
formal/rw_vca_bind.sv
formal/rw_fv_reset.sv
