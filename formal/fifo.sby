# =============================================================================
# fifo.sby
# Port and head FIFO proofs
# =============================================================================

[tasks]
port3
port6
head4
head6

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
port3: read_slang -D FORMAL -D RW_SMALL -G DEPTH=3 -G WIDTH=4 --top rw_port_fifo rw_port_fifo.sv rw_fifo_prop.sv rw_port_fifo_bind.sv rw_fv_reset.sv
port6: read_slang -D FORMAL -D RW_SMALL -G DEPTH=6 -G WIDTH=4 --top rw_port_fifo rw_port_fifo.sv rw_fifo_prop.sv rw_port_fifo_bind.sv rw_fv_reset.sv
head4: read_slang -D FORMAL -D RW_SMALL -G DEPTH=4 -G WIDTH=4 --top rw_head_fifo rw_port_fifo.sv rw_head_fifo.sv rw_fifo_prop.sv rw_head_fifo_bind.sv rw_fv_reset.sv
head6: read_slang -D FORMAL -D RW_SMALL -G DEPTH=6 -G WIDTH=4 --top rw_head_fifo rw_port_fifo.sv rw_head_fifo.sv rw_fifo_prop.sv rw_head_fifo_bind.sv rw_fv_reset.sv
prep

[files]
rtl/fab/rw_port_fifo.sv
rtl/fab/rw_head_fifo.sv
formal/rw_fifo_prop.sv
formal/rw_port_fifo_bind.sv
formal/rw_head_fifo_bind.sv
formal/rw_fv_reset.sv
