SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
TOP_F := rtl/eu_top.f
VERILATOR ?= verilator
VFLAGS_COMMON := --timescale 1ns/1ps -Wno-fatal

# Unit and top-level tests register themselves in dv/*/test.mk.
TESTS :=
SWEEPS :=
LINTS :=
include $(sort $(wildcard dv/*/test.mk))

.PHONY: all ci lint test elab sweep mutants synth clean
all: lint test elab

# The per-landing check that .ci/run calls
ci: lint test elab mutants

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

# Half the cores, because a top-level mutant build takes two of them
MUTANT_JOBS ?= $(shell echo $$(( $$(nproc) / 2 > 0 ? $$(nproc) / 2 : 1 )))

mutants:
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS)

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
	python3 syn/unit_report.py $(BUILD)/synth/reports/asap7/eucryptite/base/synth_stat.txt \
	  | tee $(BUILD)/synth/units.txt

clean:
	rm -rf $(BUILD)
