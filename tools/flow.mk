# Tool commands of the flow
#
# The Makefile includes this file and names the tools only through these
# variables. JOBS and CLOCK_GATE_MODULE come from the Makefile.

# Simulator
SIM := poppy
# One thread per run, because the test runner already runs one test per core.
# A run ends at its 100th error: a failed assertion is an error, and a design
# broken in every cycle otherwise writes gigabytes of log until its time limit.
SIM_FLAGS := --timescale 1ns/1ps --threads 1 --build-threads 1 --stop-after-errors 100
# Run by dv/run_tests.sh, which sets the TEST_* variables
# A test with TEST_RANDOM_INIT set starts that module from random two-state values.
SIM_RUN = $(SIM) sim $(SIM_FLAGS) -f "$$TEST_FILES" --top "$$TEST_TOP" --seed "$$TEST_SEED" \
  $${TEST_RANDOM_INIT:+--two-state=random:$$TEST_SEED --two-state-module $$TEST_RANDOM_INIT} $$TEST_ARGS
# Elaboration alone, used to build a mutant copy before its test runs
SIM_BUILD = $(SIM) elab $(SIM_FLAGS) -f "$$TEST_FILES" --top "$$TEST_TOP"
# Gate-level simulation on the kit's cell models, without their timing
GATE_SIM_FLAGS := -nospecify
GATE_SIM_RUN = $(SIM_RUN) $(GATE_SIM_FLAGS)

# Elaboration check
# Without --rules chip and --no-latches the check passes latches, loops,
# undriven and multiply driven nets, so neither may be dropped.
ELAB := gatesyn
ELAB_FLAGS := --rules chip --no-latches
elab_command = $(ELAB) lint --top $(2) $(ELAB_FLAGS) \
  $(if $(CLOCK_GATE_MODULE),--blackbox $(CLOCK_GATE_MODULE)) -f $(1)

# Synthesis and timing, by tools/synth.sh and tools/synth.tcl
# Arguments: top, file list, constraints, output folder, and optionally a
# folder for the inner stages that guide the equivalence checker. The
# libraries and LEF files come from SYNTH_LIBS and SYNTH_LEFS of the Makefile.
SYNTH := gatesyn
synth_command = SYNTH_TOP=$(1) SYNTH_FILES=$(2) SYNTH_SDC=$(3) SYNTH_OUT=$(4) SYNTH_STAGES=$(5) \
  SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_LEFS='$(SYNTH_LEFS)' SYNTH_THREADS=$(JOBS) SYNTH=$(SYNTH) \
  bash tools/synth.sh

# Router, run by the stock flow as its OPENROAD_EXE
ROUTER := laypnr
ROUTER_EXE = $(shell command -v $(ROUTER))
# Variables that make pnr passes to the stock flow
# The hook repairs hold once more on extracted wires after detailed routing.
ROUTER_FLOW_VARS = OPENROAD_EXE=$(ROUTER_EXE) POST_DETAIL_ROUTE_TCL=$(abspath tools/pnr_post_route.tcl)

# Equivalence
EQUIV := eqcheck
equiv_command = $(EQUIV) --config $(1)

# Netlist against RTL, by tools/equiv.sh
# Arguments: name, netlist, stages of its synthesis, cells without logic to
# drop. The top, file list, libraries and clocks come from EQUIV_TOP,
# EQUIV_FILES, EQUIV_LIBS and EQUIV_CLOCKS of the Makefile.
equiv_netlist = EQUIV_TOP=$(EQUIV_TOP) EQUIV_FILES=$(EQUIV_FILES) EQUIV_LIBS='$(EQUIV_LIBS)' \
  EQUIV_CLOCKS='$(EQUIV_CLOCKS)' EQUIV_DIR=$(EQUIV_DIR) EQUIV_BUDGET=$(EQUIV_BUDGET) \
  EQUIV_MEMORY=$(EQUIV_MEMORY) EQUIV_THREADS=$(EQUIV_THREADS) \
  EQUIV_STAGES=$(3) EQUIV_PHYSICAL='$(4)' EQUIV_GOLDEN_NETLIST=$(5) JOBS=$(JOBS) \
  bash tools/equiv.sh $(1) $(2)

# Tools that make lint, elab and test need
FLOW_CI_TOOLS := $(SIM) $(ELAB)

# Equivalence proofs of mutants, run by formal/mutants/prove.sh
MUTANT_PROOF = JOBS=$(JOBS) bash tools/mutant_proof.sh
