REGS_BUILD := $(BUILD)/regs
REGS_SIM := $(REGS_BUILD)/obj/Veu_regs_tb
REGS_RUN := timeout 2700 $(REGS_SIM)

TESTS += test-regs
.PHONY: build-regs test-regs

build-regs:
	mkdir -p $(REGS_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert $(COVERAGE_EXE) $(VFLAGS_COMMON) \
	  --x-assign unique --x-initial unique --top-module eu_regs_tb \
	  --Mdir $(REGS_BUILD)/obj -CFLAGS "-O1 -I$(CURDIR)/sw" \
	  -F dv/regs/regs.f dv/checkers/eu_regs_checker.sv dv/checkers/eu_regs_tap_checker.sv \
	  dv/checkers/eu_regs_range_checker.sv dv/regs/eu_regs_tb.sv \
	  $(CURDIR)/dv/regs/eu_regs_harness.cpp

test-regs: build-regs
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-regs \
	  --run "$(REGS_RUN) +seed=1 +verilator+seed+1 +verilator+rand+reset+0" \
	  --run "$(REGS_RUN) +seed=2 +verilator+seed+11 +verilator+rand+reset+2" \
	  --run "$(REGS_RUN) +seed=3 +verilator+seed+23 +verilator+rand+reset+2"
