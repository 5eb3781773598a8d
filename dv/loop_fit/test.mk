LOOP_FIT_BUILD := $(BUILD)/loop_fit
LOOP_FIT_RTL := rtl/eu_pkg.sv rtl/eu_div_iter.sv rtl/eu_loop_fit_acc.sv rtl/eu_loop_fit_solve.sv rtl/eu_loop_fit.sv
LOOP_FIT_CHECKERS := dv/checkers/eu_loop_fit_checker.sv
LOOP_FIT_CPP := dv/loop_fit/loop_fit_test.cpp dv/model/eu_model_loop_fit.cpp
LOOP_FIT_BIN := $(LOOP_FIT_BUILD)/loop_fit_test
LOOP_FIT_SEEDS := 1 2

$(LOOP_FIT_BIN): $(LOOP_FIT_RTL) $(LOOP_FIT_CHECKERS) $(LOOP_FIT_CPP) dv/model/eu_model_loop_fit.h
	mkdir -p $(LOOP_FIT_BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 --assert $(COVERAGE_EXE) --x-assign unique --x-initial unique \
	  --top-module eu_loop_fit --prefix Veu_loop_fit -Mdir $(LOOP_FIT_BUILD)/obj -o ../loop_fit_test \
	  -CFLAGS "-O2 -std=c++17 -I$(abspath dv/model)" $(LOOP_FIT_RTL) $(LOOP_FIT_CHECKERS) $(abspath $(LOOP_FIT_CPP)) \
	  > $(LOOP_FIT_BUILD)/build.log 2>&1 || { tail -40 $(LOOP_FIT_BUILD)/build.log; echo "FAIL loop_fit: build"; exit 1; }

.PHONY: build-loop-fit test-loop-fit lint-loop-fit
TESTS += test-loop-fit

build-loop-fit: $(LOOP_FIT_BIN)

test-loop-fit: build-loop-fit
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-loop-fit \
	  $(foreach seed,$(LOOP_FIT_SEEDS),--run "timeout 1800 $(LOOP_FIT_BIN) --seed $(seed)")

# Built but not yet instantiated by eu_loop, so it has a lint run of its own,
# with the latch and loop checks of make elab
LINTS += lint-loop-fit

lint-loop-fit:
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt $(LOOP_FIT_RTL) --top-module eu_loop_fit
	slang $(LOOP_FIT_RTL) --top eu_loop_fit -Wextra --error-limit=50 -q
	mkdir -p $(BUILD)/elab_loop_fit
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab_loop_fit/yosys.log -s dv/loop_fit/elab.ys

# Cell count of the fit on its own, outside the per-landing check
.PHONY: synth-loop-fit
synth-loop-fit:
	mkdir -p $(BUILD)/synth_loop_fit
	cd $(BUILD)/synth_loop_fit && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/dv/loop_fit/synth_config.mk WORK_HOME=$(CURDIR)/$(BUILD)/synth_loop_fit synth
	grep -m1 -E "cells$$" $(BUILD)/synth_loop_fit/reports/asap7/loop_fit/base/synth_stat.txt

# Paths between the fit's own flops on that netlist, ideal clock and no wires
.PHONY: sta-loop-fit
sta-loop-fit:
	test -f $(BUILD)/synth_loop_fit/results/asap7/loop_fit/base/1_2_yosys.v || { echo "no netlist, run make synth-loop-fit"; exit 1; }
	EU_ROOT=$(CURDIR) EU_NETLIST=$(CURDIR)/$(BUILD)/synth_loop_fit/results/asap7/loop_fit/base/1_2_yosys.v \
	  sta -no_splash -exit dv/loop_fit/sta.tcl > $(BUILD)/synth_loop_fit/timing.txt
	grep -E "^(tns|wns)" $(BUILD)/synth_loop_fit/timing.txt
	grep -m1 -A3 "^Endpoint" $(BUILD)/synth_loop_fit/timing.txt
