FP_BUILD := $(BUILD)/fp
FP_RTL := rtl/eu_pkg.sv rtl/eu_regs_pkg.sv $(wildcard rtl/eu_*_if.sv) $(filter-out %_if.sv,$(wildcard rtl/eu_fp*.sv)) rtl/eu_div_iter.sv
FP_CHECKERS := dv/checkers/eu_fp_checker.sv
FP_CPP := dv/fp/fp_tb.cpp dv/model/eu_model_common.cpp dv/model/eu_model_pcir.cpp dv/model/eu_model_fp.cpp \
  dv/model/eu_model_fp_double.cpp
FP_BIN := $(FP_BUILD)/Veu_fp_tb

$(FP_BIN): $(FP_RTL) $(FP_CHECKERS) dv/fp/eu_fp_tb.sv $(FP_CPP) $(wildcard dv/model/eu_model_*.h) dv/fp/fp_sts_cir.h
	mkdir -p $(FP_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert $(COVERAGE_EXE) --x-assign unique --x-initial unique \
	  -Wno-fatal --timescale 1ns/1ps --top-module eu_fp_tb -Mdir $(FP_BUILD) -y rtl \
	  $(FP_RTL) $(FP_CHECKERS) dv/fp/eu_fp_tb.sv $(abspath $(FP_CPP)) \
	  -CFLAGS "-std=c++17 -O2 -I$(abspath dv/model) -I$(abspath dv/fp)" > $(FP_BUILD)/build.log 2>&1 \
	  || { tail -40 $(FP_BUILD)/build.log; exit 1; }

.PHONY: build-fp test-fp sweep-fp
TESTS += test-fp
SWEEPS += sweep-fp

build-fp: $(FP_BIN)

test-fp: build-fp
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-fp --run "timeout 3600 $(FP_BIN)"

sweep-fp: build-fp
	$(FP_BIN) --sweep

# Cell count of the first-path engine with its parts, mapped to ASAP7 with the
# unit hierarchy kept as make synth maps the whole design, outside the
# per-landing check. The first line is the total, because the flat-port
# wrapper holds no cells of its own. The netlist is then timed between
# registers at the slow corner with ideal clocks and no wires.
.PHONY: synth-fp
synth-fp:
	mkdir -p $(BUILD)/synth_fp
	cd $(BUILD)/synth_fp && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/dv/fp/synth_config.mk WORK_HOME=$(CURDIR)/$(BUILD)/synth_fp synth
	sed -n '/=== design hierarchy ===/,/wires/p' $(BUILD)/synth_fp/reports/asap7/fp/base/synth_stat.txt \
	  | grep -E "eu_" | tee $(BUILD)/synth_fp/units.txt
	grep -q -E " eu_fp_tb$$" $(BUILD)/synth_fp/units.txt
	EU_NETLIST=$(CURDIR)/$(BUILD)/synth_fp/results/asap7/fp/base/1_2_yosys.v \
	  sta -no_splash -exit dv/fp/sta.tcl > $(BUILD)/synth_fp/timing.txt
	grep -E "^(tns|wns)" $(BUILD)/synth_fp/timing.txt
