# Synthesis settings: ASAP7 slow corner, regular-Vt cells

SYNTH_TOP   := tio_obt
SYNTH_SDC   := syn/tio_obt_synth.sdc
UNIT_SDC    := syn/tio_obt.sdc
BUDGET_SDC  := syn/tio_obt_budget.sdc
SYNTH_RESET := i_rst_n

# Units stay modules of their own, so that cells and multipliers can be
# counted per unit
SYNTH_KEEP := tio_ingress tio_shadow tio_coalescer tio_kernel tio_matcher \
              tio_queue_mgr tio_egress tio_csr tio_mult

# The builder, synthesized at its default sizes
OBB_SYNTH_TOP  := tio_obb
OBB_SYNTH_SDC  := syn/tio_obb_synth.sdc
OBB_SYNTH_KEEP := tio_obb_ingress tio_obb_orders tio_obb_levels tio_obb_egress tio_obb_csr

FLOW_HOME     ?= /opt/orfs/flow
ASAP7_DIR     ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

SYNTH_STD_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Macros that the RAM wrappers can place, as in rtl/ram/models.f
SYNTH_MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
                fakeram_512x8 fakeram7_256x32 fakeram_256x64 fakeram_32x46 \
                fakeram7_256x256 fakeram_256x128 fakeram7_256x34 fakeram7_2048x39 \
                fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 \
                fakeram_64x22 fakeram7_64x21 fakeram_64x20
SYNTH_MACRO_LIBS := $(foreach macro,$(SYNTH_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

# The platform's own list, which keeps the smallest drive strengths and
# scan and clock-gate cells out of the netlist
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Units that make pnr lays out one at a time, smallest first, because the
# whole block is past 40,000 cells. The port budgets always come from every
# unit, so that PNR_UNITS can name a few of them.
LAYOUT_UNITS := tio_matcher tio_egress tio_csr tio_ingress tio_shadow \
                tio_coalescer tio_kernel tio_queue_mgr
PNR_UNITS ?= $(LAYOUT_UNITS)

# The builder's layout, at reduced memory sizes and the same logic widths.
# INIT_DEPTH is the larger of the two sizes, as the top sets it, and each
# module takes the parameters it has.
OBB_PNR_TOP        := tio_obb_reduced
OBB_PNR_WRAPPER    := syn/tio_obb_reduced.sv
OBB_PNR_SDC        := syn/tio_obb.sdc
OBB_PNR_BUDGET_SDC := syn/tio_obb_budget.sdc
OBB_PNR_CONFIG     := syn/tio_obb_config.mk
OBB_PNR_PARAMETERS := INSTRUMENTS=256 BUCKETS=256 INIT_DEPTH=256

# Units that make pnr lays out one at a time, smallest first. The port
# budgets always come from every unit, so that OBB_PNR_UNITS can name a few.
OBB_LAYOUT_UNITS := tio_obb_ingress tio_obb_csr tio_obb_egress tio_obb_levels tio_obb_orders
OBB_PNR_UNITS ?= $(OBB_LAYOUT_UNITS)
