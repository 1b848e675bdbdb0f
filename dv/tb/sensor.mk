# Binner model and its cross-check, and the top-level esn_sensor testbench

BINNER_SRCS := $(MODEL_DIR)/esn_binner_model.c
BINNER_HDRS := $(MODEL_DIR)/esn_binner_model.h $(MODEL_HDRS)

.PHONY: model-binner sensor-build sensor-list test-sensor test-sensor-long

$(MODEL_BUILD)/esn_binner: $(MODEL_DIR)/esn_binner_main.c $(BINNER_SRCS) $(BINNER_HDRS) \
  $(filter-out %/esn_dpi.c %/esn_scenario.c,$(MODEL_SRCS))
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(filter %.c,$^)

model-binner: $(MODEL_BUILD)/esn_binner
	$(PYTHON) $(MODEL_DIR)/binner_crosscheck.py --model $< --seed $(SEED)

model-check: model-binner

# The sensor list runs as a part of make test
TEST_PARTS += test-sensor

SENSOR_BUILD := $(BUILD)/sensor
SENSOR_LOGS := $(SENSOR_BUILD)/logs
SENSOR_BIN := $(SENSOR_BUILD)/tb_esn_sensor
SENSOR_RTL_LIST := rtl/esn_sensor.f
SENSOR_RTL = $(call top_files,esn_sensor) $(wildcard rtl/checkers/*.sv)
SENSOR_SRCS := $(TB_DIR)/esn_tb_pkg.sv $(TB_DIR)/esn_axi_mem.sv $(TB_DIR)/esn_axi_chk.sv \
  $(TB_DIR)/tb_esn_sensor.sv
SENSOR_MODEL_SRCS := $(MODEL_SRCS) $(HEADER_DPI_SRCS) $(BINNER_SRCS) $(MODEL_DIR)/esn_sensor_dpi.c
SENSOR_MODEL_OBJS := $(patsubst %.c,$(TB_BUILD)/model/%.o,$(notdir $(SENSOR_MODEL_SRCS)))
SENSOR_MODEL_LIB := $(SENSOR_BUILD)/libesn_sensor_model.a

# Each test is a name and its plusargs: +test picks the sequence (stream, enable, abort, reset,
# race, scan_error, reenable, enable_running, scan_error_running, class_error, abort_scan,
# result_race, bin_starts), +spec is the chain that every inference runs (its first layer reads
# the binner's regions, so it has cin=2), +stream and +stream2 are the word streams (keys in
# esn_sensor_dpi.c), +window and +idle the binner settings and +cls_bp the backpressure on
# m_axis_cls in percent. +held=1 fails the test unless a word was held with both sets full,
# and +wrap=1 unless a window crossed 2^32. +abort_class=1 aborts after the first class word
# instead of after +after_reads read bursts, and +reset_class=1 resets the block while a class word
# is presented instead of at a random point of a chain. +status_every=N compares the binner counters and
# BIN_STATUS every N words while the stream runs, and +probe=1 reads BIN_WINDOWS in and after
# each idle close that a word is aimed at and expects the close to show from the cycle after it,
# as the interface gives it. +results=0 leaves the chain result registers unread.
TB_SENSOR_TESTS := sensor_smoke sensor_rates sensor_window_long sensor_wrap sensor_backward \
  sensor_range sensor_still_markers sensor_still_idle sensor_idle_edges sensor_backpressure \
  sensor_enable sensor_abort sensor_abort_class sensor_reset sensor_race sensor_scan_error \
  sensor_reenable sensor_enable_running sensor_scan_error_running sensor_class_error \
  sensor_abort_scan sensor_idle_close sensor_counters_live sensor_result_race sensor_header \
  sensor_class_read_error
TB_SENSOR_TESTS += sensor_reset_class sensor_bin_starts
TB_SENSOR_TESTS_LONG := sensor_map_128 sensor_deep sensor_many

# Known failures, one reason each (none at present)
TB_SENSOR_KNOWN_FAIL :=

SENSOR_CHAIN := h=16 w=16 cin=2 cout=10 k=3 t=2 cls=1
SENSOR_DEEP := h=24 w=20 cin=2 cout=16 k=5 s=2 t=4 wi=6 wo=3; cout=24 k=3; cout=12 k=1 cls=1

TB_ARGS_sensor_smoke := +verilator+seed+101 +test=stream +seed=101 +spec="$(SENSOR_CHAIN)" \
  +window=200 +stream="words=400 step=5 gap=60"
TB_ARGS_sensor_rates := +verilator+seed+102 +test=stream +seed=102 +window=60 +cls_bp=60 \
  +spec="h=12 w=12 cin=2 cout=16 k=3 t=3 cls=1" +stream="words=300 step=1 gap=0" \
  +stream2="words=200 step=5 gap=30"
TB_ARGS_sensor_window_long := +verilator+seed+103 +test=stream +seed=103 +window=4000 \
  +spec="h=8 w=12 cin=2 cout=4 k=3 t=2 wi=3 cls=1" +stream="words=500 step=40 gap=2"
TB_ARGS_sensor_wrap := +verilator+seed+104 +test=stream +seed=104 +window=300 +wrap=1 \
  +spec="$(SENSOR_CHAIN)" +stream="words=500 step=10 gap=3 start=4294964000"
TB_ARGS_sensor_backward := +verilator+seed+105 +test=stream +seed=105 +window=150 \
  +spec="$(SENSOR_CHAIN)" +stream="words=500 step=4 gap=3 back=0.15 marker=0.05"
TB_ARGS_sensor_range := +verilator+seed+106 +test=stream +seed=106 +window=150 \
  +spec="h=10 w=20 cin=2 cout=8 k=3 t=2 wi=5 cls=1" +stream="words=500 step=4 gap=3 range=0.2"
TB_ARGS_sensor_still_markers := +verilator+seed+107 +test=stream +seed=107 +window=200 \
  +spec="$(SENSOR_CHAIN)" +stream="words=40 step=60 gap=40 events=0"
TB_ARGS_sensor_still_idle := +verilator+seed+108 +test=stream +seed=108 +window=1000000 \
  +idle=3000 +spec="h=8 w=8 cin=2 cout=4 k=3 t=2 cls=1" \
  +stream="words=120 step=3 gap=10 pause=0.1:9000"
# Words taken one cycle before and one cycle after the cycle in which the idle timeout closes
# the window. The timeout is longer than a chain, so that a window's bitmap is always free and
# no word is held, which the exact closing cycle of the model needs.
TB_ARGS_sensor_idle_edges := +verilator+seed+117 +test=stream +seed=117 +window=1000000 +idle=3000 \
  +spec="h=8 w=8 cin=2 cout=4 k=3 t=2 cls=1" +stream="words=60 step=3 gap=0 edge=0.2" \
  +stream2="words=60 step=3 gap=0 edge=0.2 edges=1"
# Words taken in the closing cycle itself, which the interface bins in the closing window
TB_ARGS_sensor_idle_close := +verilator+seed+118 +test=stream +seed=118 +window=1000000 +idle=3000 \
  +spec="h=8 w=8 cin=2 cout=4 k=3 t=2 cls=1" +stream="words=80 step=3 gap=0 edge=0.25 edges=0:1"
TB_ARGS_sensor_backpressure := +verilator+seed+109 +test=stream +seed=109 +window=20 +held=1 \
  +spec="$(SENSOR_CHAIN)" +stream="words=600 step=3 gap=0 jump=0.02"
TB_ARGS_sensor_enable := +verilator+seed+110 +test=enable +seed=110 +window=100 \
  +spec="$(SENSOR_CHAIN)" +stream="words=300 step=4 gap=3" +stream2="words=600 step=4 gap=3"
TB_ARGS_sensor_abort := +verilator+seed+111 +test=abort +seed=111 +window=100 +after_reads=30 \
  +spec="h=16 w=16 cin=2 cout=16 k=3 t=2; cout=10 k=3 cls=1" +stream="words=600 step=2 gap=30"
TB_ARGS_sensor_abort_class := +verilator+seed+115 +test=abort +abort_class=1 +seed=115 +window=100 \
  +cls_bp=90 +spec="h=16 w=16 cin=2 cout=16 k=3 t=2; cout=10 k=3 cls=1" \
  +stream="words=600 step=2 gap=30"
TB_ARGS_sensor_reset := +verilator+seed+112 +test=reset +seed=112 +window=100 \
  +spec="$(SENSOR_CHAIN)" +stream="words=600 step=3 gap=8"
# Reset while the first class word of a chain is presented, with heavy backpressure on the frame
TB_ARGS_sensor_reset_class := +verilator+seed+130 +test=reset +reset_class=1 +seed=130 +window=100 \
  +cls_bp=80 +spec="$(SENSOR_CHAIN)" +stream="words=600 step=3 gap=8"
TB_ARGS_sensor_race := +verilator+seed+113 +test=race +seed=113 +window=100 +cls_bp=0 \
  +spec="$(SENSOR_CHAIN)" +stream="words=60 step=4 gap=1" +stream2="words=40 step=6 gap=0"
TB_ARGS_sensor_scan_error := +verilator+seed+114 +test=scan_error +seed=114 +window=100 \
  +spec="$(SENSOR_CHAIN)" +stream="words=200 step=4 gap=3" +stream2="words=30 step=4 gap=3"
TB_ARGS_sensor_reenable := +verilator+seed+116 +test=reenable +seed=116 +window=400 \
  +spec="h=128 w=16 cin=2 cout=4 k=3 t=1 cls=1" +stream="words=40 step=4 gap=3" \
  +stream2="words=300 step=4 gap=3"
TB_ARGS_sensor_enable_running := +verilator+seed+119 +test=enable_running +seed=119 +window=100 \
  +spec="h=16 w=16 cin=2 cout=16 k=3 t=2; cout=10 k=3 cls=1" +stream="words=900 step=2 gap=30"
TB_ARGS_sensor_scan_error_running := +verilator+seed+120 +test=scan_error_running +seed=120 \
  +window=100 +spec="h=16 w=16 cin=2 cout=16 k=3 t=2; cout=10 k=3 cls=1" \
  +stream="words=40 step=4 gap=3" +stream2="words=30 step=4 gap=3"
TB_ARGS_sensor_class_error := +verilator+seed+124 +test=class_error +seed=124 +window=100 \
  +spec="$(SENSOR_CHAIN)" +stream="words=40 step=4 gap=3" +stream2="words=400 step=4 gap=3"
# The error on the second count beat, with words of the first beat free to go out before it
TB_ARGS_sensor_class_read_error := +verilator+seed+128 +test=class_error +seed=128 +window=100 \
  +count_beat=1 +cls_bp=0 +spec="$(SENSOR_CHAIN)" +stream="words=40 step=4 gap=3" \
  +stream2="words=400 step=4 gap=3"
TB_ARGS_sensor_header := +verilator+seed+129 +test=header +seed=129 +spec="$(SENSOR_CHAIN)"
TB_ARGS_sensor_abort_scan := +verilator+seed+125 +test=abort_scan +seed=125 +window=400 \
  +spec="h=128 w=16 cin=2 cout=4 k=3 t=1 cls=1" +stream="words=150 step=2 gap=1" \
  +stream2="words=150 step=2 gap=1"
TB_ARGS_sensor_counters_live := +verilator+seed+126 +test=stream +seed=126 +window=100 +status_every=40 \
  +spec="$(SENSOR_CHAIN)" +stream="words=600 step=3 gap=2 back=0.1 range=0.1 marker=0.05 jump=0.02"
TB_ARGS_sensor_result_race := +verilator+seed+127 +test=result_race +seed=127 +window=100 +cls_bp=0 \
  +spec="$(SENSOR_CHAIN)" +stream2="words=25 step=6 gap=0"
# BIN_STARTS read around starts taken behind a chain's last class word, against a START in and
# next to that cycle, and from idle. Each stream stays within one inference.
TB_ARGS_sensor_bin_starts := +verilator+seed+131 +test=bin_starts +seed=131 +window=100 +cls_bp=0 \
  +spec="h=8 w=8 cin=2 cout=4 k=3 t=2 cls=1" +stream="words=30 step=3 gap=2"

# Long runs
TB_ARGS_sensor_map_128 := +verilator+seed+121 +test=stream +seed=121 +window=500 \
  +spec="h=128 w=128 cin=2 cout=16 k=3 t=2 wi=8 cls=1" +stream="words=3000 step=1 gap=0" \
  +timeout=20000000
TB_ARGS_sensor_deep := +verilator+seed+122 +test=stream +seed=122 +window=80 +cls_bp=50 \
  +spec="$(SENSOR_DEEP)" +stream="words=2000 step=1 gap=1 back=0.02 range=0.02 marker=0.05" \
  +timeout=20000000
TB_ARGS_sensor_many := +verilator+seed+123 +test=stream +seed=123 +window=40 +held=1 \
  +spec="h=8 w=8 cin=2 cout=4 k=3 t=1 cls=1" +stream="words=6000 step=2 gap=0 jump=0.01" \
  +timeout=20000000

$(TB_BUILD)/model/esn_binner_model.o $(TB_BUILD)/model/esn_sensor_dpi.o: $(BINNER_HDRS)

$(SENSOR_MODEL_LIB): $(SENSOR_MODEL_OBJS)
	@mkdir -p $(dir $@)
	rm -f $@
	ar rcs $@ $^

$(SENSOR_BIN): $(SENSOR_SRCS) $(TB_DIR)/esn_tb_apb.svh $(TB_DIR)/esn_tb_ports.svh $(TB_DIR)/esn_tb_header.svh $(SENSOR_RTL) $(SENSOR_MODEL_LIB) \
  $(SENSOR_BUILD)/vflags
	@test -f $(SENSOR_RTL_LIST) || { echo "sensor: $(SENSOR_RTL_LIST) is missing, esn_sensor cannot be built"; exit 1; }
	@mkdir -p $(SENSOR_BUILD)
	$(VERILATOR) $(TB_VFLAGS) -Mdir $(SENSOR_BUILD) -o tb_esn_sensor --top-module tb_esn_sensor \
	  $(SENSOR_RTL) $(SENSOR_SRCS) $(abspath $(SENSOR_MODEL_LIB)) > $(SENSOR_BUILD)/build.log 2>&1 \
	  || { tail -40 $(SENSOR_BUILD)/build.log; exit 1; }

sensor-build: $(SENSOR_BIN)

sensor-list:
	@for name in $(TB_SENSOR_TESTS) $(TB_SENSOR_TESTS_LONG); do echo $$name; done

# One test, in the foreground, failing like the test does
sensor-%: $(SENSOR_BIN)
	$(if $(TB_ARGS_sensor_$*),,$(error sensor: no test named sensor_$*))
	@mkdir -p $(SENSOR_LOGS) $(DATA_DIR)
	$(SENSOR_BIN) $(TB_RUNFLAGS) $(TB_ARGS_sensor_$*) +name=sensor_$*

sensor-result-%: $(SENSOR_BIN)
	@mkdir -p $(SENSOR_LOGS) $(DATA_DIR)
	@$(SENSOR_BIN) $(TB_RUNFLAGS) $(TB_ARGS_$*) +name=$* > $(SENSOR_LOGS)/$*.log 2>&1; \
	  echo $$? > $(SENSOR_LOGS)/$*.status; \
	  grep -E '^(PASS|FAIL) ' $(SENSOR_LOGS)/$*.log | tail -1 \
	  || echo "FAIL $* (no result line, exit status $$(cat $(SENSOR_LOGS)/$*.status))"

# The summary of tb.mk, pointed at the sensor logs and known failures
test-sensor test-sensor-long: TB_LOGS = $(SENSOR_LOGS)
test-sensor test-sensor-long: TB_KNOWN_FAIL = $(TB_SENSOR_KNOWN_FAIL)

test-sensor: $(SENSOR_BIN)
	@rm -f $(addprefix $(SENSOR_LOGS)/,$(addsuffix .status,$(TB_SENSOR_TESTS)))
	@$(MAKE) --no-print-directory $(addprefix sensor-result-,$(TB_SENSOR_TESTS))
	@$(call TB_SUMMARY,$(TB_SENSOR_TESTS),test-sensor)

test-sensor-long: $(SENSOR_BIN)
	@rm -f $(addprefix $(SENSOR_LOGS)/,$(addsuffix .status,$(TB_SENSOR_TESTS_LONG)))
	@$(MAKE) --no-print-directory $(addprefix sensor-result-,$(TB_SENSOR_TESTS_LONG))
	@$(call TB_SUMMARY,$(TB_SENSOR_TESTS_LONG),test-sensor-long)

# Cycle watchdogs of the lists above
include $(TB_DIR)/watchdog.mk
