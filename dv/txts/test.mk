include dv/harness/top_model.mk

TXTS_BIN := $(TOP_MODEL_DIR)/txts_test

$(TXTS_BIN): $(TOP_MODEL_LIB) dv/txts/txts_test.cpp dv/txts/txts_bench.h $(TOP_MODEL_COMMON_CPP) \
  dv/model/eu_model_tx.h $(wildcard dv/harness/*.h)
	$(TOP_MODEL_CXX) -o $@ dv/txts/txts_test.cpp $(TOP_MODEL_COMMON_CPP) $(TOP_MODEL_LINK) -lcrypto \
	  || { echo "FAIL txts: build"; exit 1; }

.PHONY: build-txts test-txts
TESTS += test-txts

build-txts: $(TXTS_BIN)

test-txts: build-txts
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-txts \
	  --run "timeout 2700 $(TXTS_BIN) --seed 1" \
	  --run "timeout 2700 $(TXTS_BIN) --seed 5"
