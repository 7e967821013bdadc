# Layout settings for one unit of Tioga-OBT on ASAP7
#
# The whole block is past 40,000 cells, so we lay it out unit by unit. The
# caller names the unit in DESIGN_NAME and hands over its netlist in
# SYNTH_NETLIST_FILES.

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

ifeq ($(strip $(DESIGN_NAME)),)
  $(error DESIGN_NAME must name the unit to lay out)
endif

export PLATFORM    = asap7
export DESIGN_NAME
export SDC_FILE    = $(SYN_DIR)/tio_obt.sdc

# The netlist arrives ready, but the flow still checks its sources
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(filter-out -% +%,$(shell sed -e 's://.*::' -e 's:#.*::' $(REPO_DIR)/rtl/tio_obt.f)))

# Slow and fast corners
export CORNER  = WC
export CORNERS = WC BC

# Register-file and SRAM macros that the RAM wrappers can place
MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
         fakeram_512x8 fakeram7_256x32 fakeram_256x64 fakeram_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl

# Per-corner slack, cells and unrouted nets for the summary
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/layout_figures.tcl

# The port budgets take their clock latency from the finished clock tree
export POST_CTS_TCL = $(SYN_DIR)/io_latency.tcl

# We skip the timing repair right after the tree, because it runs before the
# hook above and would see clk_io without latency. It would then pad every
# input between units by the whole tree latency to meet hold. The repair
# after global routing fixes setup and hold with the latency in place.
export SKIP_CTS_REPAIR_TIMING = 1

# Floorplan. Units with macros get a larger core, so that their macro
# columns fit with a channel beside each pin edge.
export CORE_UTILIZATION ?= 50
ifneq ($(filter $(DESIGN_NAME),tio_ingress tio_coalescer),)
  export CORE_UTILIZATION = 20
endif

# Lowers the utilization further where the macro columns need it
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/core_size.tcl

# Every memory of these two has four row blocks per column tile, and a core
# just over four macros tall keeps each tile in one column.
ifeq ($(DESIGN_NAME),tio_shadow)
  export CORE_UTILIZATION = 27
  export CORE_ASPECT_RATIO = 0.55
endif
ifeq ($(DESIGN_NAME),tio_queue_mgr)
  export CORE_UTILIZATION = 28
  export CORE_ASPECT_RATIO = 0.53
endif
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
