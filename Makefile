SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
TOP_F := rtl/eu_top.f
VERILATOR ?= verilator
VFLAGS_COMMON := --timescale 1ns/1ps -Wno-fatal

# Verilated objects go through ccache when it is installed. The mutant copies
# share the cache of the tree they were copied from, and most of their files
# are unchanged, so a mutant build compiles little more than the mutated unit.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros
# Python sets LC_CTYPE for its children when it starts in the C locale, as
# under an empty environment, and ccache hashes the locale. It is kept from
# doing so, or the compiles that the mutant runner starts would miss every
# object that make compiled.
export PYTHONCOERCECLOCALE := 0

# Unit and top-level tests register themselves in dv/*/test.mk. Their
# wall-clock limits only catch a hang: make runs more jobs than cores and the
# mutant copies build beside the tests, so a program can get a third of a core,
# and each limit is about three times what a loaded two-core run needs.
TESTS :=
SWEEPS :=
LINTS :=
include $(sort $(wildcard dv/*/test.mk))

.PHONY: all ci lint test elab sweep mutants coverage formal synth compose pnr gls-reset gls-top clean
all: lint test elab

# The per-landing check that .ci/run calls. The tests of make coverage run
# once, in the coverage build, and the tests it skips run in the plain build.
# The mutants come first because they are the longest serial run.
ci: mutants lint elab formal coverage $(COVERAGE_SKIP)

# Units that are built but not yet instantiated add their own lint runs to LINTS.
lint: $(LINTS)
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -F $(TOP_F) --top-module eu_top
	slang -F $(TOP_F) --top eu_top -Wextra --error-limit=50 -q

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

test: $(TESTS)
	@echo "all tests passed: $(TESTS)"

sweep: $(SWEEPS)

# Second seeds of the longest top-level programs, which the per-landing check
# leaves out to fit two cores. make sweep runs them.
.PHONY: test-seeds
SWEEPS += test-seeds
test-seeds: build-top build-loopback build-loop build-tlm
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-top \
	  --run "timeout 2700 $(TOP_TEST_BIN) --seed 7"
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-loopback \
	  --run "timeout 2700 $(LOOPBACK_BIN) --seed 2"
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-loop --part \
	  --run "timeout 3600 $(LOOP_TOP_BIN) --seed 2"
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-tlm \
	  --run "timeout 3600 $(TLM_BIN) --seed 2"

# One mutant per core, because the cache leaves a mutant build little more
# than single-threaded Verilator runs and one file or two to compile. The
# copies are coverage builds, so the coverage models fill the cache for them
# and the runner does not build the unchanged tree again.
MUTANT_JOBS ?= $(shell nproc)

mutants: coverage-build
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS) --make-flags '$(COVERAGE_MAKE_FLAGS)' --cache-filled

# Line, branch and cover-point coverage of the RTL over the test cases, in a
# build of its own under $(BUILD)/cov
.PHONY: coverage-build
# The eu_top model comes first, because it is the longest build.
coverage-build:
	$(MAKE) $(COVERAGE_MAKE_FLAGS) $(COVERAGE_BUILD)/top_model/obj/libVeu_top.a $(COVERAGE_BUILDS)

coverage: coverage-build
	mkdir -p $(COVERAGE_BUILD)
	find $(COVERAGE_BUILD) -path '*/coverage/*.dat' -delete
	rm -f $(COVERAGE_DATA)
	$(MAKE) $(COVERAGE_MAKE_FLAGS) $(COVERAGE_TESTS)
	verilator_coverage --write $(COVERAGE_DATA) $$(find $(COVERAGE_BUILD) -path '*/coverage/*.dat' | sort)
	python3 dv/coverage/coverage_report.py --data $(COVERAGE_DATA) --exclusions dv/coverage/exclusions.tsv \
	  --cover-points doc/verification.rst | tee $(COVERAGE_BUILD)/report.txt

# Synthesis on ASAP7 through the OpenROAD flow, then setup and hold at the slow
# corner with ideal clocks and no wires and the cells of every unit, outside
# the per-landing check
synth:
	mkdir -p $(BUILD)/synth
	cd $(BUILD)/synth && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/synth synth
	EU_ROOT=$(CURDIR) EU_NETLIST=$(CURDIR)/$(BUILD)/synth/results/asap7/eucryptite/base/1_2_yosys.v \
	  sta -no_splash -exit syn/sta.tcl > $(BUILD)/synth/timing.txt
	grep -E "^(tns|wns)" $(BUILD)/synth/timing.txt
	awk '/^wns/ { seen++; if ($$NF + 0 < 0) bad++ } END { exit !(seen == 2 && !bad) }' $(BUILD)/synth/timing.txt \
	  || { echo "FAIL synth: negative setup or hold slack, or a slack line missing"; exit 1; }
	python3 syn/unit_report.py $(BUILD)/synth/reports/asap7/eucryptite/base/synth_stat.txt \
	  | tee $(BUILD)/synth/units.txt

# Unit timing budgets over every connection in eu_top, on the netlist of make
# synth with ideal clocks and the route allowance as a wire delay
COMPOSE_HOME = $(BUILD)/compose

compose:
	test -f $(GLS_TOP_NETLIST) || { echo "no netlist $(GLS_TOP_NETLIST), run make synth"; exit 1; }
	mkdir -p $(COMPOSE_HOME)
	failed=0; for corner in WC BC; do status=0; \
	  EU_ROOT=$(CURDIR) EU_NETLIST=$(CURDIR)/$(GLS_TOP_NETLIST) COMPOSE_DIR=$(CURDIR)/$(COMPOSE_HOME) \
	    EU_CORNER=$$corner sta -no_splash -exit syn/compose.tcl > $(COMPOSE_HOME)/sta_$$corner.log 2>&1 \
	    || status=$$?; \
	  grep -E "^(compose|Error)" $(COMPOSE_HOME)/sta_$$corner.log || true; \
	  if [ $$status != 0 ] || ! grep -q "^compose $$corner: 0 [a-z]* faults" $(COMPOSE_HOME)/sta_$$corner.log; \
	  then failed=1; fi; \
	done; test $$failed = 0

# Layout of one unit through the OpenROAD flow to detailed route and the final
# reports, then the routing, DRC and slack checks, outside the per-landing check
PNR_HOME = $(CURDIR)/$(BUILD)/pnr/$(UNIT)
PNR_CORES ?= 2

pnr:
	test -n "$(UNIT)" || { echo "make pnr needs UNIT=<unit top module>"; exit 1; }
	mkdir -p $(PNR_HOME)
	cd $(PNR_HOME) && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk \
	  UNIT=$(UNIT) WORK_HOME=$(PNR_HOME) NUM_CORES=$(PNR_CORES) finish
	python3 syn/pnr_check.py --unit $(UNIT) $(PNR_HOME) | tee $(PNR_HOME)/check.txt

# Reset of the unit netlist in Icarus from X with the ASAP7 cell models, after
# synthesis (GLS_STAGE=synth) or after route (GLS_STAGE=route, needs make pnr)
GLS_STAGE ?= synth
GLS_NETLIST_synth = 1_2_yosys.v
GLS_NETLIST_route = 6_final.v
GLS_NETLIST = $(PNR_HOME)/results/asap7/$(UNIT)/base/$(GLS_NETLIST_$(GLS_STAGE))
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
GLS_HOME = $(PNR_HOME)/gls_$(GLS_STAGE)
GLS_MACRO_MODELS = $(wildcard $(CURDIR)/dv/gls/fake*.v)

# The block itself is checked on the hierarchical netlist of make synth.
ifeq ($(UNIT),eu_top)
GLS_NETLIST = $(CURDIR)/$(GLS_TOP_NETLIST)
GLS_HOME = $(CURDIR)/$(GLS_TOP_DIR)/reset
endif

gls-reset:
	test -n "$(UNIT)" || { echo "make gls-reset needs UNIT=<unit top module>"; exit 1; }
	test -n "$(GLS_NETLIST_$(GLS_STAGE))" || { echo "GLS_STAGE is synth or route"; exit 1; }
	test -n "$(GLS_CELLS)" || { echo "no ASAP7 cell models under $(FLOW_HOME)"; exit 1; }
	mkdir -p $(GLS_HOME)
	if [ "$(UNIT)" = eu_top ]; then test "$(GLS_STAGE)" = synth && test -f $(GLS_NETLIST) \
	  || { echo "no netlist $(GLS_NETLIST), run make synth"; exit 1; }; fi
	if [ "$(GLS_STAGE)" = synth ] && [ "$(UNIT)" != eu_top ]; then cd $(PNR_HOME) && TMPDIR=/tmp \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk UNIT=$(UNIT) WORK_HOME=$(PNR_HOME) synth; fi
	test -f $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST), run make pnr UNIT=$(UNIT)"; exit 1; }
	python3 syn/gls_reset.py $(GLS_NETLIST) --top $(UNIT) --case gls_reset.$(UNIT).$(GLS_STAGE) \
	  > $(GLS_HOME)/gls_reset_tb.v
	iverilog -g2012 -s gls_reset_tb -o $(GLS_HOME)/gls_reset.vvp $(GLS_HOME)/gls_reset_tb.v \
	  $(GLS_NETLIST) $(addprefix -l ,$(GLS_CELLS) $(GLS_MACRO_MODELS)) > $(GLS_HOME)/build.log 2>&1 \
	  || { tail -20 $(GLS_HOME)/build.log; exit 1; }
	python3 dv/check_cases.py --list doc/known_issues.tsv --test gls-reset \
	  --run "timeout 600 vvp -n $(GLS_HOME)/gls_reset.vvp"

# One top-level test program on the synthesized netlist of the block in
# Verilator, after make synth
gls-top: build-gls-top
	python3 dv/check_cases.py --list doc/known_issues.tsv --test gls-top \
	  --run "timeout 60 vvp -n $(GLS_CELLS_CHECK)" \
	  $(foreach case,$(GLS_TOP_CASES),--run "timeout 3600 $(GLS_TOP_BIN) --seed 1 --case $(case)")

clean:
	rm -rf $(BUILD)
