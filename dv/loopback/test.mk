include dv/harness/top_model.mk

LOOPBACK_BIN := $(TOP_MODEL_DIR)/loopback_test

$(LOOPBACK_BIN): $(TOP_MODEL_LIB) dv/loopback/loopback_test.cpp dv/txts/txts_bench.h $(TOP_MODEL_COMMON_CPP) \
  dv/model/eu_model_tx.h $(wildcard dv/harness/*.h)
	$(TOP_MODEL_CXX) -DEU_CASES_DIR=\"$(abspath dv/tests/cases)\" -o $@ dv/loopback/loopback_test.cpp \
	  $(TOP_MODEL_COMMON_CPP) $(TOP_MODEL_LINK) || { echo "FAIL loopback: build"; exit 1; }

.PHONY: build-loopback test-loopback sweep-loopback
TESTS += test-loopback
SWEEPS += sweep-loopback

build-loopback: $(LOOPBACK_BIN)

test-loopback: build-loopback
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-loopback \
	  --run "timeout 2700 $(LOOPBACK_BIN) --seed 1"

# Known delay at every legal (L, delta) pair, the single-path RMS error over
# 504 frames at each of two noise levels, target 1, the direct path 20 dB under
# a later reflection, the sample-clock offset sweep and the longer runs of
# the slip cases
sweep-loopback: build-loopback
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-loopback \
	  --run "timeout 7200 $(LOOPBACK_BIN) --seed 1 --sweep"
