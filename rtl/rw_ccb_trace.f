+define+RW_TRACE
-f rtl/rw_ccb.f
rtl/trc/rw_trc.sv
