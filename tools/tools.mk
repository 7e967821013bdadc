# Tool commands behind the Makefile targets

NPROC ?= $(shell nproc)

# Lint
LINT_VERILATOR = verilator --lint-only -Wall --top-module $(TOP) -Irtl \
  lint/verilator.vlt -f $(RTL_LIST) -f $(MODEL_LIST)
LINT_SLANG = slang --top $(TOP) --error-limit 0 -Werror \
  -f $(RTL_LIST) -f $(MODEL_LIST)

# Elaboration check. The macro models are trusted and the macros stay black
# boxes, as in synthesis.
ELAB_CHECK = gatesyn lint --top $(TOP) --rules chip --no-latches \
  $(foreach file,$(MODEL_FILES),--ours $(file)) \
  $(foreach macro,$(SYNTH_MACROS),--blackbox $(macro)) \
  -f $(RTL_LIST)

# Tests in both simulators
TEST_RUN = python3 tools/run_tests.py --build $(BUILD)/test -j $(NPROC) \
  $(if $(TESTS),--only $(TESTS))

# Synthesis and its summary
SYNTH_DIR = $(BUILD)/synth
SYNTH_RUN = mkdir -p $(SYNTH_DIR) && \
  SYNTH_TOP='$(SYNTH_TOP)' SYNTH_FILELIST='$(RTL_LIST)' \
  SYNTH_STD_LIBS='$(SYNTH_STD_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
  SYNTH_SDC='$(SYNTH_SDC)' SYNTH_KEEP='$(SYNTH_KEEP)' SYNTH_RESET='$(SYNTH_RESET)' \
  SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(NPROC)' \
  gatesyn tools/synth.tcl $(SYNTH_DIR) > $(SYNTH_DIR)/synth.log 2>&1 \
  || { tail -n 20 $(SYNTH_DIR)/synth.log; exit 1; }
SYNTH_REPORT = python3 tools/synth_report.py --top $(SYNTH_TOP) \
  --netlist $(SYNTH_DIR)/$(SYNTH_TOP).v --words $(SYNTH_DIR)/words.v \
  --log $(SYNTH_DIR)/synth.log --slack $(SYNTH_DIR)/slack.rpt \
  --macro-libs '$(SYNTH_MACRO_LIBS)' | tee $(SYNTH_DIR)/summary.txt; \
  exit $${PIPESTATUS[0]}

# Mutants
MUTANT_RUN = python3 tools/run_mutants.py --table dv/mutants/table.csv \
  --build $(BUILD)/mutants -j $(NPROC) $(if $(MUTANTS),--only $(MUTANTS))
