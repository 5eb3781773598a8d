PCIR_BUILD := $(BUILD)/pcir
PCIR_RTL := rtl/eu_pkg.sv rtl/eu_regs_pkg.sv $(wildcard rtl/eu_*_if.sv) rtl/eu_ram_1r1w.sv rtl/eu_ram_sp.sv \
  $(wildcard rtl/eu_pcir*.sv)
PCIR_CHECKERS := dv/checkers/eu_pcir_checker.sv
PCIR_CPP := dv/pcir/pcir_tb.cpp dv/model/eu_model_common.cpp dv/model/eu_model_pcir.cpp
PCIR_BIN := $(PCIR_BUILD)/Veu_pcir_tb

$(PCIR_BIN): $(PCIR_RTL) $(PCIR_CHECKERS) dv/pcir/eu_pcir_tb.sv $(PCIR_CPP) $(wildcard dv/model/eu_model_*.h)
	mkdir -p $(PCIR_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert $(COVERAGE_EXE) --x-assign unique --x-initial unique \
	  -Wno-fatal --timescale 1ns/1ps --top-module eu_pcir_tb -Mdir $(PCIR_BUILD) -y rtl \
	  $(PCIR_RTL) $(PCIR_CHECKERS) dv/pcir/eu_pcir_tb.sv $(abspath $(PCIR_CPP)) \
	  -CFLAGS "-std=c++17 -O2 -I$(abspath dv/model)" > $(PCIR_BUILD)/build.log 2>&1 \
	  || { tail -40 $(PCIR_BUILD)/build.log; exit 1; }

.PHONY: build-pcir test-pcir sweep-pcir
TESTS += test-pcir
SWEEPS += sweep-pcir

build-pcir: $(PCIR_BIN)

test-pcir: build-pcir
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-pcir --run "timeout 3600 $(PCIR_BIN)"

sweep-pcir: build-pcir
	$(PCIR_BIN) --sweep

# Cells of the preamble CIR and of each of its modules, with the RAM macros, mapped
# to ASAP7 the way make synth maps the whole design, then setup at the slow corner
# with ideal clocks, outside the per-landing check
PCIR_SYNTH := $(BUILD)/synth_pcir

.PHONY: synth-pcir
synth-pcir:
	mkdir -p $(PCIR_SYNTH)
	cd $(PCIR_SYNTH) && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/dv/pcir/synth_config.mk WORK_HOME=$(CURDIR)/$(PCIR_SYNTH) synth
	EU_ROOT=$(CURDIR) EU_NETLIST=$(CURDIR)/$(PCIR_SYNTH)/results/asap7/pcir/base/1_2_yosys.v \
	  sta -no_splash -exit dv/pcir/synth_sta.tcl > $(PCIR_SYNTH)/timing.txt
	grep -E "^(tns|wns)" $(PCIR_SYNTH)/timing.txt
	awk '/^=== .* ===$$/ { name = $$2 } $$NF == "cells" && $$1 ~ /^[0-9]+$$/ && name != "" \
	  { sub(/^design$$/, "total", name); printf "%-50s %9d\n", name, $$1; name = "" }' \
	  $(PCIR_SYNTH)/reports/asap7/pcir/base/synth_stat.txt | tee $(PCIR_SYNTH)/cells.txt
