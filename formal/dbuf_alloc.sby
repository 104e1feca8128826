# =============================================================================
# dbuf_alloc.sby
# Data buffer slot allocator proof
# =============================================================================

[tasks]
slots6

# Unbounded, by 2-step induction with the invariants of the property module
[options]
mode prove
depth 2
timeout 500

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D RW_SMALL -G BANKS=3 -G N_FREE=4 --top rw_dbuf_alloc rw_cfg_pkg.sv rw_pkg.sv rw_prio_enc.sv rw_dbuf_alloc.sv rw_dbuf_alloc_prop.sv rw_dbuf_alloc_bind.sv rw_fv_reset.sv
prep

[files]
rtl/pkg/rw_cfg_pkg.sv
rtl/pkg/rw_pkg.sv
rtl/trk/rw_prio_enc.sv
rtl/dbuf/rw_dbuf_alloc.sv
formal/rw_dbuf_alloc_prop.sv
formal/rw_dbuf_alloc_bind.sv
formal/rw_fv_reset.sv
