rtl/pkg/rw_cfg_pkg.sv
rtl/pkg/rw_pkg.sv
rtl/pkg/rw_csr_pkg.sv
rtl/ram/rw_ram_pkg.sv
rtl/ram/rw_ram_sp_macro.sv
rtl/ram/rw_ram_1r1w_macro.sv
rtl/ram/rw_ram_sp.sv
rtl/ram/rw_ram_1r1w.sv
rtl/ram/rw_cg.sv
rtl/pe/rw_pe_pkg.sv
rtl/pe/rw_pe_sel.sv
rtl/pe/rw_pe_lkp.sv
rtl/pe/rw_pe_msg.sv
rtl/pe/rw_pe_exe.sv
rtl/pe/rw_pe_cmt.sv
rtl/pe/rw_pe_rel.sv
rtl/pe/rw_pe.sv
rtl/cfl/rw_cfl_pkg.sv
rtl/cfl/rw_cfl_list.sv
rtl/cfl/rw_cfl.sv
rtl/trk/rw_prio_enc.sv
rtl/trk/rw_trk_entry.sv
rtl/trk/rw_trk_bank.sv
rtl/trk/rw_otrk.sv
rtl/trk/rw_itrk.sv
rtl/sf/rw_sf_wbuf.sv
rtl/sf/rw_sf.sv
rtl/dbuf/rw_dbuf_alloc.sv
rtl/dbuf/rw_dbuf_rd.sv
rtl/dbuf/rw_dbuf.sv
rtl/fab/rw_port_fifo.sv
rtl/fab/rw_port_credit.sv
rtl/fab/rw_head_fifo.sv
rtl/fab/rw_fab_rx_data.sv
rtl/fab/rw_fab_tx_queue.sv
rtl/fab/rw_fab_tx_chan.sv
rtl/fab/rw_fab_tx_data.sv
rtl/fab/rw_fab_if.sv
rtl/lnk/rw_lnk_rx_queue.sv
rtl/lnk/rw_lnk_rx.sv
rtl/lnk/rw_lnk_tx_data.sv
rtl/lnk/rw_lnk_tx_rel.sv
rtl/lnk/rw_lnk_tx.sv
rtl/lnk/rw_lnk_if.sv
rtl/lnk/rw_vca.sv
rtl/csr/rw_csr.sv
rtl/top/rw_ccb.sv
