include dv/harness/top_model.mk

# NETLIST MODEL
GLS_TOP_NETLIST = $(BUILD)/synth/results/asap7/eucryptite/base/1_2_yosys.v
GLS_TOP_DIR := $(BUILD)/gls_top
GLS_TOP_OBJ := $(GLS_TOP_DIR)/obj
GLS_TOP_LIB := $(GLS_TOP_OBJ)/libVeu_top.a
GLS_TOP_MACROS := $(wildcard dv/gls/fake*.v)
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_TOP_CELLS = $(foreach group,AO OA SIMPLE INVBUF,$(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_$(group)_RVT_*.v))
GLS_TOP_CFLAGS ?= -O0

# Verilator takes time that grows with the square of the number of cell
# instances, which puts half a million cells out of reach. Every cell is
# therefore written out before the build, a combinational cell as an
# assignment of its own model's function and a flop as a plain register,
# and only the macros stay instances.
GLS_TOP_ASSIGNED := $(GLS_TOP_DIR)/eu_top_assigned.v

$(GLS_TOP_ASSIGNED): $(wildcard $(GLS_TOP_NETLIST)) syn/gls_cells.py
	test -f $(GLS_TOP_NETLIST) || { echo "FAIL gls-top: no netlist $(GLS_TOP_NETLIST), run make synth"; exit 1; }
	test -n "$(GLS_TOP_CELLS)" || { echo "FAIL gls-top: no ASAP7 cell models under $(GLS_CELL_DIR)"; exit 1; }
	mkdir -p $(GLS_TOP_DIR)
	python3 syn/gls_cells.py $(GLS_TOP_NETLIST) --cells $(GLS_TOP_CELLS) > $@.part
	mv $@.part $@

# Every written function against its cell model in Icarus, over all inputs
GLS_CELLS_CHECK := $(GLS_TOP_DIR)/gls_cells.vvp

$(GLS_CELLS_CHECK): syn/gls_cells.py
	test -n "$(GLS_TOP_CELLS)" || { echo "FAIL gls-top: no ASAP7 cell models under $(GLS_CELL_DIR)"; exit 1; }
	mkdir -p $(GLS_TOP_DIR)
	python3 syn/gls_cells.py --cells $(GLS_TOP_CELLS) --testbench gls_cells.functions > $(GLS_TOP_DIR)/gls_cells_tb.v
	iverilog -g2012 -s gls_cells_tb -o $@ $(GLS_TOP_DIR)/gls_cells_tb.v $(addprefix -l ,$(GLS_TOP_CELLS)) \
	  > $(GLS_TOP_DIR)/gls_cells.log 2>&1 || { tail -20 $(GLS_TOP_DIR)/gls_cells.log; exit 1; }

# By default Verilator joins the generated code into as many units as jobs,
# each well over 100 MB here. Every file is compiled by itself instead, at
# -O0 and with hashed names, which the test never sees because it uses the
# ports only.
$(GLS_TOP_LIB): $(GLS_TOP_ASSIGNED) $(GLS_TOP_MACROS)
	$(VERILATOR) $(VFLAGS_COMMON) --cc --build -j 2 --x-assign unique --x-initial unique \
	  -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
	  --top-module eu_top --prefix Veu_top -Mdir $(GLS_TOP_OBJ) -CFLAGS "$(GLS_TOP_CFLAGS) -std=c++17" \
	  --output-split 20000 --output-split-cfuncs 3000 --output-groups 64 --protect-ids \
	  -MAKEFLAGS "OPT_FAST=$(GLS_TOP_CFLAGS) OPT_SLOW=$(GLS_TOP_CFLAGS) OPT_GLOBAL=-O2" \
	  $(GLS_TOP_ASSIGNED) $(GLS_TOP_MACROS) $(addprefix -v ,$(GLS_TOP_CELLS)) \
	  > $(GLS_TOP_DIR)/build.log 2>&1 \
	  || { tail -40 $(GLS_TOP_DIR)/build.log; echo "FAIL gls-top: netlist model build"; exit 1; }

# TEST PROGRAM
GLS_TOP_BIN := $(GLS_TOP_DIR)/sts_top_test
GLS_TOP_CPP := dv/sts_top/sts_top_test.cpp dv/sts_top/sts_top_link.cpp dv/sts_top/sts_top_target3.cpp \
  $(TOP_MODEL_COMMON_CPP) dv/model/eu_model_sts_frame.cpp
GLS_TOP_CXX := $(subst -I$(TOP_MODEL_OBJ) ,-I$(GLS_TOP_OBJ) ,$(TOP_MODEL_CXX))

$(GLS_TOP_BIN): $(GLS_TOP_LIB) $(GLS_TOP_CPP) dv/sts_top/sts_top.h dv/txts/txts_bench.h dv/model/eu_model_sts_frame.h \
  $(wildcard dv/harness/*.h)
	$(GLS_TOP_CXX) -DEU_NETLIST_MODEL -DEU_CASES_DIR=\"$(abspath dv/tests/cases)\" -o $@ $(GLS_TOP_CPP) \
	  $(GLS_TOP_LIB) $(GLS_TOP_OBJ)/libverilated.a -pthread -latomic -lcrypto \
	  || { echo "FAIL gls-top: build"; exit 1; }

# Register access, an STS frame sent, and STS frames received with their
# timestamps and relay verdicts, one of them relayed
GLS_TOP_CASES := sts_registers tx_sts_chips known_delay_medium relay_overlay_20ns

.PHONY: build-gls-top
build-gls-top: $(GLS_CELLS_CHECK) $(GLS_TOP_BIN)
