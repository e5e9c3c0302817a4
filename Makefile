# Groix-MTC

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := all

BUILD_DIR ?= build
BUILDS ?= large small layout
TEST_LIST ?= dv/tests.list
JOBS ?= 2
CLOCK_GATE_MODULE ?=

# File list and top of each build, overridable as FILES_<build> and TOP_<build>
files_of = $(or $(FILES_$(1)),rtl/gx_top_$(1).f)
top_of = $(or $(TOP_$(1)),gx_top_$(1))

include tools/flow.mk

# Lint
# Waivers, one line of reason each (more in rtl/gx_lint.vlt):
# SYNCASYNCNET: the disable iff of every assertion reads rst_n outside the flops.
# useless-cast: width casts in parameterized code are identities in some builds.
LINT_WAIVERS := -Wno-SYNCASYNCNET rtl/gx_lint.vlt
VERILATOR_LINT = verilator --lint-only -Wall $(LINT_WAIVERS)
SLANG_LINT = slang -Wextra -Werror -Wno-useless-cast

# Tests on Verilator, built into TEST_DIR
# The testbench mixes widths on purpose, so warnings do not stop the build, as
# in make coverage. make lint holds the RTL to -Wall.
VERILATOR_RUN = verilator --binary --timing --assert -Wno-fatal -j $(JOBS) --timescale 1ns/1ps \
  -f "$$TEST_FILES" --top-module "$$TEST_TOP" -Mdir "$$TEST_DIR/obj" -o simv \
  >"$$TEST_DIR/build.log" 2>&1 || { cat "$$TEST_DIR/build.log"; exit 1; }; \
  "$$TEST_DIR/obj/simv" +verilator+seed+"$$TEST_SEED" $$TEST_ARGS

CI_TOOLS = verilator verilator_coverage slang sby yosys $(FLOW_CI_TOOLS)

# Stop when a build has no file list yet
require_files = @test -f $(call files_of,$(1)) || { \
  echo "error: build $(1) has no file list $(call files_of,$(1))" >&2; exit 1; }

.PHONY: all lint elab test test-verilator coverage model perf synth check-tools clean

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(call require_files,$*)
	@echo "== lint $*: verilator"
	$(VERILATOR_LINT) --top-module $(call top_of,$*) -f $(call files_of,$*)
	@echo "== lint $*: slang"
	$(SLANG_LINT) --top $(call top_of,$*) -f $(call files_of,$*)
	@echo "== lint $*: clean"

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(call require_files,$*)
	@mkdir -p $(BUILD_DIR)/elab
	@echo "== elab $*"
	$(call elab_command,$(call files_of,$*),$(call top_of,$*)) 2>&1 | tee $(BUILD_DIR)/elab/$*.log
	@echo "== elab $*: clean"

test:
	SIM_COMMAND='$(SIM_RUN)' bash dv/run_tests.sh $(TEST_LIST) $(BUILD_DIR)/sim

test-verilator:
	SIM_COMMAND='$(VERILATOR_RUN)' bash dv/run_tests.sh $(TEST_LIST) $(BUILD_DIR)/verilator

# Line and branch coverage on Verilator
# The builds of dv/coverage_builds.tsv are instrumented, one per file list and
# top, and shared by their tests. COVERAGE_ALL=1 runs every test of the list.
# Builds and tests run in one make pool of JOBS jobs, each test as soon as its
# build is done. A test of the known list fails its target in the pool too, so
# the pool's status is not used, and the report checks every test. A test may
# take up to COVERAGE_TIMEOUT seconds under coverage. COVERAGE_KNOWN names a
# list of known misses, each with its reason; without it every miss fails.
COVERAGE_DIR = $(BUILD_DIR)/coverage
COVERAGE_TARGET := 90
COVERAGE_TIMEOUT ?= 1200
COVERAGE_KNOWN ?=
COVERAGE_ALL ?=

coverage:
	@rm -rf $(COVERAGE_DIR)/tests $(COVERAGE_DIR)/runner
	@status=0; start=$$SECONDS; \
	COVERAGE_ALL=$(COVERAGE_ALL) bash dv/coverage.sh list $(TEST_LIST) $(COVERAGE_DIR)/coverage.list; \
	bash dv/coverage.sh schedule $(COVERAGE_DIR)/coverage.list $(COVERAGE_DIR); \
	TEST_TIMEOUT=$(COVERAGE_TIMEOUT) $(MAKE) --no-print-directory -k -j $(JOBS) \
	  -f $(COVERAGE_DIR)/schedule.mk all || true; \
	COVERAGE_TARGET=$(COVERAGE_TARGET) COVERAGE_KNOWN=$(COVERAGE_KNOWN) \
	  bash dv/coverage.sh report $(COVERAGE_DIR) || status=1; \
	echo "== coverage: $$((SECONDS - start)) s on $(JOBS) jobs"; \
	exit $$status

model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD_DIR))/model

# Full-length measurements of the performance targets, outside CI
# gx_top_zipf_full_large checks the Zipf target with every host at full size
# and runs for about two hours.
PERF_TESTS ?= gx_top_isolation_full_large gx_top_zipf_full_one_large gx_top_zipf_full_large
PERF_TIMEOUT ?= 14400

perf:
	TEST_TIMEOUT=$(PERF_TIMEOUT) TESTS='$(PERF_TESTS)' SIM_COMMAND='$(SIM_RUN)' \
	  bash dv/run_tests.sh dv/tests/top.list $(BUILD_DIR)/perf

# Synthesis
# The large build at the slow corner, with the RAM wrappers on the PDK's
# macros. Set SYNTH_TOP to a unit (gx_chan, gx_migrate and so on) to
# synthesize it alone under the same constraints.
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_TOP ?= gx_top_large
SYNTH_FILES ?= syn/gx_top_large.f
SYNTH_SDC ?= syn/gx_top.sdc
SYNTH_CELLS := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
# Cell libraries first, since the first library sets the units
SYNTH_LIBS = $(SYNTH_CELLS:%=$(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_%) \
  $(SYNTH_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
SYNTH_LEFS = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
  $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef $(SYNTH_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
SYNTH_DIR = $(BUILD_DIR)/synth/$(SYNTH_TOP)
# Set to a folder to keep the inner stages of synthesis for an equivalence proof
SYNTH_STAGES ?=

synth:
	$(call synth_command,$(SYNTH_TOP),$(SYNTH_FILES),$(SYNTH_SDC),$(SYNTH_DIR),$(SYNTH_STAGES))

# Gate-level checks of the layout build
# One synthesis run gives the netlist for simulation and the stages that
# guide its equivalence proof.
GATE_TOP := gx_top_layout
GATE_FILES := syn/gx_top_layout.f
GATE_DIR = $(BUILD_DIR)/gate
GATE_NETLIST = $(GATE_DIR)/synth/$(GATE_TOP).v
GATE_STAGES = $(GATE_DIR)/synth/stages
GATE_TEST ?= main
GATE_TIMEOUT ?= 14400
GATE_CELL_MODELS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v

# Write a file list of a testbench list, the cell models and the netlist
# Arguments: testbench file list, netlist, output file list.
gate_file_list = mkdir -p $(dir $(3)); \
  { echo '-f $(1)'; printf '%s\n' $(GATE_CELL_MODELS) $(2); } >$(3)

.PHONY: gate-synth gate-sim gate-reset equiv equiv-synth equiv-routed

$(GATE_NETLIST): $(wildcard rtl/*.sv rtl/*.f) $(GATE_FILES) $(SYNTH_SDC) tools/synth.sh tools/synth.tcl
	$(call synth_command,$(GATE_TOP),$(GATE_FILES),$(SYNTH_SDC),$(GATE_DIR)/synth,$(GATE_STAGES))

gate-synth: $(GATE_NETLIST)

# Run one top-level test on the RTL and on the netlist
# Both runs have the test's name, so they get one seed, and the testbench must
# print the same lines in both, cycle for cycle.
GATE_TEST_NAME = gx_top_$(GATE_TEST)_layout
testbench_lines = grep -E '^\[[0-9]+\] |^cover |^[0-9]+ passed, [0-9]+ failed' $(1)

gate-sim: $(GATE_NETLIST)
	@$(call gate_file_list,dv/tb/gate_layout.f,$(GATE_NETLIST),$(GATE_DIR)/sim/files.f)
	@echo "$(GATE_TEST_NAME) dv/tb/top_layout.f tb +test=$(GATE_TEST)" >$(GATE_DIR)/sim/rtl.list
	@echo "$(GATE_TEST_NAME) $(GATE_DIR)/sim/files.f tb +test=$(GATE_TEST)" >$(GATE_DIR)/sim/netlist.list
	@echo "== gate-sim: $(GATE_TEST) on the RTL"
	SIM_COMMAND='$(SIM_RUN)' bash dv/run_tests.sh $(GATE_DIR)/sim/rtl.list $(GATE_DIR)/sim/rtl
	@echo "== gate-sim: $(GATE_TEST) on the netlist $(GATE_NETLIST)"
	SIM_COMMAND='$(GATE_SIM_RUN)' TEST_TIMEOUT=$(GATE_TIMEOUT) \
	  bash dv/run_tests.sh $(GATE_DIR)/sim/netlist.list $(GATE_DIR)/sim/netlist
	@echo "== gate-sim: compare the two runs"
	@diff <($(call testbench_lines,$(GATE_DIR)/sim/rtl/$(GATE_TEST_NAME)/run.log)) \
	  <($(call testbench_lines,$(GATE_DIR)/sim/netlist/$(GATE_TEST_NAME)/run.log)) \
	  >$(GATE_DIR)/sim/compare.diff || { head -n 20 $(GATE_DIR)/sim/compare.diff; \
	  echo "error: the netlist run differs from the RTL run" >&2; exit 1; }
	@echo "== gate-sim: $$($(call testbench_lines,$(GATE_DIR)/sim/rtl/$(GATE_TEST_NAME)/run.log) | wc -l) lines alike"

# Start the netlist from unknown values, and check its control outputs after reset
gate-reset: $(GATE_NETLIST)
	@$(call gate_file_list,dv/tb/reset_x_layout.f,$(GATE_NETLIST),$(GATE_DIR)/reset/files.f)
	@echo "gx_reset_x_layout $(GATE_DIR)/reset/files.f gx_reset_x_tb" >$(GATE_DIR)/reset/tests.list
	SIM_COMMAND='$(GATE_SIM_RUN)' TEST_TIMEOUT=$(GATE_TIMEOUT) \
	  bash dv/run_tests.sh $(GATE_DIR)/reset/tests.list $(GATE_DIR)/reset

# Equivalence of the layout build's netlists with its RTL
# equiv-synth proves the synthesized netlist equal to the RTL. equiv-routed
# proves the routed netlist equal, register by register, to the synthesized
# netlist that the router started from, which must be the one of equiv-synth,
# byte for byte. The routed netlist is the one that make pnr copies to
# build/pnr/final, or any other given as ROUTED_NETLIST with the router's input
# as ROUTED_SOURCE. The fill, decap and tap cells of the platform carry no
# logic and are dropped where it holds them.
EQUIV_TOP = $(GATE_TOP)
EQUIV_FILES = $(GATE_FILES)
EQUIV_LIBS = $(SYNTH_LIBS)
EQUIV_CLOCKS := clk
EQUIV_DIR = $(abspath $(GATE_DIR))/equiv
EQUIV_BUDGET ?= 7200
# A memory limit in GB and a thread count for a loaded machine, unset by default
EQUIV_MEMORY ?=
EQUIV_THREADS ?=
ROUTED_NETLIST ?= $(BUILD_DIR)/pnr/final/$(GATE_TOP).v
ROUTED_SOURCE ?= $(BUILD_DIR)/pnr/synth/$(GATE_TOP).v
ROUTED_PHYSICAL_CELLS := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R \
  DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R \
  DECAPx10_ASAP7_75t_R

equiv: equiv-synth equiv-routed

equiv-synth: $(GATE_NETLIST)
	$(call equiv_netlist,synth,$(GATE_NETLIST),$(GATE_STAGES))

equiv-routed: $(GATE_NETLIST)
	@test -f "$(ROUTED_NETLIST)" || { echo "error: no routed netlist $(ROUTED_NETLIST), run make pnr" >&2; exit 1; }
	@cmp -s "$(ROUTED_SOURCE)" "$(GATE_NETLIST)" || { echo "error: the router did not start from $(GATE_NETLIST) ($(ROUTED_SOURCE) differs or is missing)" >&2; exit 1; }
	$(call equiv_netlist,routed,$(ROUTED_NETLIST),,$(ROUTED_PHYSICAL_CELLS),$(GATE_NETLIST))

# Layout
# The layout build is synthesized, then placed and routed by the stock flow
# with the settings of syn/config.mk. The routed netlist and its constraints
# are copied to $(PNR_DIR)/final, and the check of the routed design ends the
# run. Each run starts from an empty folder, because the flow redoes every
# step of a new call anyway.
PNR_TOP := gx_top_layout
PNR_FILES := syn/gx_top_layout.f
PNR_CORNERS := WC BC
PNR_DIR = $(BUILD_DIR)/pnr
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_TOP)/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/$(PNR_TOP)/base
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(abspath $(PNR_DIR)) \
  NUM_CORES=$(JOBS) SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/synth/$(PNR_TOP).v) $(ROUTER_FLOW_VARS)

.PHONY: pnr pnr-check

pnr:
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	@echo "== pnr: synthesis of $(PNR_TOP)"
	$(call synth_command,$(PNR_TOP),$(PNR_FILES),$(SYNTH_SDC),$(PNR_DIR)/synth)
	@echo "== pnr: layout flow on $(JOBS) cores, log in $(PNR_DIR)/flow.log"
	@start=$$SECONDS; \
	$(PNR_FLOW) finish 2>&1 | tee $(PNR_DIR)/flow.log | grep --line-buffered '^Running ' | sed -u 's/^/   /' \
	  || { tail -n 40 $(PNR_DIR)/flow.log; echo "== pnr: the flow failed" >&2; exit 1; }; \
	echo "== pnr: flow done in $$((SECONDS - start)) s"
	@mkdir -p $(PNR_DIR)/final
	cp $(PNR_RESULTS)/6_final.v $(PNR_DIR)/final/$(PNR_TOP).v
	cp $(PNR_RESULTS)/6_final.sdc $(PNR_DIR)/final/$(PNR_TOP).sdc
	cp $(PNR_RESULTS)/6_final.def $(PNR_DIR)/final/$(PNR_TOP).def
	$(MAKE) --no-print-directory pnr-check

pnr-check:
	python3 syn/check_layout.py $(PNR_REPORTS) $(PNR_RESULTS) --top $(PNR_TOP) --corners $(PNR_CORNERS)

check-tools:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; \
	  echo "found $$tool: $$(command -v $$tool)"; \
	done

clean:
	rm -rf $(BUILD_DIR)

# Mutants on copies of the RTL
# A mutant that breaks the build must never count as a kill, so every copy is
# built before its test runs. The build uses the simulator's own elaboration
# where tools/flow.mk defines SIM_BUILD, and slang until then.
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_UNITS ?=
MUTANT_BUILD = $(or $(SIM_BUILD),slang --timescale 1ns/1ps -q -f "$$TEST_FILES" --top "$$TEST_TOP")

.PHONY: mutants mutant-proofs

mutants:
	SIM_COMMAND='$(SIM_RUN)' MUTANT_BUILD_COMMAND='$(MUTANT_BUILD)' MUTANT_UNITS='$(MUTANT_UNITS)' \
	  bash dv/mutants/run.sh $(MUTANT_TABLE) $(BUILD_DIR)/mutants

# Equivalence proofs of the mutants that no test can kill
mutant-proofs:
	MUTANT_PROOF_COMMAND='$(MUTANT_PROOF)' bash formal/mutants/prove.sh $(BUILD_DIR)/mutant-proofs

# Formal proofs
# Each job names a file formal/gx_<unit>.sby and one of its tasks. Tasks run
# JOBS at a time, the longest first, and a task that runs out of time or
# stays undecided fails. The limit is processor time per process, so that a
# loaded machine does not fail a proof that still closes. The wall-clock
# timeout of each job file only catches a process that hangs. The bounded
# tasks frontend-bmc and frontend-tagbmc check what frontend-safe and
# frontend-tagsafe prove unbounded, so they run only when named.
FORMAL_JOBS ?= epoch-prove frontend-taglive wdrr-share512 frontend-tagsafe \
  frontend-tagboundcover frontend-tagcover wdrr-share2048 frontend-tagbound frontend-safe \
  migrate-prove stack-prove wdrr-share0 frontend-live frontend-bound epoch-cover stack-cover \
  wdrr-cover0 wdrr-cover512 migrate-cover migrate-bmc frontend-cover frontend-boundcover \
  frontend-livecover
FORMAL_CPU ?= 1200
FORMAL_DIR = $(abspath $(BUILD_DIR))/formal

# The grant bound of the bank arbiters runs apart from make formal, which
# has no room for it in the time CI gives the proofs.
FORMAL_BANK_JOBS ?= bank-prove bank-w13 bank-w23 bank-cover

.PHONY: formal formal-bank

formal:
	@mkdir -p $(FORMAL_DIR)
	$(MAKE) --no-print-directory -j$(JOBS) $(addprefix formal-,$(FORMAL_JOBS))
	@echo "== formal: $(words $(FORMAL_JOBS)) tasks passed"

formal-bank:
	@mkdir -p $(FORMAL_DIR)
	$(MAKE) --no-print-directory -j$(JOBS) $(addprefix formal-,$(FORMAL_BANK_JOBS))
	@echo "== formal-bank: $(words $(FORMAL_BANK_JOBS)) tasks passed"

# Yosys's ABC can hang with a long TMPDIR, so the proofs use /tmp. A task
# passes only on its exit status and its PASS line both, so that a crash of
# Yosys in the model build can never pass. Yosys crashes now and then in
# opt_dff -sat, so a task whose model build died on a signal runs again.
FORMAL_SBY = TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/$* gx_$(word 1,$(subst -, ,$*)).sby \
  $(word 2,$(subst -, ,$*)) >$(FORMAL_DIR)/$*.log 2>&1
# A crash of the model build is retried, up to FORMAL_ATTEMPTS runs in all.
# Since the copy buffer gained its second output stage, three to four model
# builds in eight crashed on the migration harness, so eight runs leave about
# one task in 250 to fail for the crash alone.
FORMAL_ATTEMPTS ?= 8
FORMAL_CRASH = '\] (base|prep|aig|smt2): finished \(returncode=-(6|11)\)'

formal-%:
	@mkdir -p $(FORMAL_DIR)
	@echo "== formal $*: started"
	@ulimit -t $(FORMAL_CPU); cd formal; status=0; $(FORMAL_SBY) || status=$$?; \
	  for attempt in $$(seq 2 $(FORMAL_ATTEMPTS)); do \
	  [ $$status -ne 0 ] && grep -qE $(FORMAL_CRASH) $(FORMAL_DIR)/$*.log || break; \
	  echo "  Yosys crashed in the model build, running $* again (attempt $$attempt)"; \
	  mv $(FORMAL_DIR)/$*.log $(FORMAL_DIR)/$*.crash$$attempt.log; status=0; \
	  $(FORMAL_SBY) || status=$$?; done; times >$(FORMAL_DIR)/$*.cpu; \
	  [ $$status -eq 0 ] && grep -q 'DONE (PASS, rc=0)' $(FORMAL_DIR)/$*.log || { \
	  grep -E 'summary|DONE|ERROR|signal' $(FORMAL_DIR)/$*.log | tail -n 20; \
	  echo "== formal $*: failed, log in $(FORMAL_DIR)/$*.log"; exit 1; }
	@grep -E 'summary: (Elapsed clock|  )|DONE' $(FORMAL_DIR)/$*.log | sed 's/^SBY [0-9:]* \[[^]]*\] /  /'
	@echo "  processor time (user, system): $$(tail -n 1 $(FORMAL_DIR)/$*.cpu)"
	@echo "== formal $*: passed"
