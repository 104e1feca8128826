# =============================================================================
# config.mk
# OpenROAD flow configuration for ASAP7
# =============================================================================

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# RW_TOP names the synthesized module (rw_ccb, or one unit alone). RW_SIZE
# picks the full or reduced size set, and layout always runs reduced.
# PROJECT_ROOT is passed by mk/synth.mk and mk/pnr.mk.
export RW_TOP        ?= rw_ccb
export RW_SIZE       ?= full
export RW_FILELIST   ?= rtl/rw_ccb.f

export PLATFORM       = asap7
export DESIGN_NAME    = $(RW_TOP)

export VERILOG_FILES  = $(addprefix $(PROJECT_ROOT)/,$(shell sed -e '/^[+-]/d' \
                          -e '/^[[:space:]]*$$/d' $(PROJECT_ROOT)/$(RW_FILELIST)))
ifeq ($(RW_SIZE),reduced)
export VERILOG_DEFINES = -DRW_REDUCED
endif
export SDC_FILE       = $(PROJECT_ROOT)/syn/rw_ccb.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE     =

# Keep exactly the ten units as hierarchy so cells can be counted per unit.
# Everything below a unit is flattened into it. The slang front end names
# each instance's module <module>$<top>.<instance> (rw_pe$rw_ccb.u_pe).
RW_UNITS = pe cfl otrk itrk sf dbuf fab_if lnk_if vca csr
ifeq ($(RW_TOP),rw_ccb)
export SYNTH_KEEP_MODULES = $(foreach u,$(RW_UNITS),rw_$(u)$$rw_ccb.u_$(u))
endif
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000

# -----------------------------------------------------------------------------
# Macros, black boxes in synthesis
# -----------------------------------------------------------------------------

RW_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 \
            fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 \
            fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
            fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach m,$(RW_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Clock gates
# -----------------------------------------------------------------------------

# The platform puts ICG* on its don't-use list so that synthesis never infers
# a gate. rw_cg instantiates ICGx1_ASAP7_75t_R by name, and the resizer must
# be free to size that instance, so the list is restated without ICG*.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
export CORE_UTILIZATION  = 40

# The engine has about as many ports (4,493 pins) as the die edge of 40 %
# utilization has positions, so its die is drawn larger. A die drawn at
# 30 % stretched the paths between its ports past their shares.
ifeq ($(RW_TOP),rw_pe)
export CORE_UTILIZATION  = 35
endif
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY     = 0.55

# The filter RAMs are placed by hand in a compact array of way groups, each
# around its own compare channel, with the lookup ports at the hub column.
# Spread by the macro placer over a 40 % die, the read data path to the hit
# outputs crossed the die. The die is drawn just around the array.
ifeq ($(RW_TOP),rw_sf)
export CORE_UTILIZATION      =
export DIE_AREA              = 0 0 196.56 103.68
export CORE_AREA             = 1.08 1.08 195.48 102.6
export MACRO_PLACEMENT_TCL   = $(PROJECT_ROOT)/syn/rw_sf_macros.tcl
export PRE_IO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/rw_sf_pins.tcl

# Global placement diverges in the narrow channels on the default bin grid
# (256 a side) and at the common target density, and converges on a grid of
# 64 at 65 %. Routability mode is turned off, which keeps the hub logic
# nearer the ports, and global routing still ends without overflow.
export PLACE_DENSITY          = 0.65
export GLOBAL_PLACEMENT_ARGS  = -bin_grid_count 64
export GPL_ROUTABILITY_DRIVEN = 0
endif

# -----------------------------------------------------------------------------
# Timing repair and routing
# -----------------------------------------------------------------------------

# Hold is repaired against the fast corner with a small margin, and setup with
# none, so that the signed-off slack is the flow's own result
export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 0

# The link interface ends a few picoseconds short on its receive header paths
# (a feed-through to the arrival ports, and hold into the queue register
# files), so repair aims beyond zero there
ifeq ($(RW_TOP),rw_lnk_if)
export HOLD_SLACK_MARGIN  = 25
export SETUP_SLACK_MARGIN = 20
endif

# The data buffer ends a few picoseconds short after routing on its read
# data ports and on hold from the staging register to the RAM write data
# pins, which need 50 ps, so repair aims beyond zero there
ifeq ($(RW_TOP),rw_dbuf)
export HOLD_SLACK_MARGIN  = 30
export SETUP_SLACK_MARGIN = 20
endif

# The outbound tracker drives its entry read data from a register file
# macro straight to the ports, and the routed output buffers end a few
# picoseconds short, so repair aims beyond zero there. rw_itrk passes
# without the margin and missed by 12.4 ps with it.
ifeq ($(RW_TOP),rw_otrk)
export SETUP_SLACK_MARGIN = 20
endif

# The register block's APB decode to the table read enable ends short the
# same way
ifeq ($(RW_TOP),rw_csr)
export SETUP_SLACK_MARGIN = 20
endif
export TNS_END_PERCENT    = 100

export MIN_ROUTING_LAYER  = M2
export MAX_ROUTING_LAYER  = M7

# Global routing of the engine ends with a few overflows at its crowded die
# edge under the default layer adjustment, so the engine is given less
ifeq ($(RW_TOP),rw_pe)
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_ROOT)/syn/rw_pe_grt.tcl
export GLOBAL_ROUTE_ARGS    = -congestion_iterations 100 -congestion_report_iter_step 5 -verbose
endif
