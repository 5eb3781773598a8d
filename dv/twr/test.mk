include dv/harness/top_model.mk

TWR_BIN := $(TOP_MODEL_DIR)/twr_test
TWR_CPP := dv/twr/twr_test.cpp dv/twr/twr_round.cpp dv/model/eu_model_round.cpp dv/model/eu_model_range.cpp

$(TWR_BIN): $(TOP_MODEL_LIB) $(TWR_CPP) $(TOP_MODEL_COMMON_CPP) $(wildcard dv/twr/*.h) $(wildcard dv/harness/*.h) \
  dv/model/eu_model_round.h dv/model/eu_model_range.h
	$(TOP_MODEL_CXX) -Idv/twr -DEU_CASES_DIR=\"$(abspath dv/tests/cases)\" -o $@ $(TWR_CPP) \
	  $(TOP_MODEL_COMMON_CPP) $(TOP_MODEL_LINK) || { echo "FAIL twr: build"; exit 1; }

.PHONY: build-twr test-twr sweep-twr
TESTS += test-twr
SWEEPS += sweep-twr

build-twr: $(TWR_BIN)

# Whole DS-TWR rounds between instances on one air interface
test-twr: build-twr
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-twr \
	  --run "timeout 3600 $(TWR_BIN) --seed 1"

# Repeated two-slot rounds 40 ppm apart, an eight-slot round of nine
# instances, further STS layouts and the record latency at (128, 4) over
# several channels and at other layouts
sweep-twr: build-twr
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-twr \
	  --run "timeout 7200 $(TWR_BIN) --seed 2 --sweep"
