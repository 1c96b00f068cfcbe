export PLATFORM = asap7
export DESIGN_NAME = ppl_fft_top
export DESIGN_NICKNAME = poplar_fft

export PROJECT_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell cat $(PROJECT_ROOT)/rtl/ppl_fft_top.f))
export SDC_FILE = $(PROJECT_ROOT)/syn/ppl_fft_top.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 1

# yosys reads the twiddle table as a 1024 x 17 ROM per port and maps it to logic, which the
# default limit for flop memories would refuse
export SYNTH_MEMORY_MAX_BITS = 17408

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# sample buffer banks are built from these macros inside ppl_sram_sp
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeram_512x8.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram_512x8.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
