# =============================================================================
# dbuf_cons.sby
# Data buffer slot offer completeness proof
# =============================================================================

[tasks]
slots6

# Bounded at 8 cycles from reset, six past it. The ninth step did not
# finish in seven minutes.
[options]
mode bmc
depth 8
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D RW_SMALL -G BANKS=3 -G N_FREE=4 --top rw_dbuf_alloc rw_cfg_pkg.sv rw_pkg.sv rw_prio_enc.sv rw_dbuf_alloc.sv rw_dbuf_cons_prop.sv rw_dbuf_cons_bind.sv rw_fv_reset.sv
prep

[files]
rtl/pkg/rw_cfg_pkg.sv
rtl/pkg/rw_pkg.sv
rtl/trk/rw_prio_enc.sv
rtl/dbuf/rw_dbuf_alloc.sv
formal/rw_dbuf_cons_prop.sv
formal/rw_dbuf_cons_bind.sv
formal/rw_fv_reset.sv
