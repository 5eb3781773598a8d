RANGE_BUILD := $(BUILD)/range
RANGE_RTL := rtl/eu_pkg.sv rtl/eu_range_if.sv rtl/eu_tsr_mul.sv rtl/eu_tsr_range_alu.sv \
  rtl/eu_div_iter.sv rtl/eu_tsr_range.sv
RANGE_CHECKERS := dv/checkers/eu_tsr_range_checker.sv
RANGE_CPP := dv/range/range_tb.cpp dv/model/eu_model_range.cpp
RANGE_BIN := $(RANGE_BUILD)/Veu_tsr_range_tb

$(RANGE_BIN): $(RANGE_RTL) $(RANGE_CHECKERS) dv/range/eu_tsr_range_tb.sv $(RANGE_CPP) \
  dv/model/eu_model_range.h dv/harness/eu_random.h
	mkdir -p $(RANGE_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert $(COVERAGE_EXE) --x-assign unique --x-initial unique \
	  -Wno-fatal --timescale 1ns/1ps --top-module eu_tsr_range_tb -Mdir $(RANGE_BUILD) \
	  $(RANGE_RTL) $(RANGE_CHECKERS) dv/range/eu_tsr_range_tb.sv $(abspath $(RANGE_CPP)) \
	  -CFLAGS "-std=c++17 -O2 -I$(abspath dv/model) -I$(abspath dv/harness)" \
	  > $(RANGE_BUILD)/build.log 2>&1 || { tail -40 $(RANGE_BUILD)/build.log; exit 1; }

.PHONY: build-range test-range sweep-range
TESTS += test-range
SWEEPS += sweep-range

build-range: $(RANGE_BIN)

test-range: build-range
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-range \
	  --run "timeout 360 $(RANGE_BIN) --seed 1 --vectors 100000"

sweep-range: build-range
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-range \
	  --run "timeout 1800 $(RANGE_BIN) --seed 2 --vectors 1000000"
