STS_GEN_BUILD := $(BUILD)/sts_gen
STS_GEN_RTL := rtl/eu_pkg.sv rtl/eu_regs_pkg.sv $(wildcard rtl/eu_*_if.sv) $(wildcard rtl/eu_sts_aes*.sv) rtl/eu_sts_gen.sv
STS_GEN_CHECKERS := dv/checkers/eu_sts_gen_checker.sv
STS_GEN_CPP := dv/sts_gen/sts_gen_test.cpp
STS_GEN_BIN := $(STS_GEN_BUILD)/sts_gen_test

$(STS_GEN_BIN): $(STS_GEN_RTL) $(STS_GEN_CHECKERS) dv/sts_gen/eu_sts_gen_tb.sv dv/sts_gen/eu_sts_gen_tb.vlt \
  $(STS_GEN_CPP) dv/model/eu_model_tx.h dv/harness/eu_random.h
	mkdir -p $(STS_GEN_BUILD)
	$(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 --assert $(COVERAGE_EXE) --x-assign unique --x-initial unique \
	  --top-module eu_sts_gen_tb --prefix Veu_sts_gen_tb -Mdir $(STS_GEN_BUILD)/obj -o ../sts_gen_test \
	  -CFLAGS "-O2 -std=c++17 -I$(abspath dv/model) -I$(abspath dv/harness)" -LDFLAGS -lcrypto \
	  dv/sts_gen/eu_sts_gen_tb.vlt $(STS_GEN_RTL) dv/sts_gen/eu_sts_gen_tb.sv $(STS_GEN_CHECKERS) \
	  $(abspath $(STS_GEN_CPP)) > $(STS_GEN_BUILD)/build.log 2>&1 \
	  || { tail -40 $(STS_GEN_BUILD)/build.log; echo "FAIL sts_gen: build"; exit 1; }

.PHONY: build-sts-gen test-sts-gen sweep-sts-gen
TESTS += test-sts-gen
SWEEPS += sweep-sts-gen

build-sts-gen: $(STS_GEN_BIN)

test-sts-gen: build-sts-gen
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-sts-gen \
	  --run "timeout 2700 $(STS_GEN_BIN) --seed 1" \
	  --run "timeout 2700 $(STS_GEN_BIN) --seed 2"

# Frames of 1,024 blocks at full rate and 20 seeds of every case
sweep-sts-gen: build-sts-gen
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-sts-gen \
	  --run "timeout 3000 $(STS_GEN_BIN) --seed 100 --seeds 20 --sweep"
