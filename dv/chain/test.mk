include dv/harness/top_model.mk

CHAIN_BIN := $(TOP_MODEL_DIR)/chain_test
CHAIN_CPP := dv/chain/chain_test.cpp dv/chain/chain_fp.cpp dv/harness/eu_double_model.cpp dv/model/eu_model_fp_double.cpp \
  dv/model/eu_model_fp.cpp dv/model/eu_model_pcir.cpp dv/model/eu_model_common.cpp

$(CHAIN_BIN): $(TOP_MODEL_LIB) $(CHAIN_CPP) $(TOP_MODEL_COMMON_CPP) $(wildcard dv/chain/*.h) \
  $(wildcard dv/harness/*.h) $(wildcard dv/model/*.h)
	$(TOP_MODEL_CXX) -DEU_CASES_DIR=\"$(abspath dv/tests/cases)\" -o $@ $(CHAIN_CPP) \
	  $(TOP_MODEL_COMMON_CPP) $(TOP_MODEL_LINK) || { echo "FAIL chain: build"; exit 1; }

.PHONY: build-chain test-chain sweep-chain
TESTS += test-chain
SWEEPS += sweep-chain

build-chain: $(CHAIN_BIN)

test-chain: build-chain
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-chain \
	  --run "timeout 300 $(CHAIN_BIN) --seed 1"

# Processing gain over 8 frames a pair and the first path against the double
# model over 504 frames of the target-1 channel
sweep-chain: build-chain
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-chain \
	  --run "timeout 3600 $(CHAIN_BIN) --seed 1 --sweep"
