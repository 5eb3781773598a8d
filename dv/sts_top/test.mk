include dv/harness/top_model.mk

STS_TOP_BIN := $(TOP_MODEL_DIR)/sts_top_test
STS_TOP_CPP := dv/sts_top/sts_top_test.cpp $(TOP_MODEL_COMMON_CPP) dv/model/eu_model_sts_frame.cpp

$(STS_TOP_BIN): $(TOP_MODEL_LIB) $(STS_TOP_CPP) dv/txts/txts_bench.h dv/model/eu_model_sts_frame.h \
  $(wildcard dv/harness/*.h)
	$(TOP_MODEL_CXX) -DEU_CASES_DIR=\"$(abspath dv/tests/cases)\" -o $@ $(STS_TOP_CPP) $(TOP_MODEL_LINK) \
	  || { echo "FAIL sts_top: build"; exit 1; }

.PHONY: build-sts-top test-sts-top sweep-sts-top
TESTS += test-sts-top
SWEEPS += sweep-sts-top

build-sts-top: $(STS_TOP_BIN)

test-sts-top: build-sts-top
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-sts-top \
	  --run "timeout 900 $(STS_TOP_BIN) --seed 1"

# Requirement target 3 over 500 relay and 500 benign frames, flag rates over
# advances, attacker forms and target pairs, review cases R5, R9, C5 and R12,
# and the STS layouts and margins over their register ranges
sweep-sts-top: build-sts-top
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-sts-top \
	  --run "timeout 14400 $(STS_TOP_BIN) --seed 1 --sweep"
