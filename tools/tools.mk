# Tool command lines

# The stock OpenROAD-flow-scripts install gives FLOW_HOME in the environment
FLOW_CHECK = test -d "$(FLOW_HOME)/platforms/asap7" || { echo "error: FLOW_HOME does not name an OpenROAD-flow-scripts flow folder" >&2; exit 1; }
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_WC_LIBS := $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACRO_LIBS := $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
                    $(ASAP7_LIB_DIR)/fakeram_256x64.lib \
                    $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
ASAP7_DONT_USE := '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'

# Simulator, one thread a test because tests run side by side, and one thread for the
# simulator's own code builds, which otherwise run beside the simulation and about doubled a
# test's CPU time (random_pi on seed 19 took 125 CPU seconds with them and 64 without). The
# tests of a bench share one cache entry, which stores the compiled code of its first runs. A
# run ends at its first error, because a fault that fails an assertion every cycle would
# otherwise fill the log and slow the run far past its cycle budget.
SIM_CACHE := $(abspath $(BUILD))/sim_cache
SIM_TEST := poppy sim --threads 1 --build-threads 1 --stop-after-errors 1 --cache $(SIM_CACHE)
SIM_ELAB := poppy elab
TEST_RUNNER := tools/run_tests.sh

# Clear the cache's slow markers, because one left by an earlier run makes every later run of
# its design compile from scratch
SIM_PREPARE = mkdir -p $(SIM_CACHE) && rm -f $(SIM_CACHE)/*.slow

# Structural lint in the synthesis front end
ELAB_LINT = gatesyn lint --top $(TOP) --rules chip --no-latches -f $(DESIGN_FLAT)

# Full design synthesis at the slow corner
SYNTH_FULL = $(FLOW_CHECK); gatesyn --top $(TOP) \
  $(foreach lib,$(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS),--lib $(lib)) \
  $(foreach cell,$(ASAP7_DONT_USE),--dont-use $(cell)) \
  --sdc syn/fxn.sdc --reset rst_n --same-polarity --threads $(JOBS) \
  --stat $(BUILD)/synth/cells.txt \
  -o $(BUILD)/synth/$(TOP).v -f $(SYNTH_FLAT) 2>&1 | tee $(BUILD)/synth/synth.log

# Unit layout: synthesis from the flow variables, the router in the stock flow, then equivalence
PNR_DIR = $(abspath $(BUILD))/pnr/$(UNIT)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) UNIT=$(UNIT) FXN_ROOT=$(CURDIR) \
  WORK_HOME=$(PNR_DIR) OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(JOBS)
PNR_UNIT = $(FLOW_CHECK); tools/pnr_unit.sh $(UNIT) $(PNR_DIR) '$(PNR_FLOW)' $(JOBS)

# Netlist through reset from unknown state
GATE_RESET = $(FLOW_CHECK); tools/gate_reset.sh $(GATE_TOP) $(GATE_NETLIST) $(BUILD)/gate/$(GATE_TOP)

# One top-level test on the whole block's netlist
GATE_TEST = $(FLOW_CHECK); tools/gate_test.sh $(or $(TEST),smoke) $(BUILD)/synth/$(TOP).v $(BUILD)/gate/test

# Commands that CI checks for
TOOL_COMMANDS := poppy gatesyn
