export PLATFORM = asap7
export DESIGN_NAME = eu_acq_tb
export DESIGN_NICKNAME = acq
export EU_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES = $(addprefix $(EU_ROOT)/rtl/,$(shell grep -E '^eu_(pkg|acq_pkg|regs_pkg|.*_if|ram_.*|acq_.*|acq)\.sv$$' $(EU_ROOT)/rtl/eu_top.f)) $(EU_ROOT)/dv/acq/eu_acq_tb.sv
export VERILOG_DEFINES = -DEU_ASAP7_MACROS
export SDC_FILE = $(EU_ROOT)/syn/eu_top.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
