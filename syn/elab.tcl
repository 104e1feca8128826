# =============================================================================
# elab.tcl
# Structural checks after elaboration
# =============================================================================

yosys read_slang --top rw_ccb -f rtl/rw_ccb.f -f rtl/ram_models.f
yosys hierarchy -check -top rw_ccb
yosys proc
yosys flatten
yosys opt_clean

# Latches and loops
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_*
yosys check -assert
