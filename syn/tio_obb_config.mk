# Layout settings for one unit of Tioga-OBB on ASAP7
#
# The builder is past 40,000 cells even at its reduced memory sizes, so we lay
# it out unit by unit like the trigger. The caller names the unit in
# DESIGN_NAME and hands over its netlist in SYNTH_NETLIST_FILES.

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

ifeq ($(strip $(DESIGN_NAME)),)
  $(error DESIGN_NAME must name the unit to lay out)
endif

export PLATFORM    = asap7
export DESIGN_NAME
export SDC_FILE    = $(SYN_DIR)/tio_obb.sdc

# The netlist arrives ready, but the flow still checks its sources
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(filter-out -% +%,$(shell sed -e 's://.*::' -e 's:#.*::' $(REPO_DIR)/rtl/tio_obb.f)))

# Slow and fast corners
export CORNER  = WC
export CORNERS = WC BC

# Every macro that the memory wrappers can place, since the tiling follows
# the sizes
MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
         fakeram_512x8 fakeram7_256x32 fakeram_256x64 fakeram_32x46 \
         fakeram7_256x256 fakeram_256x128 fakeram7_256x34 fakeram7_2048x39 \
         fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 \
         fakeram_64x22 fakeram7_64x21 fakeram_64x20

export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl

# The level book stacks its row macros in bit order, because every bit of
# the row register meets the same bit of both row tiles
ifeq ($(DESIGN_NAME),tio_obb_levels)
  export MACRO_PLACEMENT_TCL = $(SYN_DIR)/tio_obb_macro_place.tcl
endif

# Per-corner slack, cells and unrouted nets for the summary
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/layout_figures.tcl

# Port budgets count from the clock latency of the finished tree
export POST_CTS_TCL = $(SYN_DIR)/io_latency.tcl

# The repair right after the tree runs before the hook above and would pad
# every input between units by the whole tree latency to meet hold. The
# repair after global routing fixes setup and hold with the latency in place.
export SKIP_CTS_REPAIR_TIMING = 1

# The repair after global routing keeps slack in hand for detailed routing,
# which took up to 27 ps of hold slack from the order table's paths from
# i_slot, and up to 20 ps from the level book's paths into its row register
export HOLD_SLACK_MARGIN = 25
ifeq ($(DESIGN_NAME),tio_obb_orders)
  export HOLD_SLACK_MARGIN = 40
endif
ifeq ($(DESIGN_NAME),tio_obb_levels)
  export HOLD_SLACK_MARGIN  = 30
  export SETUP_SLACK_MARGIN = 10
endif

# Floorplan. The core is lowered further where the macro columns need it.
export CORE_UTILIZATION ?= 50
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/core_size.tcl
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
