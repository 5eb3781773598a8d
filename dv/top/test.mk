include dv/harness/top_model.mk

TOP_TEST_BIN := $(TOP_MODEL_DIR)/top_test
TOP_TEST_SEEDS := 1
TOP_TEST_CPP := dv/top/top_test.cpp $(wildcard dv/harness/*.cpp)

$(TOP_TEST_BIN): $(TOP_MODEL_LIB) $(TOP_TEST_CPP) $(wildcard dv/harness/*.h)
	$(TOP_MODEL_CXX) -DEU_CASES_DIR=\"$(abspath dv/tests/cases)\" -o $@ $(TOP_TEST_CPP) $(TOP_MODEL_LINK) \
	  || { echo "FAIL top: build"; exit 1; }

.PHONY: build-top test-top sweep-top
TESTS += test-top
SWEEPS += sweep-top

build-top: $(TOP_TEST_BIN)

test-top: build-top
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-top \
	  $(foreach seed,$(TOP_TEST_SEEDS),--run "timeout 2700 $(TOP_TEST_BIN) --seed $(seed)")

# Known-delay loopback at every legal (L, delta) pair
sweep-top: build-top
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-top \
	  --run "timeout 3000 $(TOP_TEST_BIN) --seed 1 --sweep"
