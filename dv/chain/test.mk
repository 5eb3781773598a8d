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
	  --run "timeout 2700 $(CHAIN_BIN) --seed 1"

# Processing gain over 8 frames a pair and the first path against the double
# model over 504 frames of the target-1 channel
sweep-chain: build-chain
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-chain \
	  --run "timeout 3600 $(CHAIN_BIN) --seed 1 --sweep"

OFFSET_BIN := $(TOP_MODEL_DIR)/offset_test
OFFSET_CPP := dv/chain/offset_test.cpp

$(OFFSET_BIN): $(TOP_MODEL_LIB) $(OFFSET_CPP) $(TOP_MODEL_COMMON_CPP) $(wildcard dv/chain/*.h) \
  $(wildcard dv/harness/*.h)
	$(TOP_MODEL_CXX) -DEU_CASES_DIR=\"$(abspath dv/tests/cases)\" -o $@ $(OFFSET_CPP) \
	  $(TOP_MODEL_COMMON_CPP) $(TOP_MODEL_LINK) || { echo "FAIL offset: build"; exit 1; }

.PHONY: build-offset test-offset sweep-offset sweep-target1-offset sweep-target2
TESTS += test-offset
SWEEPS += sweep-offset sweep-target1-offset sweep-target2

build-offset: $(OFFSET_BIN)

test-offset: build-offset
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-offset \
	  --run "timeout 2700 $(OFFSET_BIN) --seed 1"

# Clock offset over the grid of offsets and carriers and 64 random draws, and
# 4,096-symbol preambles at 40 ppm either way
sweep-offset: build-offset
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-offset \
	  --run "timeout 3600 $(OFFSET_BIN) --seed 1 --sweep"

# Target 1 over 504 frames with an oscillator error drawn for every frame
sweep-target1-offset: build-offset
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-target1-offset \
	  --run "timeout 3600 $(OFFSET_BIN) --seed 1 --target1"

# Target 2 on 600 whole frames, each with an STS layout drawn per frame, run
# as TARGET2_PARTS processes whose frame lines are then merged
TARGET2_PARTS ?= 4
TARGET2_DIR = $(BUILD)/target2

sweep-target2: build-offset
	mkdir -p $(TARGET2_DIR)
	rm -f $(TARGET2_DIR)/part*.txt
	for part in $$(seq 0 $$(( $(TARGET2_PARTS) - 1 ))); do \
	  timeout 7200 $(OFFSET_BIN) --seed 1 --target2 --part $$part/$(TARGET2_PARTS) > $(TARGET2_DIR)/part$$part.txt 2>&1 & \
	done; wait
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-target2 \
	  --run "$(OFFSET_BIN) $$(printf -- '--report $(TARGET2_DIR)/part%s.txt ' $$(seq 0 $$(( $(TARGET2_PARTS) - 1 ))))"
