STS_CORR_BUILD := $(BUILD)/sts_corr
STS_CORR_RTL := rtl/eu_pkg.sv rtl/eu_regs_pkg.sv $(wildcard rtl/eu_*_if.sv) rtl/eu_ram_1r1w.sv rtl/eu_sfd_sts.sv \
  $(filter-out %_if.sv,$(wildcard rtl/eu_sts_corr*.sv))
STS_CORR_CHECKERS := dv/checkers/eu_sts_corr_checker.sv
STS_CORR_CPP := dv/sts_corr/sts_corr_tb.cpp dv/model/eu_model_common.cpp dv/model/eu_model_sts.cpp
STS_CORR_BIN := $(STS_CORR_BUILD)/Veu_sts_corr_tb

$(STS_CORR_BIN): $(STS_CORR_RTL) $(STS_CORR_CHECKERS) dv/sts_corr/eu_sts_corr_tb.sv $(STS_CORR_CPP) \
  $(wildcard dv/model/eu_model_*.h)
	mkdir -p $(STS_CORR_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert $(COVERAGE_EXE) --x-assign unique --x-initial unique \
	  -Wno-fatal --timescale 1ns/1ps --public-flat-rw --top-module eu_sts_corr_tb \
	  -Mdir $(STS_CORR_BUILD) -y rtl $(STS_CORR_RTL) $(STS_CORR_CHECKERS) \
	  dv/sts_corr/eu_sts_corr_tb.sv $(abspath $(STS_CORR_CPP)) \
	  -CFLAGS "-std=c++17 -O2 -I$(abspath dv/model) -I$(abspath dv/harness)" \
	  > $(STS_CORR_BUILD)/build.log 2>&1 || { tail -40 $(STS_CORR_BUILD)/build.log; exit 1; }

.PHONY: build-sts-corr test-sts-corr sweep-sts-corr
TESTS += test-sts-corr
SWEEPS += sweep-sts-corr

build-sts-corr: $(STS_CORR_BIN)

test-sts-corr: build-sts-corr
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-sts-corr \
	  --run "timeout 3600 $(STS_CORR_BIN)"

sweep-sts-corr: build-sts-corr
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-sts-corr \
	  --run "timeout 3600 $(STS_CORR_BIN) --sweep"

# Cell count and setup timing of the STS correlator and its tap rings with the
# STS timing of the frame timer, mapped to ASAP7 hierarchically the way make
# synth maps the whole design and timed at the slow corner with ideal clocks and
# no wires, outside the per-landing check
.PHONY: synth-sts-corr
synth-sts-corr:
	mkdir -p $(BUILD)/synth_sts_corr
	cd $(BUILD)/synth_sts_corr && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/dv/sts_corr/synth_config.mk WORK_HOME=$(CURDIR)/$(BUILD)/synth_sts_corr synth
	EU_ROOT=$(CURDIR) EU_TOP=eu_sts_corr_tb EU_NETLIST=$(CURDIR)/$(BUILD)/synth_sts_corr/results/asap7/sts_corr/base/1_2_yosys.v \
	  sta -no_splash -exit syn/unit_sta.tcl > $(BUILD)/synth_sts_corr/timing.txt
	grep -E "^(tns|wns)" $(BUILD)/synth_sts_corr/timing.txt
	python3 syn/unit_report.py --top eu_sts_corr_tb \
	  $(BUILD)/synth_sts_corr/reports/asap7/sts_corr/base/synth_stat.txt | tee $(BUILD)/synth_sts_corr/units.txt
