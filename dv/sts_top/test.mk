include dv/harness/top_model.mk

STS_TOP_BIN := $(TOP_MODEL_DIR)/sts_top_test
STS_TOP_CPP := dv/sts_top/sts_top_test.cpp dv/sts_top/sts_top_link.cpp dv/sts_top/sts_top_target3.cpp \
  dv/sts_top/sts_top_reset.cpp $(TOP_MODEL_COMMON_CPP) dv/model/eu_model_sts_frame.cpp

$(STS_TOP_BIN): $(TOP_MODEL_LIB) $(STS_TOP_CPP) dv/sts_top/sts_top.h dv/txts/txts_bench.h dv/model/eu_model_sts_frame.h \
  $(wildcard dv/harness/*.h)
	$(TOP_MODEL_CXX) -DEU_CASES_DIR=\"$(abspath dv/tests/cases)\" -o $@ $(STS_TOP_CPP) $(TOP_MODEL_LINK) \
	  || { echo "FAIL sts_top: build"; exit 1; }

.PHONY: build-sts-top test-sts-top sweep-sts-top
TESTS += test-sts-top
SWEEPS += sweep-sts-top

build-sts-top: $(STS_TOP_BIN)

test-sts-top: build-sts-top
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-sts-top \
	  --run "timeout 2700 $(STS_TOP_BIN) --seed 1"

# The earlier relay runs over 500 overlay relays and 500 benign frames, flag
# rates over advances, attacker forms and target pairs, review cases R5, R9,
# C5 and R12, and the STS layouts and margins over their register ranges.
# Target 3 itself is counted by sweep-target3.
sweep-sts-top: build-sts-top
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-sts-top \
	  --run "timeout 14400 $(STS_TOP_BIN) --seed 1 --sweep"

# Requirement target 3 as the architecture counts it, every attacker form and
# benign frames at the long and the shortest STS. The cases run as parallel
# processes, and a case whose log ends without its PASS or FAIL line fails.
TARGET3_JOBS ?= 4
TARGET3_TRIALS ?= 500
TARGET3_DIR := $(BUILD)/target3
TARGET3_FORMS := replace overlay combined inject benign
TARGET3_CASES := $(foreach layout,sts64k sts1k,$(foreach form,$(TARGET3_FORMS),target3_$(form)_$(layout)))

.PHONY: sweep-target3
SWEEPS += sweep-target3

sweep-target3: build-sts-top
	mkdir -p $(TARGET3_DIR)
	printf '%s\n' $(TARGET3_CASES) | xargs -P $(TARGET3_JOBS) -I{} sh -c \
	  'timeout 36000 $(STS_TOP_BIN) --seed 1 --target3 --trials $(TARGET3_TRIALS) --case {} \
	     > $(TARGET3_DIR)/{}.log 2> $(TARGET3_DIR)/{}.frames || true'
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-target3 \
	  $(foreach case,$(TARGET3_CASES),--run "cat $(TARGET3_DIR)/$(case).log")
