export PLATFORM = asap7
export DESIGN_NAME = eu_top
export DESIGN_NICKNAME = eucryptite

export EU_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(EU_ROOT)/rtl/,$(shell grep -v '^\s*$$' $(EU_ROOT)/rtl/eu_top.f))
export VERILOG_DEFINES = -DEU_ASAP7_MACROS
export SDC_FILE = $(EU_ROOT)/syn/eu_top.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# Every unit keeps its hierarchy, so that make compose finds its ports. The
# slang frontend names each module after its instance.
EU_UNITS = regs rx_front acq acq_corr sfd loop pcir fp fp_stream sts_corr sts_corr_acc tsr relay tx_seq sts_gen \
  sts_regs round tsr_range result_fifo
export SYNTH_KEEP_MODULES = $(foreach unit,$(EU_UNITS),eu_$(unit)$$eu_top.u_$(unit))
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
