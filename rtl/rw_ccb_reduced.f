+define+RW_REDUCED
-f rtl/rw_ccb.f
