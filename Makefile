# Karnal-TM build and test targets
SHELL := /bin/bash

KRN_ROOT := $(abspath .)
export KRN_ROOT
export TMPDIR ?= /tmp

BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
VFLAGS := --binary -j $(JOBS) --assert --timing -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique -O2 --output-split 20000 \
          -MAKEFLAGS OPT_FAST=-O1 $(KRN_ROOT)/rtl/lint/verilator.vlt
RUNFLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED) $(COVERAGE_FILE)

# Line, branch and cover-property coverage in the unit builds and the small
# top-level build (COVERAGE=0 leaves it out). The large top-level build goes
# without, because instrumenting it adds more build time than CI can spare.
COVERAGE ?= 1
COVFLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user $(KRN_ROOT)/dv/coverage.vlt)

# A unit run writes coverage.dat in its own folder. A top-level run starts in
# the repository, so it is pointed at its run folder.
COVERAGE_FILE = $(if $(filter top-%,$@),+verilator+coverage+file+$(abspath $(BUILD))/top/$(call top_build,$*)/$*/coverage.dat)

UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))

# file list of a build. The reduced build takes the small list with its own define, so that
# no source file can be missing from it.
file_list = $(if $(filter reduced,$(1)),$(BUILD)/reduced.f,rtl/$(1).f)

.PHONY: all ci lint elab test unit top model formal mutants coverage clean print-top-tests pnr pnr-synth synth $(addprefix unit-,$(UNIT_TESTS))

all: lint elab test

$(BUILD)/reduced.f: rtl/small.f
	@mkdir -p $(@D)
	@sed 's/^+define+KRN_BUILD_SMALL$$/+define+KRN_BUILD_REDUCED/' $< > $@.tmp
	@grep -qx '+define+KRN_BUILD_REDUCED' $@.tmp || { echo "$@: no define line in $<"; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

# the CI command: lint, then elaboration, formal proofs, mutants and tests side by side
ci:
	@./scripts/ci.sh

# lint each shipped build with Verilator and slang
lint:
	@echo "lint: file lists"
	@diff <(grep -v '^+define+' rtl/small.f) rtl/large.f > /dev/null || \
	  { echo "lint: rtl/large.f and rtl/small.f do not list the same files"; exit 1; }
	@for b in large small; do \
	  echo "lint: verilator $$b"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f rtl/$$b.f --top-module krn_tm || exit 1; \
	  echo "lint: slang $$b"; \
	  slang -q -f rtl/$$b.f --top krn_tm || exit 1; \
	done
	@echo "lint: passed"

# elaborate each build in Yosys and check structure
elab:
	@for b in large small; do \
	  echo "elab: yosys $$b"; \
	  ./scripts/elab.sh $$b || exit 1; \
	done
	@echo "elab: passed"

# unit testbenches
unit: $(addprefix unit-,$(UNIT_TESTS))

# A unit folder can name other unit folders in a file called benches, whose
# testbench files are compiled with its own.
$(addprefix unit-,$(UNIT_TESTS)): unit-%:
	@builds=$$(cat dv/unit/$*/builds 2>/dev/null || echo large); \
	sources="$(wildcard dv/unit/$*/*.sv)"; \
	for other in $$(cat dv/unit/$*/benches 2>/dev/null); do \
	  [ -d dv/unit/$$other ] || { echo "unit-$*: no testbench folder dv/unit/$$other"; exit 1; }; \
	  sources="$$sources $$(ls dv/unit/$$other/*.sv)"; \
	done; \
	for b in $$builds; do \
	  dir=$(BUILD)/unit/$*/$$b; mkdir -p $$dir; \
	  macros=; [ "$${b%+macros}" = "$$b" ] || macros="+define+KRN_RAM_MACROS $(wildcard dv/macros/*.sv)"; \
	  echo "unit-$*: building the $$b build"; \
	  $(VERILATOR) $(VFLAGS) $(COVFLAGS) -f rtl/$${b%+macros}.f $$macros $$sources --top-module tb_$* \
	    -Mdir $$dir -o Vtb > $$dir/build.log 2>&1 || { tail -40 $$dir/build.log; exit 1; }; \
	  echo "unit-$*: running seed $(SEED) on the $$b build"; \
	  rm -f $$dir/coverage.dat; \
	  (cd $$dir && ./Vtb $(RUNFLAGS) | tee run.log; test $${PIPESTATUS[0]} -eq 0) || exit 1; \
	done

-include dv/tb/tests.mk

test:
	@./scripts/run_tests.sh

# merge the coverage left by make test and check it against the goals
coverage:
	@BUILD=$(BUILD) ./scripts/coverage.sh

model:
	@./scripts/run_models.sh

formal:
	@./scripts/run_formal.sh $(BUILD)

# deliberate one-line faults, each run against its test on a copy of the tree
mutants:
	@python3 scripts/mutants.py run

clean:
	rm -rf $(BUILD)

print-top-tests:
	@echo $(TOP_TESTS) $(TOP_LARGE_TESTS)

# layout of every wrapper of syn/pnr_units.txt one after another, or with UNIT of one of them,
# each in the build that the list gives it (PNR_BUILD overrides it), then the check of its reports
# (outside CI)
# Take UNIT from the command line only, so that a UNIT left in the shell cannot turn plain
# make pnr into a single layout.
UNIT =
FLOW_HOME ?= /opt/orfs/flow
pnr_listed_build = $(word 2,$(shell awk '$$1 == "$(1)"' syn/pnr_units.txt))
PNR_BUILD ?= $(or $(call pnr_listed_build,$(UNIT)),small)
PNR_CORES ?= $(JOBS)
PNR_PORT_BUDGET ?= 0.2
export FLOW_HOME
pnr:
ifeq ($(UNIT),)
	@BUILD=$(BUILD) PNR_CORES=$(PNR_CORES) UNITS= SYNTH_ONLY=0 CHECK_ONLY=0 ./scripts/pnr_units.sh
else
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: no OpenROAD-flow-scripts at FLOW_HOME=$(FLOW_HOME)"; exit 1; }
	@rm -rf $(BUILD)/pnr/$(UNIT)
	@mkdir -p $(BUILD)/pnr/$(UNIT)
	@echo "pnr: laying out $(UNIT) ($(PNR_BUILD) build) in $(BUILD)/pnr/$(UNIT)"
	@start=$$(date +%s); \
	  KRN_LAYOUT=1 KRN_PORT_BUDGET=$(PNR_PORT_BUDGET) $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(KRN_ROOT)/syn/config.mk \
	    DESIGN_NAME=$(UNIT) KRN_BUILD=$(PNR_BUILD) KRN_BLOCKS=1 NUM_CORES=$(PNR_CORES) \
	    WORK_HOME=$(abspath $(BUILD)/pnr/$(UNIT)) > $(BUILD)/pnr/$(UNIT)/flow.log 2>&1; \
	  status=$$?; \
	  echo $$status > $(BUILD)/pnr/$(UNIT)/status.txt; \
	  echo $$(( $$(date +%s) - start )) > $(BUILD)/pnr/$(UNIT)/seconds.txt; \
	  echo "pnr: flow finished with status $$status, log in $(BUILD)/pnr/$(UNIT)/flow.log"
	@python3 scripts/pnr_check.py $(BUILD)/pnr/$(UNIT) $(UNIT)
endif

# the flow's synthesis alone of one layout unit, for its cell count and peak memory (outside CI)
pnr-synth:
	@test -n "$(UNIT)" || { echo "pnr-synth: set UNIT to a module"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr-synth: no OpenROAD-flow-scripts at FLOW_HOME=$(FLOW_HOME)"; exit 1; }
	@test -x /usr/bin/time || { echo "pnr-synth: /usr/bin/time not found"; exit 1; }
	@rm -rf $(BUILD)/pnr-synth/$(UNIT)
	@mkdir -p $(BUILD)/pnr-synth/$(UNIT)
	@echo "pnr-synth: synthesizing $(UNIT) ($(PNR_BUILD) build) in $(BUILD)/pnr-synth/$(UNIT)"
	@/usr/bin/time -v -o $(BUILD)/pnr-synth/$(UNIT)/time.txt $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(KRN_ROOT)/syn/config.mk DESIGN_NAME=$(UNIT) KRN_BUILD=$(PNR_BUILD) KRN_BLOCKS=1 \
	  NUM_CORES=$(PNR_CORES) WORK_HOME=$(abspath $(BUILD)/pnr-synth/$(UNIT)) \
	  do-yosys-canonicalize do-yosys > $(BUILD)/pnr-synth/$(UNIT)/flow.log 2>&1; \
	  echo "pnr-synth: flow finished with status $$?, log in $(BUILD)/pnr-synth/$(UNIT)/flow.log"
	@python3 scripts/pnr_check.py --synth $(BUILD)/pnr-synth/$(UNIT) $(UNIT)

# synthesis and slow-corner timing of each unit of the large build (outside CI), for example UNITS=krn_qm
synth:
	@BUILD=$(BUILD) JOBS=$(JOBS) ./scripts/synth.sh

# netlist of the whole krn_tm in the reduced build, and the gate-level runs on it (outside CI)
.PHONY: gate-synth gate
gate-synth:
	@mkdir -p $(BUILD)/gate/synth
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(KRN_ROOT)/syn/config.mk KRN_BUILD=reduced KRN_UNIT=gate \
	  DESIGN_NAME=krn_tm NUM_CORES=$(JOBS) WORK_HOME=$(abspath $(BUILD)/gate/synth) do-yosys-canonicalize do-yosys
	@echo reduced > $(BUILD)/gate/synth/build.txt

gate:
	@BUILD=$(BUILD) JOBS=$(JOBS) SEED=$(SEED) ./scripts/gate.sh
