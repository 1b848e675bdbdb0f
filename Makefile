# Espanola-SNN build, lint and test entry points

SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
JOBS ?= 2
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

RTL_MEM := $(shell sed -e 's/\#.*//' rtl/esn_mem.f)

VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -Irtl -Iinclude
RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Unit testbenches: dv/unit/<name>/tb_<name>.sv with a files.f beside it
UNITS := $(notdir $(wildcard dv/unit/*))
.PHONY: all lint elab test unit mutants synth clean

# Reference model and top-level testbench rules, for esn_mem and esn_sensor
-include dv/model/model.mk
-include dv/tb/tb.mk
-include dv/tb/sensor.mk

all: lint elab test

lint:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/esn_lint.vlt $(RTL_MEM) --top-module esn_mem
	$(SLANG) -q --top esn_mem $(RTL_MEM)

elab:
	TMPDIR=/tmp $(YOSYS) -q -c syn/elab.tcl

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/unit/$* -o tb_$* --top-module tb_$* \
	  $(shell sed -e 's/\#.*//' dv/unit/$*/files.f) dv/unit/$*/tb_$*.sv > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/$*/build.log; exit 1; }
	$(BUILD)/unit/$*/tb_$* $(RUNFLAGS)

unit: $(addprefix unit-,$(UNITS))

# Unit tests, the model's own checks and the top-level list; every part runs even if one fails
test:
	@mkdir -p $(BUILD)
	@status=0; \
	  $(MAKE) --no-print-directory -k unit || status=1; \
	  $(MAKE) --no-print-directory model-check || status=1; \
	  $(MAKE) --no-print-directory test-top || status=1; \
	  exit $$status

# Deliberate test bugs from dv/mutants/mutants.tsv, each applied to a copy of the sources
mutants:
	$(PYTHON) dv/mutants/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

# ASAP7 synthesis and slow-corner timing through the OpenROAD flow in $(FLOW_HOME)
SYN_TOP ?= esn_spu esn_group
SYN_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  ESN_ROOT=$(CURDIR) SYN_TOP=$* WORK_HOME=$(abspath $(BUILD))/syn FLOW_VARIANT=base NUM_CORES=$(JOBS)

synth: $(addprefix synth-,$(SYN_TOP))

synth-%:
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	TMPDIR=/tmp $(SYN_FLOW) synth
	TMPDIR=/tmp $(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=timing

clean:
	rm -rf $(BUILD)
