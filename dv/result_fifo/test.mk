RESULT_FIFO_BUILD := $(BUILD)/result_fifo
RESULT_FIFO_RTL := rtl/eu_pkg.sv rtl/eu_result_fifo.sv
RESULT_FIFO_CHECKERS := dv/checkers/eu_result_fifo_checker.sv
RESULT_FIFO_BIN := $(RESULT_FIFO_BUILD)/Veu_result_fifo

$(RESULT_FIFO_BIN): $(RESULT_FIFO_RTL) $(RESULT_FIFO_CHECKERS) dv/result_fifo/result_fifo_tb.cpp \
  dv/harness/eu_random.h
	mkdir -p $(RESULT_FIFO_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert $(COVERAGE_EXE) --x-assign unique --x-initial unique \
	  -Wno-fatal --timescale 1ns/1ps --top-module eu_result_fifo -Mdir $(RESULT_FIFO_BUILD) \
	  $(RESULT_FIFO_RTL) $(RESULT_FIFO_CHECKERS) $(abspath dv/result_fifo/result_fifo_tb.cpp) \
	  -CFLAGS "-std=c++17 -O2 -I$(abspath dv/harness)" \
	  > $(RESULT_FIFO_BUILD)/build.log 2>&1 || { tail -40 $(RESULT_FIFO_BUILD)/build.log; exit 1; }

.PHONY: build-result-fifo test-result-fifo
TESTS += test-result-fifo

build-result-fifo: $(RESULT_FIFO_BIN)

test-result-fifo: build-result-fifo
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-result-fifo \
	  --run "timeout 360 $(RESULT_FIFO_BIN) --seed 1"
