RELAY_BUILD := $(BUILD)/relay
RELAY_RTL := rtl/eu_pkg.sv rtl/eu_relay_pkg.sv rtl/eu_regs_pkg.sv $(wildcard rtl/eu_*_if.sv) rtl/eu_relay_calc.sv \
  rtl/eu_relay_scan.sv rtl/eu_relay.sv
RELAY_CHECKERS := dv/checkers/eu_relay_checker.sv
RELAY_CPP := dv/relay/relay_tb.cpp dv/model/eu_model_common.cpp dv/model/eu_model_relay.cpp
RELAY_BIN := $(RELAY_BUILD)/Veu_relay_tb

$(RELAY_BIN): $(RELAY_RTL) $(RELAY_CHECKERS) dv/relay/eu_relay_tb.sv $(RELAY_CPP) $(wildcard dv/model/eu_model_*.h)
	mkdir -p $(RELAY_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert $(COVERAGE_EXE) --x-assign unique --x-initial unique \
	  -Wno-fatal --timescale 1ns/1ps --top-module eu_relay_tb -Mdir $(RELAY_BUILD) -y rtl \
	  $(RELAY_RTL) $(RELAY_CHECKERS) dv/relay/eu_relay_tb.sv $(abspath $(RELAY_CPP)) \
	  -CFLAGS "-std=c++17 -O2 -I$(abspath dv/model)" > $(RELAY_BUILD)/build.log 2>&1 \
	  || { tail -40 $(RELAY_BUILD)/build.log; exit 1; }

.PHONY: build-relay test-relay sweep-relay
TESTS += test-relay
SWEEPS += sweep-relay

build-relay: $(RELAY_BIN)

test-relay: build-relay
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-relay --run "timeout 2700 $(RELAY_BIN)"

sweep-relay: build-relay
	python3 dv/check_cases.py --list doc/known_issues.tsv --test sweep-relay --run "timeout 1800 $(RELAY_BIN) --sweep"
