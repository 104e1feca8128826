rtl/pkg/rw_cfg_pkg.sv
rtl/pkg/rw_pkg.sv
rtl/ram/rw_ram_sp.sv
rtl/ram/rw_ram_1r1w.sv
rtl/pe/rw_pe.sv
rtl/cfl/rw_cfl.sv
rtl/trk/rw_otrk.sv
rtl/trk/rw_itrk.sv
rtl/sf/rw_sf.sv
rtl/dbuf/rw_dbuf.sv
rtl/fab/rw_fab_if.sv
rtl/lnk/rw_lnk_if.sv
rtl/lnk/rw_vca.sv
rtl/csr/rw_csr.sv
rtl/top/rw_ccb.sv
