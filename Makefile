# Tioga-OBT: lint, elaboration check, tests and synthesis
#
# Everything is written under build/. The commands behind these targets are
# kept in tools/tools.mk.

SHELL := /bin/bash

TOP        := tio_obt
RTL_LIST   := rtl/tio_obt.f
MODEL_LIST := rtl/ram/models.f
BUILD      := build

include syn/synth.mk
include tools/tools.mk

list_files  = $(filter-out -% +%,$(shell sed -e 's://.*::' -e 's:#.*::' $(1)))
RTL_FILES   := $(call list_files,$(RTL_LIST))
MODEL_FILES := $(call list_files,$(MODEL_LIST))
NEEDED      := $(RTL_LIST) $(MODEL_LIST) $(RTL_FILES) $(MODEL_FILES)
MISSING     := $(filter-out $(wildcard $(NEEDED)),$(NEEDED))

.PHONY: all sources lint elab test synth mutants clean

all: lint elab test

# Every target needs the whole file list, and stops on a missing file
sources:
	@if [ -n "$(strip $(MISSING))" ]; then \
	  echo "The RTL file lists name files that do not exist:"; \
	  for file in $(MISSING); do echo "  $$file"; done; \
	  exit 1; \
	fi

lint: sources
	$(LINT_VERILATOR)
	$(LINT_SLANG)

elab: sources
	$(ELAB_CHECK)

# TESTS="name ..." runs part of the list
test: sources
	$(TEST_RUN)

synth: sources
	$(SYNTH_RUN)
	$(SYNTH_REPORT)

# MUTANTS="id ..." runs part of the table
mutants: sources
	$(MUTANT_RUN)

clean:
	rm -rf $(BUILD)
