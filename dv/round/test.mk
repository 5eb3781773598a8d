include dv/harness/top_model.mk

ROUND_TEST_BIN := $(TOP_MODEL_DIR)/round_test
ROUND_TEST_CPP := dv/round/round_test.cpp dv/model/eu_model_round.cpp dv/model/eu_model_range.cpp $(TOP_MODEL_COMMON_CPP)

$(ROUND_TEST_BIN): $(TOP_MODEL_LIB) $(ROUND_TEST_CPP) $(wildcard dv/harness/*.h) sw/eu_regs.h \
  dv/model/eu_model_round.h dv/model/eu_model_range.h
	$(TOP_MODEL_CXX) -DEU_CASES_DIR=\"$(abspath dv/tests/cases)\" -o $@ $(ROUND_TEST_CPP) $(TOP_MODEL_LINK) \
	  || { echo "FAIL round: build"; exit 1; }

.PHONY: build-round test-round
TESTS += test-round

build-round: $(ROUND_TEST_BIN)

# Initiator and responder through the channel, with and without an STS, a
# missed Response, an abort with the counter advance, and the END codes
test-round: build-round
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-round \
	  $(foreach seed,1 2,--run "timeout 2700 $(ROUND_TEST_BIN) --seed $(seed)")
