export PLATFORM     = asap7
export DESIGN_NAME  = rf_falcon_build
export DESIGN_NICKNAME = rf_falcon

export SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export RTL_ROOT := $(abspath $(SYN_DIR)/..)

# default build at full size
export VERILOG_FILES = $(shell $(RTL_ROOT)/scripts/flist.sh $(RTL_ROOT)/rtl/rf_falcon.f $(RTL_ROOT)) $(RTL_ROOT)/rtl/common/rf_ram_sp_asap7.sv $(RTL_ROOT)/rtl/common/rf_ram_1r1w_asap7.sv
export VERILOG_DEFINES = -D RF_ASAP7_MACROS
export VERILOG_TOP_PARAMS = LANES 2 PIPES 2 SLOTS 2 MAX_LOGN 10
export SDC_FILE = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# every inferred array over 4,096 bits fails synthesis, the wrappers put them in macros
export SYNTH_MEMORY_MAX_BITS = 4096

# one-port macros behind rf_ram_sp_asap7, 1R1W register files behind rf_ram_1r1w_asap7
RAM_NAMES = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(RAM_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
