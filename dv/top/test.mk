TOP_TEST_DIR := $(BUILD)/top
TOP_TEST_SEEDS := 1 7
TOP_TEST_CPP := $(abspath dv/top/top_test.cpp $(wildcard dv/harness/*.cpp))
# A checker is compiled in only when its unit is part of the top's file list.
TOP_TEST_CHECKERS = $(foreach c,$(wildcard dv/checkers/eu_*_checker.sv),$(if $(shell grep -s -x '$(patsubst dv/checkers/%_checker.sv,%,$(c)).sv' rtl/eu_top.f),$(c)))

.PHONY: build-top test-top
TESTS += test-top

build-top:
	mkdir -p $(TOP_TEST_DIR)
	$(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	  --top-module eu_top --prefix Veu_top -Mdir $(TOP_TEST_DIR)/obj -o ../top_test \
	  -CFLAGS "-O2 -std=c++17 -I$(abspath dv/harness) -I$(abspath sw) -DEU_CASES_DIR=\\\"$(abspath dv/tests/cases)\\\"" \
	  -F rtl/eu_top.f $(TOP_TEST_CHECKERS) $(TOP_TEST_CPP) > $(TOP_TEST_DIR)/build.log 2>&1 \
	  || { tail -40 $(TOP_TEST_DIR)/build.log; echo "FAIL top: build"; exit 1; }

test-top: build-top
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-top \
	  $(foreach seed,$(TOP_TEST_SEEDS),--run "timeout 300 $(TOP_TEST_DIR)/top_test --seed $(seed)")

.PHONY: sweep-top
SWEEPS += sweep-top

# Known-delay loopback at every legal (L, delta) pair.
sweep-top: build-top
	timeout 3000 $(TOP_TEST_DIR)/top_test --seed 1 --sweep
