ifndef TOP_MODEL_INCLUDED
TOP_MODEL_INCLUDED := 1
TOP_MODEL_DIR ?= $(BUILD)/top_model
TOP_MODEL_OBJ := $(TOP_MODEL_DIR)/obj
TOP_MODEL_LIB := $(TOP_MODEL_OBJ)/libVeu_top.a
TOP_MODEL_ROOT := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
TOP_MODEL_CHECKERS = $(foreach c,$(wildcard dv/checkers/eu_*_checker.sv),$(if $(shell grep -s -x '$(patsubst dv/checkers/%_checker.sv,%,$(c)).sv' rtl/eu_top.f),$(c)))
# Each program is compiled one source at a time through the object cache, so
# the harness files are compiled once for all programs and mutant copies.
TOP_MODEL_CXX := python3 dv/harness/cached_cxx.py g++ -O2 -std=c++17 -DVERILATOR=1 -DVM_COVERAGE=0 -DVM_SC=0 -DVM_TIMING=0 -DVM_TRACE=0 \
  -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0 -DVM_TRACE_SAIF=0 -DVM_VPI=0 -faligned-new \
  -I$(TOP_MODEL_OBJ) -I$(TOP_MODEL_ROOT)/include -I$(TOP_MODEL_ROOT)/include/vltstd \
  -Idv/harness -Idv/model -Idv/txts -Isw
TOP_MODEL_COMMON_CPP := dv/harness/eu_apb.cpp dv/harness/eu_channel.cpp dv/harness/eu_frame.cpp \
  dv/harness/eu_sts_frame.cpp dv/model/eu_model_tx.cpp
TOP_MODEL_LINK := $(TOP_MODEL_LIB) $(TOP_MODEL_OBJ)/libverilated.a -pthread -latomic -lcrypto $(COVERAGE_LINK)

# The eu_top model is built once as a library and linked into every top-level
# test program. Large functions are split, because gcc spends over ten
# minutes and 9 GB on the single largest one otherwise. Every generated file
# is compiled on its own, as in the mutant copies, so that the object cache
# serves them all.
$(TOP_MODEL_LIB): rtl/eu_top.f $(wildcard rtl/*.sv) $(wildcard dv/checkers/*.sv)
	mkdir -p $(TOP_MODEL_DIR)
	$(VERILATOR) $(VFLAGS_COMMON) --cc --build -j 2 --assert $(COVERAGE_VFLAGS) --x-assign unique --x-initial unique \
	  --top-module eu_top --prefix Veu_top -Mdir $(TOP_MODEL_OBJ) -CFLAGS "-O2 -std=c++17" \
	  --output-split-cfuncs 3000 --output-groups 0 \
	  -F rtl/eu_top.f $(TOP_MODEL_CHECKERS) > $(TOP_MODEL_DIR)/build.log 2>&1 \
	  || { tail -40 $(TOP_MODEL_DIR)/build.log; echo "FAIL top model: build"; exit 1; }
endif
