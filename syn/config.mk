# Layout of kor_d2d_adapter on ASAP7 from the synthesized netlist

export DESIGN_NAME = kor_d2d_adapter
export DESIGN_NICKNAME = kor_d2d_adapter
export PLATFORM = asap7

export SDC_FILE = $(dir $(DESIGN_CONFIG))kor_d2d_adapter.sdc

# Corners
# Setup is signed off at the slow corner and hold at both. The macro libraries have one
# corner only, so both corners read the same ones.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros of the replay buffer and the RX class buffers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_128x64.lib \
                         $(LIB_DIR)/fakeregfile_128x64.lib \
                         $(LIB_DIR)/fakeregfile_32x46.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.58

# Pins
# About 4,000 ports crowd into the stretches of edge nearest their logic. At the default
# spacing of two tracks they took every other M5 track there, and the port buffers behind
# them left M2 violations, so the pins keep 0.25 um apart.
export PLACE_PINS_ARGS = -min_distance 0.25

# Hooks
# Macros are nudged off the M5 tracks after placement. The reset net gets its buffer tree
# in placement, so its paths into registers are timed from clock tree synthesis on.
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))pnr_macro_pins.tcl
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))pnr_time_reset.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_summary.tcl
