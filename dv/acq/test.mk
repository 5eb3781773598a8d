ACQ_TEST_DIR := $(BUILD)/acq
ACQ_TEST_SEEDS := 1 2
ACQ_TEST_RTL = rtl/eu_pkg.sv $(wildcard rtl/eu_acq_pkg.sv) rtl/eu_regs_pkg.sv $(wildcard rtl/eu_*_if.sv) rtl/eu_ram_1r1w.sv \
  $(filter-out %_if.sv %_pkg.sv,$(wildcard rtl/eu_acq*.sv))
ACQ_TEST_CPP := $(abspath dv/acq/acq_test.cpp dv/model/eu_model_acq.cpp dv/harness/eu_channel.cpp \
  dv/harness/eu_frame.cpp)

.PHONY: build-acq test-acq
TESTS += test-acq

# A precompiled header holds every -D value, and so the path of the cases,
# which differs in each mutant copy. The bench is built without one, so that
# the object cache still serves the files of an unchanged tree.
build-acq:
	mkdir -p $(ACQ_TEST_DIR)
	$(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 --assert $(COVERAGE_EXE) --x-assign unique --x-initial unique \
	  --top-module eu_acq_tb --prefix Veu_acq_tb -Mdir $(ACQ_TEST_DIR)/obj -o ../acq_test \
	  -CFLAGS "-O2 -std=c++17 -I$(abspath dv/harness) -I$(abspath dv/model) -I$(abspath dv/acq) -I$(abspath sw) \
	    -DEU_CASES_DIR=\\\"$(abspath dv/tests/cases)\\\"" -MAKEFLAGS "VK_PCH_I_FAST= VK_PCH_I_SLOW=" \
	  dv/acq/eu_acq_tb.vlt $(ACQ_TEST_RTL) dv/acq/eu_acq_tb.sv $(wildcard dv/checkers/eu_acq_checker.sv dv/checkers/eu_acq_common_checker.sv) $(ACQ_TEST_CPP) \
	  > $(ACQ_TEST_DIR)/build.log 2>&1 || { tail -40 $(ACQ_TEST_DIR)/build.log; echo "FAIL acq: build"; exit 1; }

test-acq: build-acq
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-acq \
	  $(foreach seed,$(ACQ_TEST_SEEDS),--run "timeout 2700 $(ACQ_TEST_DIR)/acq_test --seed $(seed)")

# Cell count and setup timing of the acquisition unit, mapped to ASAP7
# hierarchically the way make synth maps the whole design and timed at the slow
# corner with ideal clocks and no wires, outside the per-landing check
.PHONY: synth-acq
synth-acq:
	mkdir -p $(BUILD)/synth_acq
	cd $(BUILD)/synth_acq && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/dv/acq/synth_config.mk WORK_HOME=$(CURDIR)/$(BUILD)/synth_acq synth
	EU_ROOT=$(CURDIR) EU_TOP=eu_acq_tb EU_NETLIST=$(CURDIR)/$(BUILD)/synth_acq/results/asap7/acq/base/1_2_yosys.v \
	  sta -no_splash -exit syn/unit_sta.tcl > $(BUILD)/synth_acq/timing.txt
	grep -E "^(tns|wns)" $(BUILD)/synth_acq/timing.txt
	python3 syn/unit_report.py --top eu_acq_tb \
	  $(BUILD)/synth_acq/reports/asap7/acq/base/synth_stat.txt | tee $(BUILD)/synth_acq/units.txt
