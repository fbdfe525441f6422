# Flaxen-NVMe build

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
.DELETE_ON_ERROR:

BUILD := build
JOBS ?= $(shell nproc)

# Design and shipped builds
DESIGN_F := rtl/fxn.f
TOP := fxn_top
REDUCED_TOP := fxn_top_reduced
REDUCED_SV := rtl/top/fxn_top_reduced.sv
LINT_WAIVERS := rtl/lint.vlt

# Tests
TEST_LIST := dv/tests.list
KNOWN_FAILING := dv/known_failing.list
TEST ?=

# Layout, one unit at a time
UNIT ?=

include tools/tools.mk

.PHONY: ci lint lint-verilator lint-slang test test-verilator elab mutants model synth pnr clean check-design check-tools

ci: lint test elab mutants

# Fail early on a missing command
check-tools:
	@missing=0; \
	for command in make bash awk sed grep perl shuf timeout rsync nproc verilator slang $(TOOL_COMMANDS); do \
	  if ! command -v $$command > /dev/null; then echo "error: required command $$command is not installed" >&2; missing=1; fi; \
	done; \
	exit $$missing

check-design:
	@test -f $(DESIGN_F) || { echo "error: $(DESIGN_F) is missing" >&2; exit 1; }
	@missing=0; lists=$(DESIGN_F); \
	while [ -n "$$lists" ]; do \
	  set -- $$lists; list=$$1; shift; lists="$$*"; \
	  while read -r word rest; do \
	    case "$$word" in \
	      ''|'#'*|'//'*|+*) ;; \
	      -f|-F) if [ -f "$$rest" ]; then lists="$$lists $$rest"; else echo "error: $$list names $$rest, which does not exist" >&2; missing=1; fi ;; \
	      -*) ;; \
	      *) [ -f "$$word" ] || { echo "error: $$list names $$word, which does not exist" >&2; missing=1; } ;; \
	    esac; \
	  done < "$$list"; \
	done; \
	exit $$missing

# Lint both shipped builds
LINT_REDUCED_EXTRA = $(if $(shell grep -s -F '$(REDUCED_SV)' $(DESIGN_F)),,$(REDUCED_SV))

lint: lint-verilator lint-slang

lint-verilator: check-design
	@test -f $(REDUCED_SV) || { echo "error: $(REDUCED_SV) is missing" >&2; exit 1; }
	@echo "lint: verilator, $(TOP)"
	@verilator --lint-only -Wall $(wildcard $(LINT_WAIVERS)) -f $(DESIGN_F) --top-module $(TOP)
	@echo "lint: verilator, $(REDUCED_TOP)"
	@verilator --lint-only -Wall $(wildcard $(LINT_WAIVERS)) rtl/lint_reduced.vlt -f $(DESIGN_F) $(LINT_REDUCED_EXTRA) --top-module $(REDUCED_TOP)

lint-slang: check-design
	@test -f $(REDUCED_SV) || { echo "error: $(REDUCED_SV) is missing" >&2; exit 1; }
	@echo "lint: slang, $(TOP)"
	@slang --quiet -f $(DESIGN_F) --top $(TOP)
	@echo "lint: slang, $(REDUCED_TOP)"
	@slang --quiet -f $(DESIGN_F) $(LINT_REDUCED_EXTRA) --top $(REDUCED_TOP)

# Simulate every listed test, or TEST=name
test:
	@TEST_COMMAND='$(SIM_TEST)' ELAB_COMMAND='$(SIM_ELAB)' $(TEST_RUNNER) --list $(TEST_LIST) \
	  --known $(KNOWN_FAILING) --out $(BUILD)/test --jobs $(JOBS) \
	  $(if $(TEST_TIMEOUT),--timeout $(TEST_TIMEOUT)) $(if $(TEST_ELAB_FIRST),--elab-first) $(TEST)

# Top-level testbench in Verilator, built once, then TEST=name (smoke by default)
VERILATOR_DIR := $(BUILD)/verilator
VERILATOR_TB := $(VERILATOR_DIR)/obj/Vfxn_tb
VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS)
VERILATOR_TEST = $(or $(TEST),smoke)

$(VERILATOR_TB): dv/tb/fxn_tb.f $(wildcard dv/tb/*.sv dv/tb/*.svh) $(shell find rtl -type f -name '*.sv*' -o -type f -name '*.f')
	@mkdir -p $(VERILATOR_DIR)
	@echo "verilator: building fxn_tb in $(VERILATOR_DIR)"
	@verilator $(VERILATOR_FLAGS) -f dv/tb/fxn_tb.f --top-module fxn_tb --Mdir $(VERILATOR_DIR)/obj \
	  > $(VERILATOR_DIR)/build.log 2>&1 || { tail -40 $(VERILATOR_DIR)/build.log; exit 1; }

test-verilator: $(VERILATOR_TB)
	@line=$$(awk -v name=$(VERILATOR_TEST) '$$1 == name && $$3 == "fxn_tb"' $(TEST_LIST)); \
	test -n "$$line" || { echo "error: $(VERILATOR_TEST) is not a top-level test in $(TEST_LIST)" >&2; exit 1; }; \
	set -- $$line; seed=$$4; shift 4; \
	log=$(VERILATOR_DIR)/$(VERILATOR_TEST).log; \
	echo "verilator: $(VERILATOR_TEST), seed $$seed, log $$log"; \
	status=0; $(VERILATOR_TB) +verilator+seed+$$seed +verilator+error+limit+1000 "$$@" > $$log 2>&1 || status=$$?; \
	tail -5 $$log; \
	if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $$log; then echo "verilator: $(VERILATOR_TEST) passed"; \
	else echo "verilator: $(VERILATOR_TEST) failed" >&2; exit 1; fi

# Structural checks of the whole design in the synthesis front end
elab: check-design
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(TOP)"
	@$(ELAB_LINT) > $(BUILD)/elab/elab.log 2>&1 || { cat $(BUILD)/elab/elab.log; exit 1; }
	@cat $(BUILD)/elab/elab.log
	@echo "elab: clean"

# Mutants of the units listed in dv/mutants/units.enabled
mutants:
	@dv/mutants/run.sh

# Lock protocol and lock pipeline models, outside CI
model:
	@model/run.sh $(BUILD)/model

# Full design synthesis
synth: check-design
	@mkdir -p $(BUILD)/synth
	@$(SYNTH_FULL)

# One unit through synthesis, layout and equivalence, outside CI
pnr: check-design
	@test -n "$(UNIT)" || { echo "error: give a unit, for example make pnr UNIT=fxn_rate" >&2; exit 1; }
	@$(PNR_UNIT)

clean:
	rm -rf $(BUILD)
