# one config for every unit: UNIT names the top, BUILD the size (large or small)
UNIT ?= zk_demod
BUILD ?= large
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
FAKERAMS := fakeram7_2048x39 fakeram7_256x32 fakeram7_64x256

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_$(BUILD)

export VERILOG_FILES = $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/zk_demod_$(BUILD).f))
export SDC_FILE = $(REPO)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# constant tables (the FFT twiddles, the shifted zk_chest filter taps) become
# ROMs above the flow's default limit, which map to logic, so the limit is raised
# and syn/summary.py holds every writable memory to 4,096 bits instead
export SYNTH_MEMORY_MAX_BITS = 131072

export ADDITIONAL_LEFS = $(foreach m,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
