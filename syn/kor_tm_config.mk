# Layout of kor_tm on ASAP7 from the synthesized netlist

export DESIGN_NAME = kor_tm
export DESIGN_NICKNAME = kor_tm
export PLATFORM = asap7

export SDC_FILE = $(dir $(DESIGN_CONFIG))kor_tm.sdc

# Corners
# Setup is signed off at the slow corner and hold at both. The macro library has one corner
# only, so both corners read the same one.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Data banks, placed by the flow
# Each bank brings its 525 pins out on one 84 um edge. With a halo of 2 um the placer once
# stacked them in three rows with pin edges 2 um apart, and global routing could not get the
# nets out of those channels, so the halo is 5 um.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x256.lib
export MACRO_PLACE_HALO = 5 5
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
# The unit records and their 1,024-way lookups are dense in wires. At 40% utilization and a
# halo of 2 um global routing was left with about 17,000 tracks of overflow. A larger core or
# the wider halo each cleared it, and both are kept.
export CORE_UTILIZATION = 33
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.58

# Pins
# The four 512-bit streams bring some 2,400 ports, so they keep the adapter's spacing.
export PLACE_PINS_ARGS = -min_distance 0.25

# Hooks
# The banks bring their pins out in M4 at the macro edge like the adapter's macros, so they
# are nudged off the M5 tracks by the same hook. The reset is timed from clock tree
# synthesis on, as in the adapter.
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))pnr_macro_pins.tcl
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))pnr_time_reset.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_summary.tcl
