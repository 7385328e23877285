# layout of one unit, named by DESIGN_NAME, from the netlist of synthesis
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))unit.sdc

# tag arrays
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# The 210 signal pins of fakeregfile_128x64 lie on M4 along one long edge, so
# keep 6 um beside each macro and leave the table a sparser core, to give the
# router room at the pin edges. With 2 um and 50 % it left about 3,000
# violations there, with 6 um and 35 % about 400.
export MACRO_PLACE_HALO = 6 2

# setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
ifeq ($(DESIGN_NAME),sqs_tag)
export CORE_UTILIZATION ?= 35
else ifeq ($(DESIGN_NAME),sqs_ram_tile)
export CORE_UTILIZATION ?= 20
else
export CORE_UTILIZATION ?= 50
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# figures for the layout report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
