# OpenROAD flow configuration for ASAP7 at 533 MHz; SYN_TOP picks the block
export PLATFORM = asap7
export DESIGN_NAME ?= $(SYN_TOP)
export DESIGN_NICKNAME = $(DESIGN_NAME)
export ESN_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# The binner's modules and the sensor top are listed in rtl/esn_sensor.f
ESN_TOP_LIST = $(if $(filter esn_binner% esn_sensor,$(DESIGN_NAME)),esn_sensor,esn_mem)
export VERILOG_FILES = $(wildcard $(addprefix $(ESN_ROOT)/,$(shell sed -e 's/\#.*//' $(ESN_ROOT)/rtl/esn_core.f $(ESN_ROOT)/rtl/$(ESN_TOP_LIST).f)))
export SDC_FILE = $(ESN_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The groups and the tops are synthesized hierarchically, each unit of syn/canonicalize.tcl mapped once
# per parameter set. The frontend's instance caching, which shares those modules, is used only here.
ESN_HIERARCHICAL_TOPS = esn_group esn_core esn_mem esn_sensor
export SYNTH_HIERARCHICAL ?= $(if $(filter $(DESIGN_NAME),$(ESN_HIERARCHICAL_TOPS)),1,0)
ifeq ($(SYNTH_HIERARCHICAL),1)
export SYNTH_SLANG_ARGS = --disable-instance-caching=false
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
endif

# Small register arrays become flops and hierarchical runs mark the units they keep
export SYNTH_CANONICALIZE_TCL = $(ESN_ROOT)/syn/canonicalize.tcl
export ADDER_MAP_FILE :=

# RAM wrappers over 4,096 bits become tiles of these macros
export VERILOG_DEFINES = -D ESN_ASAP7_RAMS
ESN_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach m,$(ESN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ESN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Units timed by their models (ESN_BLOCKS) have an abstract view and a model per corner in
# ESN_BLOCK_DIR/<unit>. They are left out of ADDITIONAL_LIBS, which synthesis also reads.
ESN_BLOCKS ?=
ESN_BLOCK_VIEWS = $(foreach b,$(ESN_BLOCKS),$(ESN_BLOCK_DIR)/$(b)/$(b))
export ADDITIONAL_LEFS += $(addsuffix .lef,$(ESN_BLOCK_VIEWS))

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(addsuffix _WC.lib,$(ESN_BLOCK_VIEWS))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(addsuffix _BC.lib,$(ESN_BLOCK_VIEWS))
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Two units hold too few cells for the utilization rule to leave room for their pins and tap
# cells, so they get a fixed die
ifeq ($(DESIGN_NAME),esn_sync_reset)
export DIE_AREA = 0 0 10 10
export CORE_AREA = 1 1 9 9
else ifeq ($(DESIGN_NAME),esn_binner_sets)
export DIE_AREA = 0 0 20 20
export CORE_AREA = 1 1 19 19
else
export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY ?= 0.55

# Timing repair aims past zero slack, because detailed routing moved the hold slack of esn_commit
# by up to 22 ps from the estimate after global routing
export SETUP_SLACK_MARGIN ?= 20
export HOLD_SLACK_MARGIN ?= 30

# Timing repair after clock tree synthesis and global routing may add as many buffers as the hold
# fixes at the ports need
export PRE_CTS_TCL = $(ESN_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ESN_ROOT)/syn/hold_repair.tcl

# Layout sizes
#
# The accumulator's lanes are laid out at four of their sixteen lanes, and the accumulator's own
# lane mask RAM, which it builds from flops, as a block of its own (make pnr)
ifeq ($(DESIGN_NAME),esn_accum_lanes)
export VERILOG_TOP_PARAMS = Lanes 4
endif
ifeq ($(DESIGN_NAME),esn_ram_1r1w)
export VERILOG_TOP_PARAMS = Depth 128 Width 16 Slices 1
endif
