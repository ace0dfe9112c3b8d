# Layout of one unit on ASAP7

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
# A unit laid out whole, or one part of a unit laid out in parts: a block
# (a module laid out alone) or the unit's own logic around its blocks
PART ?= $(UNIT)
PART_TOP ?= chd_$(UNIT)
PART_ROLE ?= whole
export DESIGN_NAME = $(PART_TOP)
export DESIGN_NICKNAME = $(PART)

# Take the synthesized netlist instead of running synthesis in the flow
export SYNTH_NETLIST_FILES = $(NETLIST)
export VERILOG_FILES = $(NETLIST)
export SDC_FILE = $(SYN_DIR)chd.sdc

# Time both corners, the slow one for the optimization steps
export CORNER = WC
export CORNERS = WC BC

# Macros of the RAM wrappers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_64x256.lib \
  $(LIB_DIR)/fakeram_256x64.lib \
  $(LIB_DIR)/fakeregfile_32x46.lib \
  $(LIB_DIR)/fakeregfile_64x64.lib \
  $(LIB_DIR)/fakeregfile_128x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# A block keeps to M2 to M5 and takes its supply on M5, so that the unit
# routes and runs its M6 stripes over it
ifeq ($(PART_ROLE),block)
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# Let pins take every track of the edge, since a block's ports are many for
# its size
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The unit around its blocks takes their abstracts and views at each corner
ifeq ($(PART_ROLE),parent)
export ADDITIONAL_LEFS += $(foreach view,$(PART_VIEWS),$(wildcard $(view)/*.lef))
export ADDITIONAL_GDS += $(foreach view,$(PART_VIEWS),$(view)/6_final.gds)
export WC_LIB_FILES += $(foreach view,$(PART_VIEWS),$(wildcard $(view)/*_WC.lib))
export BC_LIB_FILES += $(foreach view,$(PART_VIEWS),$(wildcard $(view)/*_BC.lib))
export PDN_TCL = $(SYN_DIR)pdn_blocks.tcl
endif
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Repair hold past zero, so that the routed wires do not undo it
export HOLD_SLACK_MARGIN ?= 20

# Let hold repair insert up to half as many buffers as there are instances
export HOLD_BUFFER_PERCENT ?= 50
export PRE_CTS_TCL = $(SYN_DIR)hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)hold_repair.tcl

# Raise the 50 ps hold time of the RAM macros to 80 ps while hold repair runs
export RAM_HOLD_DERATE ?= 1.6

# Raise the hold time at the pins of a unit's blocks by 30 % while hold repair runs
export BLOCK_HOLD_DERATE ?= 1.3
export POST_GLOBAL_ROUTE_TCL = $(SYN_DIR)grt_checks.tcl

# Routing and per-corner slack report after the final extraction
export POST_FINAL_REPORT_TCL = $(SYN_DIR)final_checks.tcl
