# Tioga-OBT build and checks
#
# Everything is written under build/. The commands of the simulator, synthesis,
# the router and the equivalence checker are kept in tools/tools.mk, and
# tools/README.rst tells which tool runs each step.
#
#   make lint       lint of the RTL with every warning
#   make elab       whole design read, no latch, loop or undriven net
#   make test       self-tests of the reference models, then the test list
#                   in both simulators (TESTS="name ...")
#   make synth      synthesis of both blocks and their summaries
#   make synth-obb  synthesis of the builder alone
#   make mutants    one-line RTL faults against their tests
#   make coverage   line and branch coverage of both blocks' RTL over their
#                   top-level tests, and their cover points
#   make formal     every proof of formal/proofs.txt (PROOFS="name ...")
#   make budgets    port budgets of the units and their check
#   make pnr        release flow: the whole block's netlist in simulation,
#                   port budgets, then synthesis, layout and equivalence
#                   check of each unit (PNR_UNITS="..."), the trigger first
#                   and then the builder
#   make pnr-obb    the same for the builder alone, at reduced memory sizes
#                   (OBB_PNR_UNITS="...")
#   make help       this list

SHELL := /bin/bash

TOP        := tio_obt
RTL_LIST   := rtl/tio_obt.f
MODEL_LIST := rtl/ram/models.f
BUILD      := build

# Every block has a top module of its own name and a file list rtl/NAME.f
BLOCKS := tio_obt tio_obb

include syn/synth.mk
include tools/tools.mk

list_files  = $(filter-out -% +%,$(shell sed -e 's://.*::' -e 's:#.*::' $(1)))
RTL_FILES   := $(call list_files,$(RTL_LIST))
MODEL_FILES := $(call list_files,$(MODEL_LIST))
BLOCK_LISTS := $(foreach block,$(BLOCKS),rtl/$(block).f)
BLOCK_FILES := $(sort $(foreach list,$(BLOCK_LISTS),$(call list_files,$(list))))
NEEDED      := $(BLOCK_LISTS) $(MODEL_LIST) $(BLOCK_FILES) $(MODEL_FILES)
MISSING     := $(filter-out $(wildcard $(NEEDED)),$(NEEDED))

.PHONY: all help sources lint elab test model-test synth synth-obb mutants coverage formal budgets pnr pnr-obb clean

all: lint elab test

help:
	@sed -n -e '3,/^$$/s/^# \{0,1\}//p' Makefile

# Every target needs the whole file list, and stops on a missing file
sources:
	@if [ -n "$(strip $(MISSING))" ]; then \
	  echo "The RTL file lists name files that do not exist:"; \
	  for file in $(MISSING); do echo "  $$file"; done; \
	  exit 1; \
	fi

lint: sources
	set -e; for block in $(BLOCKS); do \
	  verilator --lint-only -Wall --top-module $$block -Irtl lint/verilator.vlt \
	    -f rtl/$$block.f -f $(MODEL_LIST); \
	  slang --top $$block --error-limit 0 -Werror -f rtl/$$block.f -f $(MODEL_LIST); \
	done

elab: sources
	$(foreach block,$(BLOCKS),$(call ELAB_CHECK,$(block),rtl/$(block).f) &&) true

# TESTS="name ..." runs part of the list, after the self-tests of the
# reference models
test: sources model-test
	$(TEST_RUN)

MODEL_TEST_DIR := $(BUILD)/model
model-test:
	mkdir -p $(MODEL_TEST_DIR)
	gcc -O2 -Wall -Wextra -Werror -o $(MODEL_TEST_DIR)/tio_model_test \
	  dv/model/tio_model.c dv/model/tio_arb_model.c dv/model/tests/tio_model_test.c
	$(MODEL_TEST_DIR)/tio_model_test
	gcc -O2 -Wall -Wextra -Werror -o $(MODEL_TEST_DIR)/tio_model_stress \
	  dv/model/tio_model.c dv/model/tio_arb_model.c dv/model/tests/tio_model_stress.c
	set -e; for seed in 1 2 3 4 5 6 7 8; do $(MODEL_TEST_DIR)/tio_model_stress $$seed; done
	set -e; for fault in 1 2 3 5; do $(MODEL_TEST_DIR)/tio_model_stress 1 $$fault; done
	$(MODEL_TEST_DIR)/tio_model_stress 3 4
	gcc -O2 -Wall -Wextra -Werror -o $(MODEL_TEST_DIR)/tio_obb_model_test \
	  dv/obb/model/tio_obb_model.c dv/obb/model/tio_obb_model_book.c \
	  dv/obb/model/tests/tio_obb_model_test.c
	$(MODEL_TEST_DIR)/tio_obb_model_test

# Both blocks, the trigger first; a missed target fails only after both ran
synth: sources
	$(SYNTH_RUN)
	$(OBB_SYNTH_RUN)
	status=0; ( $(SYNTH_REPORT) ) || status=$$?; \
	( $(OBB_SYNTH_REPORT) ) || status=$$?; exit $$status

synth-obb: sources
	$(OBB_SYNTH_RUN)
	$(OBB_SYNTH_REPORT)

# Both tables run, and a failure in either fails the target after both.
# MUTANTS="id ..." runs part of them (M... the trigger's rows, BM... the
# builder's), and a table with none of the named rows is left out.
mutant_ids   = $(filter $(1)%,$(MUTANTS))
mutant_table = $(if $(or $(if $(MUTANTS),,all),$(call mutant_ids,$(2))),\
  { $(call MUTANT_RUN,$(1),$(3),$(call mutant_ids,$(2))); } || status=1;)

mutants: sources
	@if [ -n "$(filter-out M% BM%,$(MUTANTS))" ]; then \
	  echo "No mutant table has the rows $(filter-out M% BM%,$(MUTANTS))"; exit 1; \
	fi
	status=0; \
	$(call mutant_table,dv/mutants/table.csv,M,$(BUILD)/mutants) \
	$(call mutant_table,dv/mutants/obb_table.csv,BM,$(BUILD)/mutants_obb) \
	exit $$status

# Line and branch coverage in Verilator, at least 90 % of each, the trigger
# first and then the builder; a miss fails only after both ran
coverage: sources
	status=0; \
	python3 scripts/coverage.py --build $(BUILD)/coverage -j $(NPROC) \
	  --missed $(BUILD)/coverage/missed.txt || status=1; \
	python3 scripts/coverage.py --filelist dv/obb/tb/tb_obb.f --top tb_obb \
	  --build $(BUILD)/coverage_obb -j $(NPROC) --missed $(BUILD)/coverage_obb/missed.txt \
	  --cover-points dv/coverage/obb_cover_points.txt \
	  --exclusions dv/coverage/obb_exclusions.txt || status=1; \
	exit $$status

# PROOFS="name ..." runs part of the list
formal:
	python3 scripts/run_proofs.py --list formal/proofs.txt --logs $(BUILD)/formal/logs --cores $(NPROC) \
	  $(if $(PROOFS),--only $(PROOFS))

# Port budgets of the units, which fails where a path between units
# cannot meet them
budgets: sources
	mkdir -p $(PNR_DIR)
	$(BUDGET_RUN)

# Release flow. The netlist of the whole block runs in simulation first,
# then each unit is laid out in turn under its port budgets, and the
# summary fails on any step that is missing or missed. Budgets that a path
# cannot meet (exit 2) still go to the layouts, so that both sides show it.
pnr: sources
	$(SYNTH_RUN)
	mkdir -p $(PNR_DIR)
	-$(GATE_RUN)
	$(BUDGET_RUN) || test $$? -eq 2
	-$(PNR_RUN)
	status=0; ( $(PNR_REPORT) ) || status=1; \
	$(MAKE) --no-print-directory pnr-obb || status=1; \
	exit $$status

# The builder is laid out at reduced memory sizes through a wrapper with a
# name of its own, whose netlist also runs in the builder's testbench
pnr-obb: sources
	mkdir -p $(OBB_PNR_DIR)
	cat rtl/tio_obb.f > $(OBB_PNR_LIST)
	echo $(OBB_PNR_WRAPPER) >> $(OBB_PNR_LIST)
	$(OBB_PNR_SYNTH_RUN)
	-$(OBB_GATE_RUN)
	$(OBB_BUDGET_RUN) || test $$? -eq 2
	-$(OBB_PNR_RUN)
	$(OBB_PNR_REPORT)

clean:
	rm -rf $(BUILD)
