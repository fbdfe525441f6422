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

# The design lists flattened, each file once, for tools that refuse a file named twice
FILE_LISTS := $(shell find rtl -name '*.f')
DESIGN_FLAT := $(BUILD)/lists/fxn.f
SYNTH_FLAT := $(BUILD)/lists/fxn_synth.f

# Tests
TEST_LIST := dv/tests.list
TEST_TIMES := dv/test_times.list
TEST_LEAVE_OUT := dv/release_tests.list
# A listed test counts as a known failure only while the first error line of its log matches
# the pattern of its line, and fails in any other case
KNOWN_FAILING := dv/known_failing.list
TEST ?=

# Proofs to run, all by default
FORMAL_JOBS ?=
comma := ,

# Layout, one unit at a time
UNIT ?=
GATE_TOP = $(or $(UNIT),$(TOP))
GATE_NETLIST ?= $(if $(UNIT),$(BUILD)/pnr/$(UNIT)/synth/$(UNIT).v,$(BUILD)/synth/$(TOP).v)

include tools/tools.mk

.PHONY: ci ci-targets lint lint-verilator lint-slang test test-full test-verilator test-verilator-all verilator-models coverage-models coverage elab mutants \
  formal model synth pnr pnr-report gate-reset gate-test clean check-design check-tools

# CI runs these in order, and .ci/run times each of them
CI_TARGETS := lint test elab coverage formal mutants

ci: $(CI_TARGETS)

ci-targets:
	@echo $(CI_TARGETS)

# Fail early on a missing command
check-tools:
	@missing=0; \
	for command in make bash awk sed grep perl shuf timeout rsync nproc python3 verilator verilator_coverage slang sby yosys $(TOOL_COMMANDS); do \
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

$(BUILD)/lists/%.f: rtl/%.f $(FILE_LISTS) rtl/flatten_list.sh
	@mkdir -p $(@D)
	@rtl/flatten_list.sh $< > $@.new
	@mv $@.new $@

# Lint both shipped builds
LINT_REDUCED_EXTRA = $(if $(shell grep -s -F '$(REDUCED_SV)' $(DESIGN_F)),,$(REDUCED_SV))

lint: lint-verilator lint-slang

lint-verilator: check-design $(DESIGN_FLAT)
	@test -f $(REDUCED_SV) || { echo "error: $(REDUCED_SV) is missing" >&2; exit 1; }
	@echo "lint: verilator, $(TOP)"
	@verilator --lint-only -Wall $(wildcard $(LINT_WAIVERS)) -f $(DESIGN_FLAT) --top-module $(TOP)
	@echo "lint: verilator, $(REDUCED_TOP)"
	@verilator --lint-only -Wall $(wildcard $(LINT_WAIVERS)) rtl/lint_reduced.vlt -f $(DESIGN_FLAT) $(LINT_REDUCED_EXTRA) --top-module $(REDUCED_TOP)

lint-slang: check-design $(DESIGN_FLAT)
	@test -f $(REDUCED_SV) || { echo "error: $(REDUCED_SV) is missing" >&2; exit 1; }
	@echo "lint: slang, $(TOP)"
	@slang --quiet -f $(DESIGN_FLAT) --top $(TOP)
	@echo "lint: slang, $(REDUCED_TOP)"
	@slang --quiet -f $(DESIGN_FLAT) $(LINT_REDUCED_EXTRA) --top $(REDUCED_TOP)

# Simulate the listed tests less the release set, the longest first, or TEST=name
test:
	@$(SIM_PREPARE)
	@names='$(TEST)'; \
	[ -n "$$names" ] || names=$$(dv/order_tests.sh $(TEST_LIST) $(TEST_TIMES) $(TEST_LEAVE_OUT)) || exit 1; \
	TEST_COMMAND='$(SIM_TEST)' ELAB_COMMAND='$(SIM_ELAB)' $(TEST_RUNNER) --list $(TEST_LIST) \
	  --known $(KNOWN_FAILING) --out $(BUILD)/test --jobs $(JOBS) \
	  $(if $(TEST_TIMEOUT),--timeout $(TEST_TIMEOUT)) $(if $(TEST_ELAB_FIRST),--elab-first) \
	  $$names

# Every listed test, as a release runs them
test-full:
	@$(MAKE) --no-print-directory test TEST_LEAVE_OUT=

# Verilator models, one a file list of the test list, built side by side
VERILATOR_DIR := $(BUILD)/verilator
VERILATOR_FLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-ENUMVALUE \
  dv/verilator/bench.vlt
VERILATOR_CXX_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
# A test's model stops after 600 CPU seconds, or its +timeout, and the runner's limit of
# 5,400 s of wall time only stops one that waits without running
VERILATOR_CPU_LIMIT ?= 600
VERILATOR_TIMEOUT ?= 5400
VERILATOR_TEST = $(or $(TEST),smoke)
VERILATOR_RUN := dv/verilator/run_model.sh
VERILATOR_KNOWN_FAILING := $(VERILATOR_DIR)/known_failing.list
VERILATOR_TIMES := dv/verilator/test_times.list
VERILATOR_SOURCES := $(shell find rtl dv/tb dv/unit dv/verilator -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt' \))
VERILATOR_BENCHES := $(sort $(shell awk '!/^[[:space:]]*(\#|$$)/ && NF >= 4 { print $$2 ":" $$3 }' $(TEST_LIST)))
VERILATOR_TEST_BENCH = $(shell awk -v name=$(VERILATOR_TEST) '$$1 == name { print $$2 ":" $$3 }' $(TEST_LIST))
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_FLAGS := --coverage-line
COVERAGE_LIST := dv/verilator/coverage.list
COVERAGE_TEST_LIST := $(COVERAGE_DIR)/tests.list

# Model of a file list and top, FOLDER and LIST:TOP
verilator_model = $(1)/$(basename $(notdir $(firstword $(subst :, ,$(2)))))/V$(lastword $(subst :, ,$(2)))

# Rule for one model, FOLDER, LIST:TOP and extra options
define verilator_model_rule
$(call verilator_model,$(1),$(2)): $(firstword $(subst :, ,$(2))) $$(VERILATOR_SOURCES)
	+@VERILATOR_CXX_OPT='$$(VERILATOR_CXX_OPT)' dv/verilator/build_model.sh $(1) $(subst :, ,$(2)) $$(VERILATOR_FLAGS) $(3)
endef

VERILATOR_MODELS := $(foreach bench,$(VERILATOR_BENCHES),$(call verilator_model,$(VERILATOR_DIR)/models,$(bench)))
# Coverage takes only the tests of its own list, and builds models only for their benches
COVERAGE_BENCHES := $(sort $(shell awk 'NR == FNR { sub(/\#.*/, ""); if (NF) want[$$1] = 1; next } \
  { sub(/\#.*/, "") } NF >= 4 && ($$1 in want) { print $$2 ":" $$3 }' $(wildcard $(COVERAGE_LIST)) $(TEST_LIST)))
COVERAGE_MODELS := $(foreach bench,$(COVERAGE_BENCHES),$(call verilator_model,$(COVERAGE_DIR)/models,$(bench)))
$(foreach bench,$(VERILATOR_BENCHES),$(eval $(call verilator_model_rule,$(VERILATOR_DIR)/models,$(bench),)))
$(foreach bench,$(COVERAGE_BENCHES),$(eval $(call verilator_model_rule,$(COVERAGE_DIR)/models,$(bench),$(COVERAGE_FLAGS))))

# Known failures of the Verilator runs: those of every simulator, then those of Verilator alone
# Join them with awk, which ends every file's last line, so that no two entries run together
$(VERILATOR_KNOWN_FAILING): $(KNOWN_FAILING) dv/verilator/known_failing.list
	@mkdir -p $(@D)
	@awk 1 $^ > $@

# Keep building past a model that fails, so that the tests of the others still run
verilator-models:
	@start=$$(date +%s); status=0; \
	$(MAKE) -k -s --no-print-directory -j$(JOBS) $(VERILATOR_MODELS) || status=$$?; \
	echo "verilator: $(words $(VERILATOR_MODELS)) models in $$(( $$(date +%s) - start )) s"; \
	exit $$status

# One test of the list in Verilator, TEST=name (smoke by default)
test-verilator: $(VERILATOR_KNOWN_FAILING)
	@test -n "$(VERILATOR_TEST_BENCH)" || { echo "error: $(VERILATOR_TEST) is not a test in $(TEST_LIST)" >&2; exit 1; }
	@$(MAKE) -s --no-print-directory -j$(JOBS) $(call verilator_model,$(VERILATOR_DIR)/models,$(VERILATOR_TEST_BENCH))
	@VERILATOR_CPU_LIMIT=$(VERILATOR_CPU_LIMIT) TEST_COMMAND='$(VERILATOR_RUN) $(VERILATOR_DIR)/models' $(TEST_RUNNER) --list $(TEST_LIST) \
	  --known $(VERILATOR_KNOWN_FAILING) --out $(VERILATOR_DIR)/test --jobs 1 --timeout $(VERILATOR_TIMEOUT) $(VERILATOR_TEST)

# Every test of the list in Verilator, the longest of the last run first
# Keep the model build apart from the runs, because make -n still runs a line that calls make
test-verilator-all: $(VERILATOR_KNOWN_FAILING)
	@rm -f $(VERILATOR_DIR)/models.failed
	@$(MAKE) -s --no-print-directory verilator-models || touch $(VERILATOR_DIR)/models.failed
	@status=0; \
	[ ! -f $(VERILATOR_DIR)/models.failed ] || status=1; \
	VERILATOR_CPU_LIMIT=$(VERILATOR_CPU_LIMIT) TEST_COMMAND='$(VERILATOR_RUN) $(VERILATOR_DIR)/models' $(TEST_RUNNER) --list $(TEST_LIST) \
	  --known $(VERILATOR_KNOWN_FAILING) --out $(VERILATOR_DIR)/test --jobs $(JOBS) --timeout $(VERILATOR_TIMEOUT) \
	  $$(dv/verilator/order_tests.sh $(TEST_LIST) $(VERILATOR_DIR)/test $(VERILATOR_TIMES)) || status=$$?; \
	exit $$status

# Line and branch coverage of the tests of the coverage list, merged and summed up per unit,
# with the requirement's cover points that the tests print
COVERAGE_MINIMUM := 90

# Keep the lines of the test list that the coverage list names, and fail on a name it lacks
$(COVERAGE_TEST_LIST): $(COVERAGE_LIST) $(TEST_LIST)
	@mkdir -p $(@D)
	@awk 'NR == FNR { sub(/#.*/, ""); if (NF) { want[$$1] = 1; order[++count] = $$1 }; next } \
	  { line = $$0; sub(/#.*/, "") } NF >= 4 && ($$1 in want) { print line; found[$$1] = 1 } \
	  END { status = 0; for (i = 1; i <= count; i++) if (!(order[i] in found)) { \
	    print "error: $(COVERAGE_LIST) names " order[i] ", which is not in $(TEST_LIST)" > "/dev/stderr"; status = 1 } \
	    if (count == 0) { print "error: $(COVERAGE_LIST) names no test" > "/dev/stderr"; status = 1 } \
	    exit status }' $(COVERAGE_LIST) $(TEST_LIST) > $@.new
	@mv $@.new $@

coverage-models:
	@start=$$(date +%s); status=0; \
	$(MAKE) -k -s --no-print-directory -j$(JOBS) $(COVERAGE_MODELS) || status=$$?; \
	echo "coverage: $(words $(COVERAGE_MODELS)) models in $$(( $$(date +%s) - start )) s"; \
	exit $$status

coverage: $(VERILATOR_KNOWN_FAILING) $(COVERAGE_TEST_LIST)
	@mkdir -p $(COVERAGE_DIR)
	@rm -f $(COVERAGE_DIR)/models.failed
	@$(MAKE) -s --no-print-directory coverage-models || touch $(COVERAGE_DIR)/models.failed
	@status=0; \
	[ ! -f $(COVERAGE_DIR)/models.failed ] || status=1; \
	rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/test; \
	VERILATOR_CPU_LIMIT=$(VERILATOR_CPU_LIMIT) VERILATOR_COVERAGE_DIR=$(COVERAGE_DIR)/data TEST_COMMAND='$(VERILATOR_RUN) $(COVERAGE_DIR)/models' \
	  $(TEST_RUNNER) --list $(COVERAGE_TEST_LIST) --known $(VERILATOR_KNOWN_FAILING) --out $(COVERAGE_DIR)/test \
	  --jobs $(JOBS) --timeout $(VERILATOR_TIMEOUT) \
	  $$(dv/verilator/order_tests.sh $(COVERAGE_TEST_LIST) $(VERILATOR_DIR)/test $(VERILATOR_TIMES)) || status=$$?; \
	echo "coverage: merging $$(ls $(COVERAGE_DIR)/data | wc -l) coverage files"; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat || status=$$?; \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat > /dev/null || status=$$?; \
	dv/verilator/coverage_summary.py --exclusions dv/verilator/coverage_exclusions.txt \
	  --tests $(COVERAGE_DIR)/test --cover-points dv/tb/fxn_tb_cover.svh --missed $(COVERAGE_DIR)/missed.txt \
	  --minimum $(COVERAGE_MINIMUM) $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/summary.txt || status=$$?; \
	cat $(COVERAGE_DIR)/summary.txt; \
	echo "coverage: summary in $(COVERAGE_DIR)/summary.txt, lines and branches not hit in $(COVERAGE_DIR)/missed.txt, annotated sources in $(COVERAGE_DIR)/annotated"; \
	exit $$status

# Structural checks of the whole design in the synthesis front end
elab: check-design $(DESIGN_FLAT)
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(TOP)"
	@$(ELAB_LINT) > $(BUILD)/elab/elab.log 2>&1 || { cat $(BUILD)/elab/elab.log; exit 1; }
	@cat $(BUILD)/elab/elab.log
	@echo "elab: clean"

# Mutants of the units listed in dv/mutants/units.enabled, or MUTANTS="m1 m2" for some rows
mutants:
	@MUTANT_JOBS=$${MUTANT_JOBS:-$(JOBS)} dv/mutants/run.sh $(MUTANTS)

# Property proofs of units at small sizes, or FORMAL_JOBS=lock:order for some
formal:
	@FORMAL_OUT=$(BUILD)/formal formal/run.sh $(subst $(comma), ,$(FORMAL_JOBS))

# Lock protocol and lock pipeline models, outside CI
model:
	@model/run.sh $(BUILD)/model

# Full design synthesis
synth: check-design $(SYNTH_FLAT)
	@mkdir -p $(BUILD)/synth
	@$(SYNTH_FULL)

# One unit through synthesis, layout and equivalence, outside CI
pnr: check-design
	@test -n "$(UNIT)" || { echo "error: give a unit, for example make pnr UNIT=fxn_rate" >&2; exit 1; }
	@$(PNR_UNIT)

# One line a unit from the layouts under build/pnr
pnr-report:
	@python3 syn/pnr_report.py --rtl rtl --pnr $(BUILD)/pnr

# A synthesized netlist from unknown state through reset, UNIT=name or the whole block
gate-reset:
	@test -f $(GATE_NETLIST) || { echo "error: $(GATE_NETLIST) is missing, run make synth or make pnr first" >&2; exit 1; }
	@$(GATE_RESET)

# One top-level test on the synthesized netlist of the whole block, TEST=smoke by default
gate-test:
	@test -f $(BUILD)/synth/$(TOP).v || { echo "error: $(BUILD)/synth/$(TOP).v is missing, run make synth first" >&2; exit 1; }
	@$(GATE_TEST)

clean:
	rm -rf $(BUILD)
