include dv/harness/top_model.mk

TLM_BIN := $(TOP_MODEL_DIR)/tlm_test
TLM_CPP := dv/tlm/tlm_test.cpp dv/model/eu_tlm.cpp $(TOP_MODEL_COMMON_CPP)

$(TLM_BIN): $(TOP_MODEL_LIB) $(TLM_CPP) dv/tlm/tlm_bench.h dv/model/eu_tlm.h dv/model/eu_model_tx.h \
  $(wildcard dv/harness/*.h)
	$(TOP_MODEL_CXX) -Idv/tlm -DEU_CASES_DIR=\"$(abspath dv/tests/cases)\" -o $@ $(TLM_CPP) $(TOP_MODEL_LINK) \
	  || { echo "FAIL tlm: build"; exit 1; }

.PHONY: build-tlm test-tlm
TESTS += test-tlm

build-tlm: $(TLM_BIN)

test-tlm: build-tlm
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-tlm \
	  --run "timeout 3600 $(TLM_BIN) --seed 1"
