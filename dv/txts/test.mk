include dv/txts/verif_tx.mk

TXTS_BIN := $(VERIF_TX_DIR)/txts_test

$(TXTS_BIN): $(VERIF_TX_LIB) dv/txts/txts_test.cpp dv/txts/txts_bench.h $(VERIF_TX_COMMON_CPP) \
  dv/model/eu_model_tx.h $(wildcard dv/harness/*.h)
	$(VERIF_TX_CXX) -o $@ dv/txts/txts_test.cpp $(VERIF_TX_COMMON_CPP) $(VERIF_TX_LINK) \
	  || { echo "FAIL txts: build"; exit 1; }

.PHONY: build-txts test-txts
TESTS += test-txts

build-txts: $(TXTS_BIN)

test-txts: build-txts
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-txts \
	  --run "timeout 300 $(TXTS_BIN) --seed 1" \
	  --run "timeout 300 $(TXTS_BIN) --seed 5"
