# Groix-MTC layout build

export DESIGN_NAME = gx_top_layout
export PLATFORM = asap7

SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))

# Netlist and constraints
# The netlist comes from synthesis, run by make pnr before the flow.
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES is not set, run make pnr from the project root)
endif
export SDC_FILE = $(SYN_DIR)/gx_top.sdc

# RAM macros
GX_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
export ADDITIONAL_LEFS = $(GX_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS = $(GX_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Reset timing
export POST_SYNTH_TCL = $(SYN_DIR)/reset_untimed.tcl
export PRE_CTS_TCL = $(SYN_DIR)/reset_timed.tcl

# Sign-off figures per corner
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/layout_report.tcl
