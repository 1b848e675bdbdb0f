# Espanola-SNN build, lint and test entry points

SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
JOBS ?= 2
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

# Independent goals and their parts run in parallel, sharing JOBS slots with every
# recursive make. A clean among the goals keeps the order as written, because it would
# otherwise race the builds.
ifeq ($(MAKELEVEL)$(filter clean,$(MAKECMDGOALS)),0)
MAKEFLAGS += -j$(JOBS)
endif

# Shipped tops: each is the core's file list rtl/esn_core.f and its own rtl/<top>.f
TOPS := esn_mem esn_sensor

top_files = $(shell sed -e 's/\#.*//' rtl/esn_core.f rtl/$(1).f 2>/dev/null)
TOP_LIST = @test -f rtl/$*.f || { echo "$@: file list rtl/$*.f not found"; exit 1; }

# Unit testbenches build with one compile job each, because several build at once
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -Irtl -Iinclude
# Every testbench is built with line coverage, which includes Verilator's branch points, unless
# COVERAGE=0. COVERAGE_TOGGLE=1 adds toggle coverage. Only the RTL is instrumented
# (dv/cover/coverage.vlt).
COVERAGE ?= 1
COVERAGE_TOGGLE ?=
COVERAGE_ON := $(filter 1,$(COVERAGE))
COVERAGE_FLAGS := --coverage-line $(if $(filter 1,$(COVERAGE_TOGGLE)),--coverage-toggle) \
  dv/cover/coverage.vlt
COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_DATA = $(abspath $(COVERAGE_BUILD))/data
DATA_DIR = $(if $(COVERAGE_ON),$(COVERAGE_DATA))
UNIT_VFLAGS := $(filter-out -j $(JOBS),$(VFLAGS)) -j 1 $(if $(COVERAGE_ON),$(COVERAGE_FLAGS))
RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Unit testbenches: dv/unit/<name>/tb_<name>.sv with a files.f beside it
UNITS := $(notdir $(wildcard dv/unit/*))
UNIT_LOGS := $(BUILD)/unit/logs

# Parts of the test target, the longest first; an included test list adds its own
TEST_PARTS := test-top model-check unit

.PHONY: all lint elab test unit mutants formal synth pnr clean coverage cover-report FORCE timing-model-esn_group timing-esn_mem timing-esn_sensor

# Reference model and top-level testbench rules, for esn_mem and esn_sensor
-include dv/model/model.mk
-include dv/tb/tb.mk
-include dv/tb/sensor.mk

# Each run writes its own data file, unit_<name>.dat for a unit testbench and <test>.dat for a
# test of the lists. The top-level builds keep their optimization.
ifneq ($(COVERAGE_ON),)
TB_VFLAGS += $(COVERAGE_FLAGS)
RUNFLAGS_PLAIN := $(RUNFLAGS)
TB_RUNFLAGS_PLAIN := $(TB_RUNFLAGS)
RUNFLAGS = $(RUNFLAGS_PLAIN) +verilator+coverage+file+$(COVERAGE_DATA)/unit_$*.dat
TB_RUNFLAGS = $(TB_RUNFLAGS_PLAIN) +verilator+coverage+file+$(COVERAGE_DATA)/$*.dat
endif

all: lint elab test mutants

lint: $(addprefix lint-verilator-,$(TOPS)) $(addprefix lint-slang-,$(TOPS))

lint-verilator-%:
	$(TOP_LIST)
	$(VERILATOR) --lint-only -Wall -Irtl rtl/esn_lint.vlt $(call top_files,$*) --top-module $*

lint-slang-%:
	$(TOP_LIST)
	$(SLANG) -q --top $* $(call top_files,$*)

elab: $(addprefix elab-,$(TOPS))

elab-%:
	$(TOP_LIST)
	TMPDIR=/tmp ESN_TOP=$* $(YOSYS) -q -c syn/elab.tcl

unit-%:
	@mkdir -p $(BUILD)/unit/$* $(DATA_DIR)
	$(VERILATOR) $(UNIT_VFLAGS) -Mdir $(BUILD)/unit/$* -o tb_$* --top-module tb_$* \
	  $(shell sed -e 's/\#.*//' dv/unit/$*/files.f) dv/unit/$*/tb_$*.sv > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/$*/build.log; exit 1; }
	$(BUILD)/unit/$*/tb_$* $(RUNFLAGS)

# One unit testbench with its log and exit status kept for the summary
unit-result-%:
	@mkdir -p $(UNIT_LOGS)
	@$(MAKE) --no-print-directory unit-$* > $(UNIT_LOGS)/$*.log 2>&1; \
	  echo $$? > $(UNIT_LOGS)/$*.status; \
	  grep -E '^(PASS|FAIL) ' $(UNIT_LOGS)/$*.log | tail -1 \
	  || echo "FAIL tb_$* (no result line, exit status $$(cat $(UNIT_LOGS)/$*.status))"

# A unit passes only with exit status 0 and its PASS line
unit:
	@rm -f $(addprefix $(UNIT_LOGS)/,$(addsuffix .status,$(UNITS)))
	@$(MAKE) --no-print-directory -k $(addprefix unit-result-,$(UNITS)) || true
	@passed=0; failures=""; \
	for name in $(UNITS); do \
	  status=$$(cat $(UNIT_LOGS)/$$name.status 2>/dev/null || echo 1); \
	  if [ "$$status" = 0 ] && grep -qE "^PASS tb_$$name([: ]|$$)" $(UNIT_LOGS)/$$name.log; then \
	    passed=$$((passed + 1)); \
	  else \
	    failures="$$failures $$name"; \
	  fi; \
	done; \
	echo "unit: $$passed passed, $$(echo $$failures | wc -w) failed"; \
	[ -z "$$failures" ] || { echo "unit: failing:$$failures (logs in $(UNIT_LOGS))"; exit 1; }

# Every part runs even if another fails, and each prints its own summary. The functional
# cover points of the top-level tests that ran are summed after them, and then the code
# coverage that the same runs wrote.
test:
	@mkdir -p $(BUILD)
	@rm -rf $(COVERAGE_DATA)
	@status=0; $(MAKE) --no-print-directory -k $(TEST_PARTS) || status=1; \
	  $(MAKE) --no-print-directory cover-report || status=1; \
	  $(if $(COVERAGE_ON),$(MAKE) --no-print-directory coverage || status=1, \
	    echo "coverage: not measured (COVERAGE=$(COVERAGE))"); exit $$status

COVER_TESTS ?= $(TB_TESTS) $(TB_SENSOR_TESTS)

cover-report:
	$(PYTHON) dv/cover/cover_report.py --logs $(TB_LOGS) $(SENSOR_LOGS) --tests "$(COVER_TESTS)" \
	  --points dv/cover/cover_points.tsv

# Code coverage of the last make test: its data files merged and summarized per RTL unit. A unit
# fails below COVERAGE_MIN percent of its lines or of its branches, counted without the lines
# that dv/cover/coverage_waivers.tsv lists with their reasons. Every unit testbench and every
# test of the lists must have written its data file. A failing test ends in $fatal, which
# exits before Verilator writes the data, so the files of the known failures are only noted.
COVERAGE_MIN ?= 90
COVERAGE_KNOWN = $(TB_KNOWN_FAIL) $(TB_SENSOR_KNOWN_FAIL)
COVERAGE_EXPECT = $(addprefix unit_,$(UNITS)) \
  $(filter-out $(COVERAGE_KNOWN),$(TB_TESTS) $(TB_SENSOR_TESTS))

# A testbench is built again when its flags change, for example with COVERAGE=0, but not for
# another JOBS
TB_VFLAGS_KEPT = $(strip $(filter-out -j $(JOBS),$(TB_VFLAGS)))

%/vflags: FORCE
	@mkdir -p $(@D)
	@echo '$(TB_VFLAGS_KEPT)' | cmp -s - $@ || echo '$(TB_VFLAGS_KEPT)' > $@

FORCE:

coverage:
	$(PYTHON) dv/cover/coverage_summary.py --data $(COVERAGE_DATA) --expect $(COVERAGE_EXPECT) \
	  --known $(COVERAGE_KNOWN) --merged $(COVERAGE_BUILD)/merged.dat \
	  --sources $(call top_files,esn_mem) $(call top_files,esn_sensor) \
	  --waivers dv/cover/coverage_waivers.tsv --minimum $(COVERAGE_MIN)

# Deliberate test bugs from dv/mutants/mutants.tsv, each on a copy of the sources
# (MUTANTS=m01,m02 picks rows). The script takes a
# job slot from make for each row it runs beside its first. The rows that build a top-level
# testbench start first, at most TOP_BUILDS at once because each build peaks at about 2 GB,
# and each takes TOP_JOBS slots for its own compile jobs. ROW_JOBS sets the compile jobs of
# every other row.
ROW_JOBS ?= 1
TOP_JOBS ?= 2
TOP_BUILDS ?= 3

mutants:
	+$(PYTHON) dv/mutants/mutants.py run --build $(BUILD)/$@ --jobs $(JOBS) --row-jobs $(ROW_JOBS) \
	  --top-jobs $(TOP_JOBS) --top-builds $(TOP_BUILDS) \
	  $(if $(MUTANTS),--only $(MUTANTS))

# Proofs: every task of every dv/formal/<harness>/<harness>.sby, JOBS tasks at a time, each under
# its own sby timeout of at most ten minutes (FORMAL=launch,accum_lanes_sums picks harnesses or
# tasks). A task passes only when it is proved; a timeout, an undecided result or a
# counterexample fails the target.
formal:
	$(PYTHON) dv/formal/formal.py --build $(BUILD)/formal --jobs $(JOBS) $(if $(FORMAL),--only $(FORMAL))

# ASAP7 synthesis and slow-corner timing through the OpenROAD flow in $(FLOW_HOME).
# The flow runs serially (-j1) because its rule for the Yosys netlist and SDC names two
# targets, and a parallel make starts two identical Yosys runs on the same files.
SYN_TOP ?= esn_spu esn_group
SYN_FLOW = $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  ESN_ROOT=$(CURDIR) SYN_TOP=$* WORK_HOME=$(abspath $(BUILD))/syn FLOW_VARIANT=base NUM_CORES=$(JOBS)

# make synth also times both whole tops, each with the group by its model (timing-<top> below).
# Its goals share the group's synthesis folder, so they run one after another.
synth: $(addprefix synth-,$(SYN_TOP)) timing-esn_mem timing-esn_sensor
.NOTPARALLEL: synth

synth-%:
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	TMPDIR=/tmp $(SYN_FLOW) synth
	TMPDIR=/tmp $(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=timing

# esn_sensor holds the same four groups as esn_mem. Its own run maps everything else with the
# groups as black boxes (variant shared), syn/assemble.py adds the group modules of the esn_mem
# netlist, and the assembled netlist is timed flat like any other (variant base). The esn_mem
# netlist is brought up to date first, so both tops always carry the same groups.
SYN_RESULTS = $(abspath $(BUILD))/syn/results/asap7
SYN_ASSEMBLED = $(abspath $(BUILD))/syn/assembled/esn_sensor
syn_flow = $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  ESN_ROOT=$(CURDIR) SYN_TOP=$(1) WORK_HOME=$(abspath $(BUILD))/syn FLOW_VARIANT=$(2) NUM_CORES=$(JOBS)

synth-esn_sensor:
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	TMPDIR=/tmp $(call syn_flow,esn_mem,base) $(SYN_RESULTS)/esn_mem/base/1_2_yosys.v
	TMPDIR=/tmp $(call syn_flow,esn_sensor,shared) SYNTH_BLACKBOXES=esn_group \
	  $(SYN_RESULTS)/esn_sensor/shared/1_2_yosys.v
	@mkdir -p $(SYN_ASSEMBLED)
	$(PYTHON) syn/assemble.py --top esn_sensor --unit esn_group \
	  --netlist $(SYN_RESULTS)/esn_sensor/shared/1_2_yosys.v \
	  --source $(SYN_RESULTS)/esn_mem/base/1_2_yosys.v \
	  --output $(SYN_ASSEMBLED)/1_2_yosys.v --stat $(SYN_ASSEMBLED)/synth_stat.txt
	rm -f $(SYN_RESULTS)/esn_sensor/base/1_*
	TMPDIR=/tmp $(call syn_flow,esn_sensor,base) SYNTH_NETLIST_FILES=$(SYN_ASSEMBLED)/1_2_yosys.v \
	  CACHED_REPORTS=$(SYN_ASSEMBLED)/synth_stat.txt synth
	TMPDIR=/tmp $(call syn_flow,esn_sensor,base) run RUN_SCRIPT=$(abspath syn/timing.tcl) \
	  RUN_LOG_NAME_STEM=timing

# Whole-top timing with each group replaced by its timing model. The group is synthesized and
# timed on its own, and that run writes a model per corner. The top is synthesized with the group
# as a black box and timed flat with the models and an abstract view in the group's place, so the
# paths between the core's units and the groups are timed too. The group's own report and the
# top's together cover the whole design.
SYN_MODELS = $(abspath $(BUILD))/syn/models
SYN_GROUP = $(SYN_RESULTS)/esn_group/base
SYN_GROUP_MODEL = $(SYN_MODELS)/esn_group/esn_group.lef

$(SYN_GROUP_MODEL): $(call top_files,esn_mem) $(wildcard syn/*)
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	TMPDIR=/tmp $(call syn_flow,esn_group,base) synth
	rm -f $(SYN_GROUP)/esn_group_WC.lib $(SYN_GROUP)/esn_group_BC.lib $@
	TMPDIR=/tmp $(call syn_flow,esn_group,base) ESN_TIMING_MODEL=1 run \
	  RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=timing
	@mkdir -p $(SYN_MODELS)/esn_group
	cp $(SYN_GROUP)/esn_group_WC.lib $(SYN_GROUP)/esn_group_BC.lib \
	  $(abspath $(BUILD))/syn/reports/asap7/esn_group/base/synth_stat.txt $(SYN_MODELS)/esn_group/
	$(PYTHON) syn/block_lef.py --netlist $(SYN_GROUP)/1_2_yosys.v --module esn_group --output $@

timing-model-esn_group: $(SYN_GROUP_MODEL)

# OpenSTA's netlist reader refuses parameter overrides on an instance, and the group's black box
# instances keep theirs, so they are dropped before timing (the group model has no parameters)
timing-esn_mem timing-esn_sensor: timing-%: $(SYN_GROUP_MODEL)
	TMPDIR=/tmp $(call syn_flow,$*,model) SYNTH_BLACKBOXES=esn_group \
	  $(SYN_RESULTS)/$*/model/1_2_yosys.v
	perl -0pi -e 's/esn_group #\(\n(?:\s*\.\w+\([^)]*\),?\n)*\s*\) /esn_group /g' \
	  $(SYN_RESULTS)/$*/model/1_2_yosys.v
	TMPDIR=/tmp $(call syn_flow,$*,model) ESN_BLOCKS=esn_group ESN_BLOCK_DIR=$(SYN_MODELS) run \
	  RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=timing

# ASAP7 layout through the same flow and constraints, from floorplan to the final reports. A
# block past 40,000 cells does not fit the flow's memory and time on a 24 GB machine, so the
# SPU, the group, the core and the binner are laid out unit by unit, down to units below that
# size. The accumulator's lanes are laid out at four lanes (syn/config.mk), and the S-Buffer's
# loader and ring, which have no size parameter, whole. syn/corners.tcl reports each corner's
# slack, and syn/pnr_report.py sums the reports up and fails a block that misses.
PNR_SPU = esn_gap_decoder esn_fetch_header esn_fetch_pair esn_fetch_walker esn_fetch_dispatch \
  esn_launch esn_im2col esn_mask_filter esn_accum_issue esn_accum_lanes esn_ram_1r1w
PNR_GROUP = esn_commit esn_neuron esn_gap_row_encoder esn_gap_writer
PNR_CORE = esn_seq esn_sched esn_dma esn_dir_prefetch esn_sbuf_check esn_sbuf_loader \
  esn_sbuf_ring esn_mbuf esn_wfetch esn_regs esn_sync_reset
PNR_BINNER = esn_binner_regs esn_binner_intake esn_binner_sets esn_binner_scan \
  esn_binner_class esn_binner_results
PNR_TOP ?= $(PNR_SPU) $(PNR_GROUP) $(PNR_CORE) $(PNR_BINNER)
PNR_PARALLEL ?= 1
PNR_WORK = $(abspath $(BUILD))/pnr

# Detailed routing takes about 8 GB for a block of 30,000 cells, far more than the other steps,
# so at most PNR_ROUTES blocks route at once, each holding one lock of PNR_LOCKS
PNR_ROUTES ?= 1
PNR_LOCKS ?= $(PNR_WORK)
PNR_FLOW = $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  ESN_ROOT=$(CURDIR) SYN_TOP=$* WORK_HOME=$(PNR_WORK) FLOW_VARIANT=base NUM_CORES=$(JOBS)

# Every block is laid out, PNR_PARALLEL at a time, each with its log in $(PNR_WORK)/<block>.log,
# and the target fails when any block misses
pnr:
	@mkdir -p $(PNR_WORK)
	@rm -f $(PNR_WORK)/*.summary
	@printf '%s\n' $(PNR_TOP) | xargs -P $(PNR_PARALLEL) -I{} sh -c \
	  '$(MAKE) --no-print-directory pnr-{} > $(PNR_WORK)/{}.log 2>&1; echo "pnr {}: exit $$?"'
	@failed=0; for block in $(PNR_TOP); do \
	  if [ -s $(PNR_WORK)/$$block.summary ]; then cat $(PNR_WORK)/$$block.summary; \
	  else echo "pnr $$block: no summary, the flow stopped (see $(PNR_WORK)/$$block.log)"; fi; \
	  grep -q "^pnr $$block: PASS$$" $(PNR_WORK)/$$block.summary 2>/dev/null || failed=$$((failed + 1)); \
	done; \
	echo "pnr: $$failed of $(words $(PNR_TOP)) blocks failed"; test $$failed -eq 0

pnr-%:
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@rm -f $(PNR_WORK)/$*.summary
	TMPDIR=/tmp $(PNR_FLOW) grt
	@mkdir -p $(PNR_LOCKS); slot=0; while :; do \
	  flock -n -E 75 $(PNR_LOCKS)/route-$$slot.lock env TMPDIR=/tmp $(PNR_FLOW) route; \
	  status=$$?; test $$status -eq 75 || exit $$status; \
	  slot=$$(( (slot + 1) % $(PNR_ROUTES) )); sleep 10; \
	done
	TMPDIR=/tmp $(PNR_FLOW) finish
	TMPDIR=/tmp $(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/corners.tcl) RUN_LOG_NAME_STEM=corners
	$(PYTHON) syn/pnr_report.py $(PNR_WORK) asap7 $* base > $(PNR_WORK)/$*.summary 2>&1; \
	  status=$$?; cat $(PNR_WORK)/$*.summary; exit $$status

# Reset check of a synthesized netlist in Icarus, outside the test command. The whole tops are
# the top netlist of make timing-<top> with its group black boxes filled from the group's netlist,
# and a missing or outdated netlist runs that target. Any other block takes the netlist of
# make synth-<block>. Every flop and RAM starts unknown. dv/gls/<top>.tsv lists the control
# outputs that must be known in every cycle after reset and the payload ports that may stay
# unknown, and every other output must be known at the end. The compile and the run each have
# GLS_TIMEOUT and an address space of GLS_MEMORY bytes.
GLS_TOP ?= esn_mem
GLS_CYCLES ?= 400
GLS_TIMEOUT ?= 3h
GLS_MEMORY ?= 14000000000
IVERILOG ?= iverilog
VVP ?= vvp
GLS_BUILD = $(abspath $(BUILD))/gls
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_WHOLE_TOPS = esn_mem esn_sensor
gls_netlist = $(if $(filter $(GLS_WHOLE_TOPS),$(1)),$(GLS_BUILD)/$(1)/netlist.v,$(SYN_RESULTS)/$(1)/base/1_2_yosys.v)
GLS_RUN = /usr/bin/time -v prlimit --as=$(GLS_MEMORY) timeout $(GLS_TIMEOUT)
GLS_STAMP = perl -MTime::HiRes=time -pe 'BEGIN { $$start = time } $$_ = sprintf("%9.1f %s", time - $$start, $$_)'
GLS_FIGURES = awk '/Elapsed \(wall/ { wall = $$NF } /Maximum resident/ { peak = $$NF / 1048576 } \
  END { printf "%s, peak %.2f GB", wall, peak }'

.PHONY: gls gls-tb

gls: $(addprefix gls-,$(GLS_TOP))

$(SYN_RESULTS)/esn_mem/model/1_2_yosys.v: $(call top_files,esn_mem) $(wildcard syn/*)
	$(MAKE) --no-print-directory timing-esn_mem

$(SYN_RESULTS)/esn_sensor/model/1_2_yosys.v: $(call top_files,esn_sensor) $(wildcard syn/*)
	$(MAKE) --no-print-directory timing-esn_sensor

$(SYN_RESULTS)/%/base/1_2_yosys.v:
	@echo "$@ is missing, make synth-$* writes it"; exit 1

$(GLS_BUILD)/%/netlist.v: $(SYN_RESULTS)/%/model/1_2_yosys.v $(SYN_GROUP_MODEL)
	@mkdir -p $(@D)
	$(PYTHON) syn/assemble.py --top $* --unit esn_group --netlist $< --source $(SYN_GROUP)/1_2_yosys.v \
	  --output $@ --stat $(@D)/netlist_stat.txt

# The check itself: 1 the name of the check, 2 the top, 3 the netlist, 4 more testbench options
define gls_check
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@test -f dv/gls/$(2).tsv || { echo "$(1): control list dv/gls/$(2).tsv not found"; exit 1; }
	@mkdir -p $(GLS_BUILD)/$(1)
	$(PYTHON) dv/gls/gls_tb.py --netlist $(3) --top $(2) --controls dv/gls/$(2).tsv \
	  --cycles $(GLS_CYCLES) --label $(1) $(4) --output $(GLS_BUILD)/$(1)/tb_$(1).v
	@echo "$(1): compiling $(3)"
	@$(GLS_RUN) $(IVERILOG) -g2005 -o $(GLS_BUILD)/$(1)/tb_$(1).vvp -s tb_$(1) \
	  $(GLS_BUILD)/$(1)/tb_$(1).v $(3) dv/gls/asap7_rams.v \
	  $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v > $(GLS_BUILD)/$(1)/compile.log 2>&1 \
	  || { status=$$?; grep -v ': sorry: ifnone' $(GLS_BUILD)/$(1)/compile.log | tail -n 30; \
	       echo "FAIL $(1): compile ended with status $$status, 124 for the time limit" \
	         "(log in $(GLS_BUILD)/$(1)/compile.log)"; exit 1; }
	@echo "$(1): compile $$($(GLS_FIGURES) $(GLS_BUILD)/$(1)/compile.log)"
	@set -o pipefail; $(GLS_RUN) $(VVP) -n $(GLS_BUILD)/$(1)/tb_$(1).vvp 2> $(GLS_BUILD)/$(1)/run.time \
	  | $(GLS_STAMP) > $(GLS_BUILD)/$(1)/run.log \
	  || { status=$$?; tail -n 30 $(GLS_BUILD)/$(1)/run.time $(GLS_BUILD)/$(1)/run.log; \
	       echo "FAIL $(1): simulation ended with status $$status, 124 for the time limit" \
	         "(log in $(GLS_BUILD)/$(1)/run.log)"; exit 1; }
	@echo "$(1): run $$($(GLS_FIGURES) $(GLS_BUILD)/$(1)/run.time), $$(awk \
	  '/reset released/ { start = $$1 } $$2 == "cycle" { now = $$1; cycles = $$3 } \
	  END { if (now > start) printf "%d cycles after reset in %.1f s, %.2f cycles/s", \
	  cycles, now - start, cycles / (now - start) }' $(GLS_BUILD)/$(1)/run.log)"
	@grep -E '^ *[0-9.]+ (ERROR|NOTE)' $(GLS_BUILD)/$(1)/run.log | head -n 40 || true
	@grep -E '^ *[0-9.]+ (PASS|FAIL) $(1):' $(GLS_BUILD)/$(1)/run.log | sed -e 's/^ *[0-9.]* //' \
	  || { echo "FAIL $(1): no result line (log in $(GLS_BUILD)/$(1)/run.log)"; exit 1; }
	@grep -qE '^ *[0-9.]+ PASS $(1):' $(GLS_BUILD)/$(1)/run.log
endef

gls-%:
	$(MAKE) --no-print-directory $(call gls_netlist,$*)
	$(call gls_check,gls_$*,$*,$(call gls_netlist,$*))

# The core of a whole top with the groups as black boxes whose control outputs are tied low and
# whose other outputs are unknown. It checks the core's units and the reset synchronizer, not the
# top, and it notes the group inputs that the core leaves unknown.
GLS_STUB = --stub esn_group --stub-netlist $(SYN_GROUP)/1_2_yosys.v --stub-controls dv/gls/esn_group.tsv

gls-core-%: $(SYN_RESULTS)/%/model/1_2_yosys.v $(SYN_GROUP_MODEL)
	@mkdir -p $(GLS_BUILD)/$*
	$(PYTHON) -c 'import sys; sys.path.insert(0, "syn"); import assemble, pathlib; \
	  pathlib.Path(sys.argv[2]).write_text(assemble.drop_parameters(pathlib.Path(sys.argv[1]).read_text(), ["esn_group"]))' \
	  $< $(GLS_BUILD)/$*/core.v
	$(call gls_check,gls_core_$*,$*,$(GLS_BUILD)/$*/core.v,$(GLS_STUB))

# One top-level test on the esn_mem netlist in Verilator, with the testbench of dv/tb but without
# the checker binds, the cover binds and the performance monitors, which reach into the RTL
# hierarchy. Their package is kept, because the testbench prints its counts. Module inlining
# stays on, because the cells would otherwise remain 3.4 M separate modules.
GLS_TEST ?= top_smoke
GLS_TB_BUILD = $(GLS_BUILD)/tb
GLS_TB_VFLAGS = $(filter-out -fno-inline $(COVERAGE_FLAGS),$(TB_VFLAGS))

gls-tb: $(GLS_BUILD)/esn_mem/netlist.v $(TB_MODEL_LIB)
	$(if $(TB_ARGS_$(GLS_TEST)),,$(error gls-tb: no test named $(GLS_TEST)))
	@mkdir -p $(GLS_TB_BUILD)
	sed -n '/^package esn_perf_pkg;/,/^endpackage/p' dv/tb/esn_perf_mon.sv > $(GLS_TB_BUILD)/esn_perf_pkg.sv
	@echo "gls-tb: building tb_esn_mem on $<"
	@$(GLS_RUN) $(VERILATOR) $(GLS_TB_VFLAGS) -Mdir $(GLS_TB_BUILD) -o tb_esn_mem --top-module tb_esn_mem \
	  rtl/esn_pkg.sv $(GLS_TB_BUILD)/esn_perf_pkg.sv $(filter-out $(TB_DIR)/esn_perf_mon.sv,$(TB_SRCS)) \
	  $< dv/gls/asap7_rams.v $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v \
	  $(abspath $(TB_MODEL_LIB)) > $(GLS_TB_BUILD)/build.log 2>&1 \
	  || { status=$$?; tail -n 40 $(GLS_TB_BUILD)/build.log; \
	       echo "FAIL gls-tb: build ended with status $$status, 124 for the time limit"; exit 1; }
	@echo "gls-tb: build $$($(GLS_FIGURES) $(GLS_TB_BUILD)/build.log)"
	@$(GLS_RUN) $(GLS_TB_BUILD)/tb_esn_mem $(or $(TB_RUNFLAGS_PLAIN),$(TB_RUNFLAGS)) $(TB_ARGS_$(GLS_TEST)) \
	  +name=$(GLS_TEST) > $(GLS_TB_BUILD)/$(GLS_TEST).log 2>&1; \
	  status=$$?; grep -vE '^\s' $(GLS_TB_BUILD)/$(GLS_TEST).log | tail -n 20; \
	  echo "gls-tb: run $$($(GLS_FIGURES) $(GLS_TB_BUILD)/$(GLS_TEST).log)"; exit $$status

clean:
	rm -rf $(BUILD)
