# Tool commands behind the Makefile targets

NPROC ?= $(shell nproc)

# Elaboration check of a block (top, file list). The macro models are trusted
# and the macros stay black boxes, as in synthesis.
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches \
  $(foreach file,$(MODEL_FILES),--ours $(file)) \
  $(foreach macro,$(SYNTH_MACROS),--blackbox $(macro)) \
  -f $(2)

# Tests in both simulators
TEST_RUN = python3 tools/run_tests.py --build $(BUILD)/test -j $(NPROC) \
  $(if $(TESTS),--only $(TESTS))

# Synthesis and its summary: top, file list, constraints, kept modules,
# folder and parameters, then the summary's multiplier target (-1 for none)
# and cell limit
synth_run = mkdir -p $(5) && \
  SYNTH_TOP='$(1)' SYNTH_FILELIST='$(2)' SYNTH_PARAMETERS='$(6)' \
  SYNTH_STD_LIBS='$(SYNTH_STD_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
  SYNTH_SDC='$(3)' SYNTH_KEEP='$(4)' SYNTH_RESET='$(SYNTH_RESET)' SYNTH_WORDS=1 \
  SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(NPROC)' \
  gatesyn tools/synth.tcl $(5) > $(5)/synth.log 2>&1 \
  || { tail -n 20 $(5)/synth.log; exit 1; }
synth_report = python3 tools/synth_report.py --top $(1) \
  --netlist $(2)/$(1).v --words $(2)/words.v \
  --log $(2)/synth.log --slack $(2)/slack.rpt \
  --multipliers $(3) --cell-limit $(4) \
  --macro-libs '$(SYNTH_MACRO_LIBS)' --std-libs '$(SYNTH_STD_LIBS)' | tee $(2)/summary.txt; \
  exit $${PIPESTATUS[0]}

SYNTH_DIR = $(BUILD)/synth
SYNTH_RUN = $(call synth_run,$(SYNTH_TOP),$(RTL_LIST),$(SYNTH_SDC),$(SYNTH_KEEP),$(SYNTH_DIR))
SYNTH_REPORT = $(call synth_report,$(SYNTH_TOP),$(SYNTH_DIR),14,50000)
OBB_SYNTH_DIR = $(BUILD)/synth_obb
OBB_SYNTH_RUN = $(call synth_run,$(OBB_SYNTH_TOP),rtl/tio_obb.f,$(OBB_SYNTH_SDC),$(OBB_SYNTH_KEEP),$(OBB_SYNTH_DIR))
OBB_SYNTH_REPORT = $(call synth_report,$(OBB_SYNTH_TOP),$(OBB_SYNTH_DIR),-1,45000)

# Mutants of one table: table, build folder, ids (every row if empty)
MUTANT_RUN = python3 tools/run_mutants.py --table $(1) \
  --build $(2) -j $(NPROC) $(if $(3),--only $(3))

# Port budgets of the units from a synthesis of the whole block with the
# units kept in place. Exit 2 means budgets were written but a path between
# units cannot meet them, which the layout summary reports as a failure.
PNR_DIR     = $(BUILD)/pnr
BUDGET_DIR  = $(PNR_DIR)/budgets
BUDGET_ARGS = --build $(BUDGET_DIR) --units $(LAYOUT_UNITS) --filelist $(RTL_LIST) \
  --sdc $(UNIT_SDC) --analysis-sdc $(BUDGET_SDC) \
  --std-libs '$(SYNTH_STD_LIBS)' --macro-libs '$(SYNTH_MACRO_LIBS)' \
  --dont-use '$(SYNTH_DONT_USE)' --reset $(SYNTH_RESET) --jobs $(NPROC)
BUDGET_RUN = python3 tools/budgets.py $(BUDGET_ARGS)

# Layout of each unit: gatesyn, laypnr under the OpenROAD flow's own
# Makefile, then eqcheck of the routed netlist against the RTL
PNR_CORES ?= 4
PNR_RUN = python3 tools/run_pnr.py --build $(PNR_DIR) --units $(PNR_UNITS) \
  --filelist $(RTL_LIST) --config syn/config.mk --synth-sdc $(SYNTH_SDC) \
  --budgets $(BUDGET_DIR) \
  --std-libs '$(SYNTH_STD_LIBS)' --macro-libs '$(SYNTH_MACRO_LIBS)' \
  --dont-use '$(SYNTH_DONT_USE)' --reset $(SYNTH_RESET) \
  --flow-home $(FLOW_HOME) --cores $(PNR_CORES)
PNR_REPORT = python3 tools/pnr_report.py --build $(PNR_DIR) --units $(PNR_UNITS) \
  --gate-results $(BUILD)/gate/results.txt --budgets $(BUDGET_DIR) \
  | tee $(PNR_DIR)/summary.txt; exit $${PIPESTATUS[0]}

# The whole block's netlist in Poppy, from unknown state
GATE_CELL_MODELS = $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v \
  $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_RUN = python3 tools/run_gate.py --netlist $(SYNTH_DIR)/$(SYNTH_TOP).v \
  --cell-models '$(GATE_CELL_MODELS)' --build $(BUILD)/gate

# The builder's layout at reduced sizes: its netlist in Poppy, port budgets,
# then gatesyn, laypnr and eqcheck of each unit as above
OBB_PNR_DIR       = $(BUILD)/pnr_obb
OBB_PNR_LIST      = $(OBB_PNR_DIR)/$(OBB_PNR_TOP).f
OBB_PNR_SYNTH_DIR = $(OBB_PNR_DIR)/synth
OBB_BUDGET_DIR    = $(OBB_PNR_DIR)/budgets
OBB_GATE_DIR      = $(OBB_PNR_DIR)/gate
OBB_TB_SIZES      = $(addprefix TB_,$(filter INSTRUMENTS=% BUCKETS=%,$(OBB_PNR_PARAMETERS)))

OBB_PNR_SYNTH_RUN = $(call synth_run,$(OBB_PNR_TOP),$(OBB_PNR_LIST),$(OBB_SYNTH_SDC),$(OBB_SYNTH_KEEP),$(OBB_PNR_SYNTH_DIR),$(OBB_PNR_PARAMETERS))
OBB_GATE_RUN = python3 tools/run_gate.py --netlist $(OBB_PNR_SYNTH_DIR)/$(OBB_PNR_TOP).v \
  --cell-models '$(GATE_CELL_MODELS)' --build $(OBB_GATE_DIR) \
  --rtl-list rtl/tio_obb.f --tb-list dv/obb/tb/tb_obb.f --tb-top tb_obb --test smoke --seed 1 \
  --tb-package dv/obb/tb/tio_obb_tb_pkg.sv --tb-values $(OBB_TB_SIZES) \
  --tb-drop obb_cover_bind.sv obb_sched_props.sv obb_egress_props.sv --tb-extra dv/gate/tio_obb_netlist.sv \
  --reset-tb dv/gate/tb_gate_reset_obb.sv --reset-top tb_gate_reset_obb
OBB_BUDGET_RUN = python3 tools/budgets.py --build $(OBB_BUDGET_DIR) --top $(OBB_PNR_TOP) \
  --units $(OBB_LAYOUT_UNITS) --filelist $(OBB_PNR_LIST) \
  --sdc $(OBB_PNR_SDC) --analysis-sdc $(OBB_PNR_BUDGET_SDC) \
  --std-libs '$(SYNTH_STD_LIBS)' --macro-libs '$(SYNTH_MACRO_LIBS)' \
  --dont-use '$(SYNTH_DONT_USE)' --reset $(SYNTH_RESET) --jobs $(NPROC) \
  --parameters $(OBB_PNR_PARAMETERS)
OBB_PNR_RUN = python3 tools/run_pnr.py --build $(OBB_PNR_DIR) --units $(OBB_PNR_UNITS) \
  --filelist rtl/tio_obb.f --config $(OBB_PNR_CONFIG) --synth-sdc $(OBB_SYNTH_SDC) \
  --budgets $(OBB_BUDGET_DIR) \
  --std-libs '$(SYNTH_STD_LIBS)' --macro-libs '$(SYNTH_MACRO_LIBS)' \
  --dont-use '$(SYNTH_DONT_USE)' --reset $(SYNTH_RESET) \
  --flow-home $(FLOW_HOME) --cores $(PNR_CORES) --parameters $(OBB_PNR_PARAMETERS)
OBB_PNR_REPORT = python3 tools/pnr_report.py --title tio_obb --build $(OBB_PNR_DIR) --units $(OBB_PNR_UNITS) \
  --gate-results $(OBB_GATE_DIR)/results.txt --budgets $(OBB_BUDGET_DIR) \
  | tee $(OBB_PNR_DIR)/summary.txt; exit $${PIPESTATUS[0]}
