export PLATFORM     = asap7

export SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export RTL_ROOT := $(abspath $(SYN_DIR)/..)

RAM_WRAPPERS = $(RTL_ROOT)/rtl/common/rf_ram_sp_asap7.sv $(RTL_ROOT)/rtl/common/rf_ram_1r1w_asap7.sv

# BLOCK names one laid-out unit, left unset it is the whole engine
BLOCK ?=
export BLOCK
BLOCK_LISTS = rf_fp_mul:fpu rf_ntt:ntt rf_keyx:keyx rf_ntru:ntru rf_ntru_core:ntru_core rf_ntru_gcd:ntru_gcd \
  rf_ntru_babai:ntru rf_ntru_ctrl:ntru rf_kgen_sample:kgen rf_kgen_check:kgen_check rf_kgen_image:kgen_image
BLOCK_LIST = $(patsubst $(BLOCK):%,%,$(filter $(BLOCK):%,$(BLOCK_LISTS)))

ifeq ($(BLOCK),)

# whole engine at full size, SYNTH_BUILD as lanes-pipes-slots-max_logn (the default build unless set)
SYNTH_BUILD ?= 2-2-2-10
export SYNTH_BUILD
SYNTH_BUILD_WORDS = $(subst -, ,$(SYNTH_BUILD))
export DESIGN_NAME  = rf_falcon_build
export DESIGN_NICKNAME = rf_falcon
export VERILOG_FILES = $(shell $(RTL_ROOT)/scripts/flist.sh $(RTL_ROOT)/rtl/rf_falcon.f $(RTL_ROOT)) $(RAM_WRAPPERS)
export VERILOG_TOP_PARAMS = LANES $(word 1,$(SYNTH_BUILD_WORDS)) PIPES $(word 2,$(SYNTH_BUILD_WORDS)) \
  SLOTS $(word 3,$(SYNTH_BUILD_WORDS)) MAX_LOGN $(word 4,$(SYNTH_BUILD_WORDS))
export SYNTH_HIERARCHICAL = 1

# rf_ntt falls under the size at which the flow keeps a module, and make pnr-boundary
# needs its boundary, so it is kept by name (slang names a module after its instance)
export SYNTH_KEEP_MODULES = rf_ntt$$rf_falcon_build.u_falcon.u_ntt

# units with several instances keep their boundary, so that make gls-top can merge the
# identical copies and verilate each unit once
export SYNTH_KEEP_UNITS = rf_fp_add rf_fp_mul rf_fpu_pipe rf_sampz_lane rf_keccak_sponge rf_keccak_reduce
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/keep_units.tcl

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

else

ifeq ($(BLOCK_LIST),)
$(error BLOCK $(BLOCK) is not one of the laid-out units: $(foreach b,$(BLOCK_LISTS),$(firstword $(subst :, ,$(b)))))
endif

# one unit at its default configuration, which is the default build
export DESIGN_NAME  = $(BLOCK)
export DESIGN_NICKNAME = $(BLOCK)
export VERILOG_FILES = $(shell $(RTL_ROOT)/scripts/flist.sh $(RTL_ROOT)/rtl/$(BLOCK_LIST).f $(RTL_ROOT)) $(RAM_WRAPPERS)
export SYNTH_HIERARCHICAL = 0
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# rf_keyx has 4,061 ports on 14,000 cells, and at 45 % the die edge holds only 2,588
# pins, so its core is sized for the pins. Two tracks between pins keep them from
# crowding the edges nearest the logic, and the pins then take all four edges.
ifeq ($(BLOCK),rf_keyx)
export CORE_UTILIZATION = 12
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif

# the input minimum delays at the boundary are as low as 40 ps, so hold is repaired
# with a small margin for the routed wires
export HOLD_SLACK_MARGIN = 5

# the unit's clock is missed by far in early placement, so the incremental
# repair is skipped, it leaves the router with DRT-9419
export SKIP_INCREMENTAL_REPAIR = 1

endif

export VERILOG_DEFINES = -D RF_ASAP7_MACROS
export SDC_FILE = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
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

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
