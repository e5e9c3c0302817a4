# Groix-MTC

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := all

BUILD_DIR ?= build
BUILDS ?= large small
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
VERILATOR_RUN = verilator --binary --timing --assert -j $(JOBS) --timescale 1ns/1ps \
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
# One build per file list and top, shared by its tests. Builds and tests run
# in one make pool of JOBS jobs, each test as soon as its build is done, and
# the report is written after a failure too. A test may take up to
# COVERAGE_TIMEOUT seconds under coverage. COVERAGE_KNOWN names a list of
# known misses, each with its reason; without it every miss fails.
COVERAGE_DIR = $(BUILD_DIR)/coverage
COVERAGE_TARGET := 90
COVERAGE_TIMEOUT ?= 1200
COVERAGE_KNOWN ?=

coverage:
	@rm -rf $(COVERAGE_DIR)/tests $(COVERAGE_DIR)/runner
	@status=0; start=$$SECONDS; \
	bash dv/coverage.sh list $(TEST_LIST) $(COVERAGE_DIR)/coverage.list; \
	bash dv/coverage.sh schedule $(COVERAGE_DIR)/coverage.list $(COVERAGE_DIR); \
	TEST_TIMEOUT=$(COVERAGE_TIMEOUT) $(MAKE) --no-print-directory -k -j $(JOBS) \
	  -f $(COVERAGE_DIR)/schedule.mk all || status=1; \
	COVERAGE_TARGET=$(COVERAGE_TARGET) COVERAGE_KNOWN=$(COVERAGE_KNOWN) \
	  bash dv/coverage.sh report $(COVERAGE_DIR) || status=1; \
	echo "== coverage: $$((SECONDS - start)) s on $(JOBS) jobs"; \
	exit $$status

model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD_DIR))/model

# Full-length measurements of the performance targets, outside CI
PERF_TESTS ?= gx_top_isolation_full_large gx_top_zipf_full_one_large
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

synth:
	$(call synth_command,$(SYNTH_TOP),$(SYNTH_FILES),$(SYNTH_SDC),$(SYNTH_DIR))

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
# JOBS at a time, and a task that times out or stays undecided fails.
FORMAL_JOBS ?= epoch-prove frontend-bound wdrr-share512 wdrr-share2048 stack-prove \
  wdrr-share0 migrate-bmc frontend-bmc epoch-cover stack-cover wdrr-cover0 wdrr-cover512 \
  migrate-cover frontend-cover frontend-boundcover
FORMAL_DIR = $(abspath $(BUILD_DIR))/formal

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_DIR)
	$(MAKE) --no-print-directory -j$(JOBS) $(addprefix formal-,$(FORMAL_JOBS))
	@echo "== formal: $(words $(FORMAL_JOBS)) tasks passed"

# Yosys's ABC can hang with a long TMPDIR, so the proofs use /tmp. A task
# passes only on its exit status and its PASS line both, so that a crash of
# Yosys in the model build can never pass.
formal-%:
	@mkdir -p $(FORMAL_DIR)
	@echo "== formal $*: started"
	@cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/$* gx_$(word 1,$(subst -, ,$*)).sby \
	  $(word 2,$(subst -, ,$*)) >$(FORMAL_DIR)/$*.log 2>&1 \
	  && grep -q 'DONE (PASS, rc=0)' $(FORMAL_DIR)/$*.log || { \
	  grep -E 'summary|DONE|ERROR' $(FORMAL_DIR)/$*.log | tail -n 20; \
	  echo "== formal $*: failed, log in $(FORMAL_DIR)/$*.log"; exit 1; }
	@grep -E 'summary: (Elapsed clock|  )|DONE' $(FORMAL_DIR)/$*.log | sed 's/^SBY [0-9:]* \[[^]]*\] /  /'
	@echo "== formal $*: passed"
