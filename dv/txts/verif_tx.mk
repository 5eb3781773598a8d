ifndef VERIF_TX_INCLUDED
VERIF_TX_INCLUDED := 1
VERIF_TX_DIR ?= $(BUILD)/verif_tx
VERIF_TX_OBJ := $(VERIF_TX_DIR)/obj
VERIF_TX_LIB := $(VERIF_TX_OBJ)/libVeu_top.a
VERIF_TX_ROOT := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
VERIF_TX_CHECKERS = $(foreach c,$(wildcard dv/checkers/eu_*_checker.sv),$(if $(shell grep -s -x '$(patsubst dv/checkers/%_checker.sv,%,$(c)).sv' rtl/eu_top.f),$(c)))
VERIF_TX_CXX := g++ -O2 -std=c++17 -DVERILATOR=1 -DVM_COVERAGE=0 -DVM_SC=0 -DVM_TIMING=0 -DVM_TRACE=0 \
  -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0 -DVM_TRACE_SAIF=0 -DVM_VPI=0 -faligned-new \
  -I$(VERIF_TX_OBJ) -I$(VERIF_TX_ROOT)/include -I$(VERIF_TX_ROOT)/include/vltstd \
  -Idv/harness -Idv/model -Idv/txts -Isw
VERIF_TX_COMMON_CPP := dv/harness/eu_apb.cpp dv/harness/eu_channel.cpp dv/harness/eu_frame.cpp \
  dv/model/eu_model_tx.cpp
VERIF_TX_LINK := $(VERIF_TX_LIB) $(VERIF_TX_OBJ)/libverilated.a -pthread -latomic

# The eu_top model is built once as a library and linked into both the TX and
# the loopback tests.
$(VERIF_TX_LIB): rtl/eu_top.f $(wildcard rtl/*.sv) $(wildcard dv/checkers/*.sv)
	mkdir -p $(VERIF_TX_DIR)
	$(VERILATOR) $(VFLAGS_COMMON) --cc --build -j 2 --assert --x-assign unique --x-initial unique \
	  --top-module eu_top --prefix Veu_top -Mdir $(VERIF_TX_OBJ) -CFLAGS "-O2 -std=c++17" \
	  -F rtl/eu_top.f $(VERIF_TX_CHECKERS) > $(VERIF_TX_DIR)/build.log 2>&1 \
	  || { tail -40 $(VERIF_TX_DIR)/build.log; echo "FAIL verif_tx: model build"; exit 1; }
endif
