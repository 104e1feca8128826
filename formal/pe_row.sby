# =============================================================================
# pe_row.sby
# Engine transitions checked by row class
# =============================================================================

# Each task takes the first event of its class with a symbolic row at its
# key. The record leaves five cycles after the event is taken, so depth 12
# checks every take from the enable at step 4 to step 6. The _known tasks
# add the own entry write of a kept new event that saves under t_hold,
# which holds only because the load rule refuses every such row. The row
# is assumed only to pass the load rule. The _cover tasks show that each
# class reaches a checked record of a valid row, of an invalid one and of a
# valid row that is undefined for its event, and the timeout class a stale
# timeout. The checks read the trace record, so the engine is read with
# RW_TRACE.
[tasks]
req
snp
rsp
evict
timeout
peerlost
req_known
snp_known
evict_known
req_cover
snp_cover
rsp_cover
evict_cover
timeout_cover
peerlost_cover

[options]
req: mode bmc
snp: mode bmc
rsp: mode bmc
evict: mode bmc
timeout: mode bmc
peerlost: mode bmc
req_known: mode bmc
snp_known: mode bmc
evict_known: mode bmc
req_cover: mode cover
snp_cover: mode cover
rsp_cover: mode cover
evict_cover: mode cover
timeout_cover: mode cover
peerlost_cover: mode cover
depth 12
req: timeout 1900
snp: timeout 1600
rsp: timeout 1100
evict: timeout 2100
timeout: timeout 1100
peerlost: timeout 900
req_known: timeout 1300
snp_known: timeout 1000
evict_known: timeout 2400
req_cover: timeout 300
snp_cover: timeout 300
rsp_cover: timeout 300
evict_cover: timeout 300
timeout_cover: timeout 300
peerlost_cover: timeout 300

[engines]
smtbmc yices

[script]
req: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_REQ --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
snp: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_SNP --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
rsp: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_RSP --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
evict: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_EVICT --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
timeout: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_TO --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
peerlost: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_PL --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
req_known: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_REQ -D PE_ROW_KNOWN --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
snp_known: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_SNP -D PE_ROW_KNOWN --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
evict_known: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_EVICT -D PE_ROW_KNOWN --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
req_cover: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_REQ --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
snp_cover: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_SNP --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
rsp_cover: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_RSP --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
evict_cover: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_EVICT --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
timeout_cover: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_TO --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
peerlost_cover: read_slang -D FORMAL -D RW_SMALL -D RW_TRACE -D PE_ROW_PL --top rw_pe rw_cfg_pkg.sv rw_pkg.sv rw_ram_pkg.sv fakeregfile_128x64.sv rw_ram_1r1w_macro.sv rw_ram_1r1w.sv rw_pe_pkg.sv rw_pe_sel.sv rw_pe_lkp.sv rw_pe_msg.sv rw_pe_exe.sv rw_pe_cmt.sv rw_pe_rel.sv rw_pe.sv rw_pe_spec.sv rw_pe_row_prop.sv rw_pe_row_bind.sv rw_fv_reset.sv
prep -top rw_pe

[files]
rtl/pkg/rw_cfg_pkg.sv
rtl/pkg/rw_pkg.sv
rtl/ram/rw_ram_pkg.sv
rtl/ram/macros/fakeregfile_128x64.sv
rtl/ram/rw_ram_1r1w_macro.sv
rtl/ram/rw_ram_1r1w.sv
rtl/pe/rw_pe_pkg.sv
rtl/pe/rw_pe_sel.sv
rtl/pe/rw_pe_lkp.sv
rtl/pe/rw_pe_msg.sv
rtl/pe/rw_pe_exe.sv
rtl/pe/rw_pe_cmt.sv
rtl/pe/rw_pe_rel.sv
rtl/pe/rw_pe.sv
formal/rw_pe_spec.sv
formal/rw_pe_row_prop.sv
formal/rw_pe_row_bind.sv
formal/rw_fv_reset.sv
