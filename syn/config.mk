# layout of one unit, named by DESIGN_NAME, from the netlist of synthesis
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))unit.sdc

# tag arrays
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# halo of macros placed by the macro placer; the table places its own
export MACRO_PLACE_HALO = 6 2

# setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
# The table's macros stand in columns and the tile's macro against the east
# edge, every pin edge facing west and off the M5 tracks, and the power grid
# keeps its M5 straps off those edges.
ifeq ($(DESIGN_NAME),sqs_tag)
export CORE_UTILIZATION ?= 35
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))sqs_tag_macros.tcl
export PDN_TCL = $(dir $(DESIGN_CONFIG))pdn.tcl
else ifeq ($(DESIGN_NAME),sqs_ram_tile)
export CORE_UTILIZATION ?= 20
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))tile/sqs_ram_tile_macros.tcl
export PDN_TCL = $(dir $(DESIGN_CONFIG))pdn.tcl
else
export CORE_UTILIZATION ?= 50
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# figures for the layout report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
