SFD_OFFSET_DIR := $(BUILD)/sfd_offset
SFD_OFFSET_SEEDS := 1 2 3
SFD_OFFSET_CPP := $(abspath dv/sfd_offset/sfd_offset_test.cpp dv/model/eu_model_sfd_offset.cpp)

.PHONY: build-sfd-offset test-sfd-offset
TESTS += test-sfd-offset

build-sfd-offset:
	mkdir -p $(SFD_OFFSET_DIR)
	$(VERILATOR) $(VFLAGS_COMMON) --cc --exe --build -j 2 --assert $(COVERAGE_EXE) --x-assign unique --x-initial unique \
	  --top-module eu_sfd_offset --prefix Veu_sfd_offset -Mdir $(SFD_OFFSET_DIR)/obj -o ../sfd_offset_test \
	  -CFLAGS "-O2 -std=c++17 -I$(abspath dv/harness) -I$(abspath dv/model)" \
	  rtl/eu_pkg.sv rtl/eu_acq_pkg.sv rtl/eu_ram_1r1w.sv rtl/eu_sfd_offset.sv $(SFD_OFFSET_CPP) \
	  > $(SFD_OFFSET_DIR)/build.log 2>&1 || { tail -40 $(SFD_OFFSET_DIR)/build.log; echo "FAIL sfd_offset: build"; exit 1; }

test-sfd-offset: build-sfd-offset
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-sfd-offset \
	  $(foreach seed,$(SFD_OFFSET_SEEDS),--run "timeout 2700 $(SFD_OFFSET_DIR)/sfd_offset_test --seed $(seed)")

# Cell count of the search on its own, outside the per-landing check
.PHONY: synth-sfd-offset
synth-sfd-offset:
	mkdir -p $(BUILD)/synth_sfd_offset
	cd $(BUILD)/synth_sfd_offset && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/dv/sfd_offset/synth_config.mk WORK_HOME=$(CURDIR)/$(BUILD)/synth_sfd_offset synth
	grep -m1 -E "cells$$" $(BUILD)/synth_sfd_offset/reports/asap7/sfd_offset/base/synth_stat.txt
