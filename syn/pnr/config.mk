# one unit of the block through the stock flow, chosen by PNR_UNIT
export PNR_UNIT ?= ppl_job_queue
# the module behind the unit, whose reduced variant carries the suffix _reduced
export PNR_DESIGN_NAME ?= $(patsubst %_reduced,%,$(PNR_UNIT))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_DESIGN_NAME)
export DESIGN_NICKNAME = $(PNR_UNIT)

export PROJECT_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell cat $(PROJECT_ROOT)/rtl/ppl_fft_top.f))
export SDC_FILE = $(PROJECT_ROOT)/syn/pnr/unit.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 1
export SYNTH_MEMORY_MAX_BITS = 17408

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# fakeram_64x20 serves only the reduced buffer pool
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeram_512x8.lef \
                         $(PLATFORM_DIR)/lef/fakeram_64x20.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram_512x8.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram_64x20.lib
export GDS_ALLOW_EMPTY = fake.*
export PDN_TCL = $(PROJECT_ROOT)/syn/pnr/pdn.tcl

# macros keep a channel wide enough for tap rows between them
export MACRO_PLACE_HALO = 4 4

export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60

# share of the period outside the unit on its inputs (syn/pnr/unit.sdc)
export PNR_INPUT_SHARE ?= 0.35
