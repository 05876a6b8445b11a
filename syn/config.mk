# Layout of bth_top or one of its units on ASAP7, from the synthesized netlist

export PLATFORM = asap7
export DESIGN_NAME ?= bth_link
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# The netlist comes from synthesis, so the flow reads no RTL
export VERILOG_FILES =
export SYNTH_NETLIST_FILES ?= $(WORK_HOME)/$(DESIGN_NAME)/netlist.v

# RAM macros, every one the RAM wrappers can pick
MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
  fakeram7_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
# Setup is signed off at the slow corner and hold at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# The units have wide ports (a link has over 6,500 pins), so pins take every
# track rather than every second one.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The reset net is buffered only by the resize step after global placement,
# so recovery and removal, and the paths through the clears, are left untimed
# before it.
export PRE_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))floorplan_setup.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(dir $(DESIGN_CONFIG))data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(dir $(DESIGN_CONFIG))data_pins_only.tcl

# Every stage loads the design through this hook, which runs the platform's
# own settings and times the paths through the clears. The floorplan stage
# adds the reset exceptions of reset_arcs.tcl, which the constraints written
# after it carry on. The hook replaces the platform's value, which is set
# after this file.
override export PLATFORM_TCL = $(dir $(DESIGN_CONFIG))stage_setup.tcl
