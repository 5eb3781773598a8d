SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
TOP_F := rtl/eu_top.f
VERILATOR ?= verilator
VFLAGS_COMMON := --timescale 1ns/1ps -Wno-fatal

# Unit and top-level tests register themselves in dv/*/test.mk.
TESTS :=
SWEEPS :=
include $(sort $(wildcard dv/*/test.mk))

.PHONY: all ci lint test elab sweep mutants synth clean
all: lint test elab

# The per-landing check that .ci/run calls
ci: lint test elab mutants

lint:
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -F $(TOP_F) --top-module eu_top
	slang -F $(TOP_F) --top eu_top -Wextra --error-limit=50 -q

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

test: $(TESTS)
	@echo "all tests passed: $(TESTS)"

sweep: $(SWEEPS)

mutants:
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants

# Synthesis and timing on ASAP7 through the OpenROAD flow, outside the per-landing check
synth:
	mkdir -p $(BUILD)/synth
	cd $(BUILD)/synth && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/synth synth

clean:
	rm -rf $(BUILD)
