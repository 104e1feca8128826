# =============================================================================
# port_credit.sby
# Port credit proofs
# =============================================================================

[tasks]
depth4
depth4_free2
depth8_free2

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
depth4: read_slang -D FORMAL -D RW_SMALL -G DEPTH=4 -G FREE_W=1 --top rw_port_credit rw_port_credit.sv rw_port_credit_prop.sv rw_port_credit_bind.sv rw_fv_reset.sv
depth4_free2: read_slang -D FORMAL -D RW_SMALL -G DEPTH=4 -G FREE_W=2 --top rw_port_credit rw_port_credit.sv rw_port_credit_prop.sv rw_port_credit_bind.sv rw_fv_reset.sv
depth8_free2: read_slang -D FORMAL -D RW_SMALL -G DEPTH=8 -G FREE_W=2 --top rw_port_credit rw_port_credit.sv rw_port_credit_prop.sv rw_port_credit_bind.sv rw_fv_reset.sv
prep

[files]
rtl/fab/rw_port_credit.sv
formal/rw_port_credit_prop.sv
formal/rw_port_credit_bind.sv
formal/rw_fv_reset.sv
