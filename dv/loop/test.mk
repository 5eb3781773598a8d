include dv/harness/top_model.mk

LOOP_BUILD := $(BUILD)/loop
LOOP_RTL := rtl/eu_pkg.sv rtl/eu_regs_pkg.sv $(wildcard rtl/eu_*_if.sv) rtl/eu_ram_1r1w.sv rtl/eu_div_iter.sv $(wildcard rtl/eu_loop*.sv)
LOOP_CHECKERS := $(wildcard dv/checkers/eu_loop_checker.sv dv/checkers/eu_loop_fit_checker.sv)
LOOP_CPP := dv/loop/loop_test.cpp dv/model/eu_model_loop.cpp dv/model/eu_model_loop_fit.cpp
LOOP_BIN := $(LOOP_BUILD)/Veu_loop_tb

$(LOOP_BIN): $(LOOP_RTL) $(LOOP_CHECKERS) dv/loop/eu_loop_tb.sv $(LOOP_CPP) dv/model/eu_model_loop.h dv/model/eu_model_loop_fit.h
	mkdir -p $(LOOP_BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 --assert $(COVERAGE_EXE) --x-assign unique --x-initial unique \
	  --top-module eu_loop_tb -Mdir $(LOOP_BUILD) $(LOOP_RTL) $(LOOP_CHECKERS) dv/loop/eu_loop_tb.sv \
	  $(abspath $(LOOP_CPP)) -CFLAGS "-std=c++17 -O2 -I$(abspath dv/model)" > $(LOOP_BUILD)/build.log 2>&1 \
	  || { tail -40 $(LOOP_BUILD)/build.log; echo "FAIL loop: build"; exit 1; }

# Frames through the channel into a whole eu_top with the loop driving the
# derotator and the interpolator
LOOP_TOP_BIN := $(TOP_MODEL_DIR)/loop_top_test

$(LOOP_TOP_BIN): $(TOP_MODEL_LIB) dv/loop/loop_top_test.cpp dv/txts/txts_bench.h $(TOP_MODEL_COMMON_CPP) \
  $(wildcard dv/harness/*.h)
	$(TOP_MODEL_CXX) -DEU_CASES_DIR=\"$(abspath dv/tests/cases)\" -o $@ dv/loop/loop_top_test.cpp \
	  $(TOP_MODEL_COMMON_CPP) $(TOP_MODEL_LINK) || { echo "FAIL loop top: build"; exit 1; }

.PHONY: build-loop test-loop
TESTS += test-loop

build-loop: $(LOOP_BIN) $(LOOP_TOP_BIN)

test-loop: build-loop
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-loop \
	  --run "timeout 2700 $(LOOP_BIN) --seed 1" \
	  --run "timeout 2700 $(LOOP_BIN) --seed 2" \
	  --run "timeout 3600 $(LOOP_TOP_BIN) --seed 1"
