# Top-level esn_mem testbench: Verilator build and the named test lists

TB_DIR := dv/tb
TB_BUILD := $(BUILD)/tb
TB_LOGS := $(TB_BUILD)/logs
TB_BIN := $(TB_BUILD)/tb_esn_mem
TB_SRCS := $(TB_DIR)/esn_tb_pkg.sv $(TB_DIR)/esn_axi_mem.sv $(TB_DIR)/esn_axi_chk.sv \
  $(TB_DIR)/esn_perf_mon.sv $(TB_DIR)/tb_esn_mem.sv
TB_RTL ?= $(call top_files,esn_mem) $(wildcard rtl/checkers/*.sv)
# The generated model is large, and most of its C++ is specialized per instance. The
# evaluation code is compiled with -O1 instead of Verilator's default -Os, which takes about
# a fifth less compile time for the same run time (README). -O0 builds faster still but runs
# the default list five times slower. Initialization code stays unoptimized, as by default.
TB_VFLAGS := --binary --timing --assert -j $(JOBS) --timescale 1ns/1ps -Wno-fatal -Wno-lint \
  -Wno-style --x-assign unique --x-initial unique -fno-inline -MAKEFLAGS OPT_FAST=-O1 \
  -Irtl -Iinclude
TB_RUNFLAGS := +verilator+rand+reset+2

# The C side is C99, so it is compiled with its own flags and linked in as a library
TB_MODEL_OBJS := $(patsubst %.c,$(TB_BUILD)/model/%.o,$(notdir $(MODEL_SRCS) $(HEADER_DPI_SRCS)))
TB_MODEL_LIB ?= $(TB_BUILD)/libesn_model.a

# Each test is a name and its plusargs: +test picks the sequence (chain, regs,
# busy, repeat, abort, reset, reset_points, header, abort_states, reset_states, abort_held,
# error_end), +err_before and +err_after the cycles that error_end sweeps before and after each
# layer's last write response,
# +read_hold the cycles that abort_held holds the descriptor AR after START, +read_stall=
# KIND:LAYER:CYCLES[:HOLD] stalls R for CYCLES cycles and holds arready low for HOLD cycles
# from the first AR of that area (desc, input, weight, mask, rowptr or output) of that layer
# after each START, +read_once=KIND requires one read of every structure of that kind,
# +expect_done=1 requires DONE after every layer, +saturate=1 fails a test whose chains
# have no neuron update of some saturation kind, +spec lists the
# chains separated by '|', and +seed, +latency, +bp, +timeout and +verilator+seed (random flop
# and RAM contents at time zero) are fixed per test.
TB_TESTS := top_smoke top_regs top_shapes top_k1 top_k3 top_k5 top_k7 top_k3_pads \
  top_k5_pads top_k7_pads top_code_widths top_channels top_channels_narrow top_channels_wide \
  top_maps top_classifier_1x1 top_timesteps top_latency_bp top_streams top_sparsity \
  top_contexts top_psum_hits top_neuron top_busy top_repeat top_abort top_abort_write \
  top_abort_early top_abort_streamed_k7 top_reset top_reset_write top_reset_points \
  top_reset_points_streamed top_err_read top_err_write top_err_streamed top_err_desc \
  top_err_shape top_err_malformed top_err_masktable perf_target perf_skew top_ext_chains \
  top_pruned_blocks top_err_streamed_decerr top_abort_streamed_write top_review_r2 top_review_r3 \
  top_maps_1x1 top_layer_change top_next_desc top_next_read_err top_next_masktable \
  top_abort_next top_first_tile top_decoder_queue top_header top_timesteps_mid top_abort_states \
  top_reset_states top_matrix_short_k1 top_matrix_short_k3 top_matrix_short_k5 top_matrix_short_k7
TB_TESTS += top_abort_desc_held top_err_desc_read top_next_err_dropped
TB_TESTS += top_abort_desc_wait
TB_TESTS += top_saturation
TB_TESTS += top_err_countspan
TB_TESTS += top_next_desc_prefetch
TB_TESTS += top_err_end
TB_TESTS_LONG := top_channels_512 top_map_128 top_abort_streamed top_reset_streamed \
  top_random_1 top_random_2 top_random_3 top_latency_1 top_latency_600 top_streamed_batch \
  perf_target_w8 perf_chain top_matrix_k1 top_matrix_k3 top_matrix_k5 top_matrix_k7 top_review_r11 \
  top_matrix_k3_bp top_ring_private

# Known failures, one reason each:
#   perf_target           the target layer reaches 0.342 of the 512-add peak (3,591,998 adds in
#                         20,510 cycles), 0.35 is required
TB_KNOWN_FAIL := perf_target

TB_K1 := k=1 s=1 wo=3; k=1 s=1 wo=4; k=1 s=1 wo=5; k=1 s=1 wo=6; k=1 s=1 wo=7; k=1 s=1 wo=8
TB_K1_S2 := k=1 s=2 wo=3; k=1 s=2 wo=4; k=1 s=2 wo=5; k=1 s=2 wo=6; k=1 s=2 wo=7; k=1 s=2 wo=8
TB_K3 := k=3 s=1 wo=3; k=3 s=1 p=0 wo=4; k=3 s=1 wo=5; k=3 s=1 wo=6; k=3 s=1 p=0 wo=7; k=3 s=1 wo=8
TB_K3_S2 := k=3 s=2 p=0 wo=3; k=3 s=2 wo=4; k=3 s=2 wo=5; k=3 s=2 wo=6; k=3 s=2 wo=7; k=3 s=2 wo=8
TB_K5 := k=5 s=1 wo=3; k=5 s=1 p=0 wo=4; k=5 s=1 wo=5; k=5 s=1 wo=6; k=5 s=1 p=0 wo=7; k=5 s=1 wo=8
TB_K5_S2 := k=5 s=2 p=0 wo=3; k=5 s=2 wo=4; k=5 s=2 wo=5; k=5 s=2 wo=6; k=5 s=2 wo=7; k=5 s=2 wo=8
TB_K7 := k=7 s=1 wo=3; k=7 s=1 p=0 wo=4; k=7 s=1 wo=5; k=7 s=1 wo=6; k=7 s=1 p=0 wo=7; k=7 s=1 wo=8
TB_K7_S2 := k=7 s=2 p=0 wo=3; k=7 s=2 wo=4; k=7 s=2 wo=5; k=7 s=2 wo=6; k=7 s=2 wo=7; k=7 s=2 wo=8
TB_TARGET_LAYER := h=32 w=32 cin=64 cout=64 k=3 s=1 p=1 t=4

# Every stride, padding and output width of one kernel, as chains of two layers from a fresh
# map. The low threshold and positive weights keep both layers of each chain spiking, where the
# long chains above fade out after three or four layers.
TB_ACTIVE := thr=24 wmin=-24 wmax=64
TB_PAIR = $(2) k=$(1) s=$(3) p=$(4) wo=$(5) $(TB_ACTIVE); k=$(1) s=$(3) p=$(4) wo=$(6) $(TB_ACTIVE)
TB_STRIDE = $(call TB_PAIR,$(1),$(2),$(3),$(4),3,4) | $(call TB_PAIR,$(1),$(2),$(3),$(4),5,6) \
  | $(call TB_PAIR,$(1),$(2),$(3),$(4),7,8)
TB_MATRIX = $(call TB_STRIDE,$(1),h=16 w=20,1,0) | $(call TB_STRIDE,$(1),h=31 w=29,2,0) \
  $(if $(filter 1,$(1)),,| $(call TB_STRIDE,$(1),h=16 w=20,1,$(2)) | $(call TB_STRIDE,$(1),h=31 w=29,2,$(2)))

# Shapes
TB_ARGS_top_smoke := +verilator+seed+1 +test=chain +seed=1 \
  +spec="h=8 w=8 cin=16 cout=16 k=3 s=1 p=1 t=2"
TB_ARGS_top_shapes := +verilator+seed+11 +test=chain +seed=11 +spec="h=24 w=20 cin=3 cout=20 \
  k=5 s=2 p=2 t=3 wo=5; cout=33 k=3 s=1 p=1 wo=3; cout=7 k=1 s=1 p=0 wo=8 t=2; cout=16 k=7 s=1 \
  p=3 wo=4; cout=40 k=3 s=2 p=0 wo=6 t=1"
TB_ARGS_top_k1 := +verilator+seed+21 +test=chain +seed=21 \
  +spec="h=16 w=20 $(TB_K1) | h=32 w=28 $(TB_K1_S2)"
TB_ARGS_top_k3 := +verilator+seed+22 +test=chain +seed=22 \
  +spec="h=16 w=20 $(TB_K3) | h=32 w=28 $(TB_K3_S2)"
TB_ARGS_top_k5 := +verilator+seed+23 +test=chain +seed=23 \
  +spec="h=16 w=20 $(TB_K5) | h=32 w=28 $(TB_K5_S2)"
TB_ARGS_top_k7 := +verilator+seed+24 +test=chain +seed=24 \
  +spec="h=16 w=20 $(TB_K7) | h=32 w=28 $(TB_K7_S2)"
# The same combinations with the other padding, so that each one runs with padding 0 and the
# maximum. The odd stride-2 maps put padding at the right and bottom edges.
TB_ARGS_top_k3_pads := +verilator+seed+26 +test=chain +seed=26 +spec="h=16 w=20 k=3 s=1 p=0 \
  wo=3; k=3 s=1 p=1 wo=4; k=3 s=1 p=0 wo=5; k=3 s=1 p=0 wo=6; k=3 s=1 p=1 wo=7; k=3 s=1 p=0 \
  wo=8 | h=31 w=29 k=3 s=2 p=1 wo=3; k=3 s=2 p=0 wo=4; k=3 s=2 p=0 wo=5; k=3 s=2 p=0 wo=6 \
  | h=15 w=17 wi=6 k=3 s=2 p=0 wo=7; k=3 s=2 p=0 wo=8"
TB_ARGS_top_k5_pads := +verilator+seed+27 +test=chain +seed=27 +spec="h=20 w=22 k=5 s=1 p=0 \
  wo=3; k=5 s=1 p=2 wo=4; k=5 s=1 p=0 wo=5; k=5 s=1 p=0 wo=6; k=5 s=1 p=2 wo=7; k=5 s=1 p=0 \
  wo=8 | h=27 w=29 k=5 s=2 p=2 wo=3; k=5 s=2 p=0 wo=4; k=5 s=2 p=0 wo=5 \
  | h=29 w=31 wi=5 k=5 s=2 p=0 wo=6; k=5 s=2 p=0 wo=7; k=5 s=2 p=0 wo=8"
TB_ARGS_top_k7_pads := +verilator+seed+28 +test=chain +seed=28 +spec="h=26 w=27 density=0.1 k=7 \
  s=1 p=0 wo=3; k=7 s=1 p=3 wo=4; k=7 s=1 p=0 wo=5; k=7 s=1 p=0 wo=6; k=7 s=1 p=3 wo=7; k=7 s=1 \
  p=0 wo=8 | h=21 w=23 k=7 s=2 p=3 wo=3; k=7 s=2 p=0 wo=4 | h=19 w=21 k=7 s=2 p=0 wo=5; k=7 s=2 \
  p=0 wo=6 | h=19 w=19 wi=6 k=7 s=2 p=0 wo=7; k=7 s=2 p=0 wo=8"
# The same combinations on the smallest maps that keep the second layer legal, one layer pair
# per input width: the first layer reads widths 4, 6 and 8 and the second the first's 3, 5 and 7
TB_SHORT_PAIR = $(2) wi=$(5) k=$(1) s=$(3) p=$(4) wo=$(6) t=1 $(TB_ACTIVE); k=$(1) s=$(3) p=$(4) \
  wo=$(7) $(TB_ACTIVE)
TB_SHORT_STRIDE = $(call TB_SHORT_PAIR,$(1),$(2),$(3),$(4),4,3,4) \
  | $(call TB_SHORT_PAIR,$(1),$(2),$(3),$(4),6,5,6) | $(call TB_SHORT_PAIR,$(1),$(2),$(3),$(4),8,7,8)
TB_MATRIX_SHORT = $(call TB_SHORT_STRIDE,$(1),$(3),1,0) | $(call TB_SHORT_STRIDE,$(1),$(4),2,0) \
  $(if $(filter 1,$(1)),,| $(call TB_SHORT_STRIDE,$(1),$(3),1,$(2)) | $(call TB_SHORT_STRIDE,$(1),$(4),2,$(2)))
TB_ARGS_top_matrix_short_k1 := +verilator+seed+131 +test=chain +seed=131 \
  +spec="$(call TB_MATRIX_SHORT,1,0,h=4 w=5,h=7 w=7)"
TB_ARGS_top_matrix_short_k3 := +verilator+seed+132 +test=chain +seed=132 \
  +spec="$(call TB_MATRIX_SHORT,3,1,h=6 w=7,h=9 w=11)"
TB_ARGS_top_matrix_short_k5 := +verilator+seed+133 +test=chain +seed=133 \
  +spec="$(call TB_MATRIX_SHORT,5,2,h=10 w=11,h=15 w=15)"
TB_ARGS_top_matrix_short_k7 := +verilator+seed+134 +test=chain +seed=134 \
  +spec="$(call TB_MATRIX_SHORT,7,3,h=14 w=14,h=21 w=21)"
TB_ARGS_top_matrix_k1 := +verilator+seed+91 +test=chain +seed=91 +spec="$(call TB_MATRIX,1,0)"
TB_ARGS_top_matrix_k3 := +verilator+seed+92 +test=chain +seed=92 +spec="$(call TB_MATRIX,3,1)"
TB_ARGS_top_matrix_k5 := +verilator+seed+93 +test=chain +seed=93 +spec="$(call TB_MATRIX,5,2)"
TB_ARGS_top_matrix_k7 := +verilator+seed+94 +test=chain +seed=94 +spec="$(call TB_MATRIX,7,3)"
# On this seed a STATUS read returns on the edge that raises irq_o after the sixth chain
TB_ARGS_top_matrix_k3_bp := +verilator+seed+1003 +test=chain +seed=1003 +latency=312 +bp=39 \
  +spec="$(call TB_MATRIX,3,1)"
TB_ARGS_top_code_widths := +verilator+seed+25 +test=chain +seed=25 +spec="h=12 w=12 wi=3 wo=8 \
  | h=12 w=12 wi=5 wo=7 | h=12 w=12 wi=6 wo=6 | h=12 w=12 wi=7 wo=5 | h=12 w=12 wi=8 wo=4 \
  density=0.5"
TB_ARGS_top_channels := +verilator+seed+31 +test=chain +seed=31 +spec="h=10 w=12 cin=20 \
  cout=37 k=3 t=2; cout=17; cout=65 k=1; cout=1 | h=6 w=6 cin=1 cout=63 k=3; cout=128 k=1"
TB_ARGS_top_channels_narrow := +verilator+seed+29 +test=chain +seed=29 +spec="h=8 w=8 cin=16 \
  cout=2 k=3; cout=16; cout=5 | h=6 w=10 cin=3 cout=9 k=3 s=2 | h=8 w=8 cin=2 cout=15 k=1"
TB_ARGS_top_channels_wide := +verilator+seed+40 +test=chain +seed=40 +spec="h=2 w=3 cin=512 \
  cout=20 k=1 t=1 density=0.3; cout=512; cout=1 | h=3 w=3 cin=1 cout=512 k=3 t=1 \
  | h=3 w=2 cin=509 cout=33 k=3 t=1"
TB_ARGS_top_maps := +verilator+seed+32 +test=chain +seed=32 +spec="h=1 w=1 cin=16 cout=16 k=3 \
  p=1 t=2; cout=20 k=1 | h=1 w=128 cin=8 cout=16 k=3 t=1 | h=128 w=1 cin=8 cout=16 k=3 t=1"
# 1 x 1 maps under 3 x 3, 5 x 5 and 7 x 7 kernels with padding, spiking through the chain
TB_ARGS_top_maps_1x1 := +verilator+seed+96 +test=chain +seed=96 +spec="h=1 w=1 cin=64 cout=32 k=3 \
  p=1 t=4 density=0.8 $(TB_ACTIVE); cout=16 k=7 $(TB_ACTIVE); cout=20 k=1 $(TB_ACTIVE) | h=1 w=1 \
  cin=128 cout=16 k=5 p=2 t=8 density=0.7 $(TB_ACTIVE)"
# One mask entry per tile, so that timesteps update one membrane on consecutive cycles
TB_ARGS_top_classifier_1x1 := +verilator+seed+30 +test=chain +seed=30 +spec="h=1 w=1 cin=32 \
  cout=10 k=1 t=4 cls=1 retain=1 density=0.5 | h=1 w=1 cin=16 cout=10 k=1 t=32 cls=1 retain=1 \
  density=0.6"
# T between 9 and 31, one layer each
TB_ARGS_top_timesteps_mid := +verilator+seed+135 +test=chain +seed=135 +spec="h=4 w=5 t=9 \
  $(TB_ACTIVE) | h=3 w=4 t=16 $(TB_ACTIVE) | h=3 w=3 t=17 density=0.3 | h=2 w=3 k=1 t=31 $(TB_ACTIVE)"
TB_ARGS_top_timesteps := +verilator+seed+33 +test=chain +seed=33 \
  +spec="h=8 w=8 t=1 | h=6 w=6 t=32 density=0.3"
TB_ARGS_top_latency_bp := +verilator+seed+34 +test=chain +seed=34 +latency=250 +bp=30 \
  +spec="h=16 w=16 cin=32 cout=32 k=3 t=3; cout=24 k=3 s=2"
TB_ARGS_top_streams := +verilator+seed+35 +test=chain +seed=35 +bp=10 +spec="h=12 w=40 wi=3 \
  extpad=0.5 edge=0.3 density=0.05 | h=12 w=20 wi=8 edge=0.5 density=0.99 | h=8 w=8 density=0 \
  | h=8 w=8 retain=0 | h=10 w=10 cout=32 pretain=0.3 retain=0.9 junk=1 wdensity=0.5"
# EXT runs that end on the last column with a zero residual, for input widths 3 to 7, and EXT
# runs past the row end and longer than the whole row
TB_ARGS_top_ext_chains := +verilator+seed+85 +test=chain +seed=85 +bp=10 +spec="h=6 w=36 wi=3 \
  edge=0.5 density=0.1 extpad=0.3 | h=6 w=16 wi=4 edge=0.5 | h=4 w=32 wi=5 edge=0.5 \
  | h=4 w=64 wi=6 edge=0.5 | h=3 w=128 wi=7 edge=0.5 | h=6 w=5 wi=3 extpad=0.9 density=0.3 \
  | h=6 w=20 wi=8 extpad=0.6"
# Output blocks without any mask entry beside retained ones, a whole pass of them included
TB_ARGS_top_pruned_blocks := +verilator+seed+86 +test=chain +seed=86 +spec="h=10 w=10 cin=16 \
  cout=64 pruned=0xA | h=8 w=8 cout=80 pruned=0x10 | h=8 w=8 cout=32 pruned=0x1; cout=16 \
  | h=8 w=8 cout=48 pruned=0x5"
TB_ARGS_top_sparsity := +verilator+seed+37 +test=chain +seed=37 +spec="h=12 w=16 cin=32 \
  cout=16 density=0.5 | h=12 w=16 cin=32 cout=16 k=5 density=0.3 wi=6 | h=12 w=16 cin=32 \
  cout=16 density=0.1 wi=3 | h=12 w=16 cin=48 cout=16 k=1 density=0.03 wi=8 | h=12 w=16 \
  cin=32 cout=16 k=7 density=0.01 wi=5"
# A heavy first timestep with empty later ones, and the reverse
TB_ARGS_top_contexts := +verilator+seed+38 +test=chain +seed=38 +bp=10 +spec="h=16 w=16 \
  cin=32 cout=32 t=4 density=0.6 later=0 | h=12 w=12 cin=16 cout=16 t=4 density=0 later=0.5 \
  | h=12 w=12 t=3 density=0.5 later=0.02"
# Tiny maps with dense spikes, so that consecutive events and pairs hit one psum row
TB_ARGS_top_psum_hits := +verilator+seed+39 +test=chain +seed=39 +spec="h=1 w=2 cin=128 \
  cout=16 k=3 density=0.9 retain=1 | h=2 w=2 cin=256 cout=32 k=1 density=1 retain=1 \
  | h=4 w=24 cin=64 cout=16 k=1 density=0.95 retain=1"
TB_ARGS_top_neuron := +verilator+seed+36 +test=chain +seed=36 +spec="h=8 w=8 cout=24 cls=1 \
  mem=0 | h=8 w=8 reset=zero leak=0 thr=1 | h=8 w=8 leak=255 thr=32767 wmin=-128 wmax=127"
# Membrane saturation of both signs with either reset. Dense spikes on 80 channels with weights
# of one sign give currents past the membrane range inside the map and smaller ones at the
# edges, which overflow the membrane one or more timesteps later. The fourth chain alternates
# the sign of the current at every timestep (alternate=1), so that the current's clamp changes
# the membrane.
# The two 1 x 1 classifier chains overflow one membrane per lane, updated on consecutive cycles.
# +saturate=1 fails the test when the model counts no update of one kind.
TB_SATURATING := h=8 w=8 cin=80 cout=32 k=3 t=6 density=0.9 retain=0.7 mem=1
TB_SATURATING_1X1 := h=1 w=1 cin=384 cout=16 k=1 t=6 density=0.9 cls=1 retain=1 mem=1
TB_ARGS_top_saturation := +verilator+seed+140 +test=chain +seed=140 +saturate=1 \
  +spec="$(TB_SATURATING) wmin=96 wmax=127 thr=12000 leak=250 reset=sub \
  | $(TB_SATURATING) wmin=96 wmax=127 thr=32767 leak=255 reset=zero \
  | h=8 w=8 cin=80 cout=32 k=3 t=4 density=0.9 retain=0.7 mem=1 wmin=-128 wmax=-97 thr=64 leak=255 reset=zero \
  | h=8 w=8 cin=64 cout=32 k=5 t=6 density=0.9 retain=0.7 mem=1 wmin=-128 wmax=-100 alternate=1 thr=100 \
  leak=255 reset=sub | $(TB_SATURATING_1X1) wmin=96 wmax=127 thr=12000 leak=250 reset=sub \
  | $(TB_SATURATING_1X1) wmin=-128 wmax=-97 thr=64 leak=255 reset=zero"

# Control, abort and reset
TB_ARGS_top_regs := +verilator+seed+2 +test=regs +seed=2
TB_ARGS_top_header := +verilator+seed+3 +test=header +seed=3 +spec="h=8 w=8 cin=16 cout=16 t=1"
# ABORT and reset aimed at every cycle of a chain that stops on its descriptor, of the start
# and end of two chains that run, and of the flush after an ABORT. The short read latency
# keeps the descriptor read, and so the sweep, short.
TB_AIMED := +latency=6 +wlatency=4 +spec="@desc=height h=4 w=4 | h=5 w=5 cin=16 cout=16 t=1 cls=1; \
  cout=10 k=1 | h=4 w=4 cin=16 cout=16 t=1 k=1"
TB_ARGS_top_abort_states := +verilator+seed+62 +test=abort_states +seed=62 $(TB_AIMED)
TB_ARGS_top_reset_states := +verilator+seed+63 +test=reset_states +seed=63 $(TB_AIMED)
# B and R error responses aimed at every cycle from 16 cycles before to 8 cycles after the last
# write response of each layer of a two-layer chain. The 170-cycle read latency brings the last
# beat of layer 1's descriptor and table reads to 26 cycles before layer 0's last write response,
# so that its error can be moved onto layer 0's end.
TB_ARGS_top_err_end := +verilator+seed+143 +test=error_end +seed=143 +latency=170 +wlatency=4 \
  +err_before=16 +err_after=8 +spec="h=5 w=5 cin=16 cout=16 t=1; cout=10 k=1 mem=0 cls=1"
# ABORT at each cycle while the memory holds the descriptor AR for 12 cycles after START
TB_ARGS_top_abort_desc_held := +verilator+seed+137 +test=abort_held +seed=137 +read_hold=12 +latency=6 \
  +wlatency=4 +spec="h=4 w=4 cin=16 cout=16 t=1 k=1"
# ABORT while the sequencer waits in DescReq for layer 2's descriptor. Layer 1 has no mask
# entries, so it is issued a few cycles after its start, while its directory prefetch still
# holds the descriptor read client for about one read latency. The slow write responses keep
# layer 0 running until layer 1's tables are in. The ABORT comes 100 cycles after the
# prefetch's AR, and the wait lasts from about 10 to 255 cycles after it.
TB_ARGS_top_abort_desc_wait := +verilator+seed+139 +test=abort +seed=139 +latency=250 \
  +wlatency=400 +abort_at=output:0 +after_cycles=100 \
  +spec="h=8 w=8 cin=16 cout=16 t=1; retain=0; cout=16"
TB_ARGS_top_busy := +verilator+seed+41 +test=busy +seed=41 +bp=20 \
  +spec="h=12 w=12 cin=32 cout=32 t=2; cout=16"
TB_ARGS_top_repeat := +verilator+seed+42 +test=repeat +seed=42 \
  +spec="h=10 w=10 cin=16 cout=20 t=2 | h=8 w=8; cout=8 k=1"
TB_ARGS_top_abort := +verilator+seed+43 +test=abort +seed=43 +after_reads=40 \
  +spec="h=16 w=16 cin=32 cout=32 t=2; cout=16 | h=8 w=8"
TB_ARGS_top_abort_write := +verilator+seed+44 +test=abort +seed=44 +after_writes=3 +bp=25 \
  +abort_both=1 +spec="h=16 w=16 cin=32 cout=32 t=2; cout=16"
TB_ARGS_top_abort_early := +verilator+seed+45 +test=abort +seed=45 +after_cycles=3 \
  +spec="h=8 w=8 cin=16 cout=16"
TB_ARGS_top_abort_streamed_k7 := +verilator+seed+58 +test=abort +seed=58 +after_reads=60 \
  +spec="h=8 w=8 cin=48 cout=32 k=7 t=2 density=0.3"
TB_ARGS_top_abort_streamed_write := +verilator+seed+88 +test=abort +seed=88 +after_writes=3 \
  +bp=25 +spec="h=6 w=6 cin=230 cout=32 k=3 t=2"
TB_ARGS_top_reset := +verilator+seed+46 +test=reset +seed=46 +after_reads=30 +bp=20 \
  +spec="@base=0 @gap=0 h=16 w=16 cin=32 cout=32 t=2; cout=16"
TB_ARGS_top_reset_write := +verilator+seed+47 +test=reset +seed=47 +after_writes=5 \
  +spec="@base=0 @gap=0 h=12 w=12 cin=16 cout=32 t=2 | h=8 w=8"
TB_ARGS_top_reset_points := +verilator+seed+48 +test=reset_points +seed=48 +resets=5 +bp=15 \
  +spec="@base=0 @gap=0 h=16 w=16 cin=32 cout=32 t=2; cout=16 k=1"
TB_ARGS_top_reset_points_streamed := +verilator+seed+49 +test=reset_points +seed=49 +resets=3 \
  +spec="@base=0 @gap=0 h=8 w=8 cin=48 cout=16 k=7 t=2"

# Errors, each chain followed by the same chain without the fault
TB_ARGS_top_err_read := +verilator+seed+51 +test=chain +seed=51 +bp=10 \
  +spec="@err=read:weight:3 h=12 w=12 cin=32 cout=32; cout=16 | @err=read:input:5 h=8 w=8 \
  | @err=read:mask:1:1 @resp=decerr h=8 w=8; cout=8 | @err=read:rowptr:2 h=8 w=8 \
  | @err=read:desc:9 h=8 w=8; h=8 w=8"
# Read errors on the first and the last field beat of layer 0's descriptor, which land while the
# descriptor is read. The descriptor error of top_err_read is on layer 1, read while layer 0 runs.
TB_ARGS_top_err_desc_read := +verilator+seed+138 +test=chain +seed=138 +bp=10 \
  +spec="@err=read:desc:1:0 h=8 w=8 | @err=read:desc:5:0 @resp=decerr h=8 w=8; h=8 w=8"
TB_ARGS_top_err_write := +verilator+seed+52 +test=chain +seed=52 \
  +spec="@err=write:output:4 h=12 w=12 cin=32 cout=32; cout=16 \
  | @err=write:membrane:2 @resp=decerr h=8 w=8 | @err=write:count:1 h=8 w=8 cls=1"
TB_ARGS_top_err_desc := +verilator+seed+53 +test=chain +seed=53 +latency=40 \
  +spec="@desc=height h=8 w=8 | @desc=width:1 h=8 w=8; h=8 w=8 | @desc=cin | @desc=cout \
  | @desc=kernel | @desc=stride | @desc=pad | @desc=timesteps | @desc=inw | @desc=outw \
  | @desc=thresh | @desc=shape | @desc=align:1 h=8 w=8; h=8 w=8 | @desc=next h=8 w=8; h=8 w=8"
TB_ARGS_top_err_streamed := +verilator+seed+57 +test=chain +seed=57 +spec="@err=read:weight:30 \
  h=8 w=8 cin=48 cout=16 k=7 t=2 | @err=write:output:2 h=6 w=6 cin=230 cout=16 k=3 t=2 \
  | @err=read:input:7 @resp=decerr h=6 w=6 cin=230 cout=20 k=3"
TB_ARGS_top_err_streamed_decerr := +verilator+seed+87 +test=chain +seed=87 +spec="@err=write:output:3 \
  @resp=decerr h=6 w=6 cin=230 cout=16 k=3 t=2 | @err=read:weight:20 @resp=decerr h=8 w=8 cin=48 \
  cout=32 k=7 t=2 | @err=write:membrane:1 @resp=decerr h=8 w=8 cin=48 cout=16 k=7"
# A 1 x 1 map with a 7 x 7 kernel and no padding, then legal 1 x 1 layers with k = 7
TB_ARGS_top_err_shape := +verilator+seed+56 +test=chain +seed=56 +spec="@desc=nopad h=1 w=1 \
  k=7 | h=1 w=1 k=7 t=3; cout=20 k=5 | @desc=nopad:1 h=4 w=4 k=3; k=7"
TB_ARGS_top_err_malformed := +verilator+seed+54 +test=chain +seed=54 \
  +spec="@malformed=len0 @malformed=lenbig h=12 w=12 t=2 | @malformed=offlow \
  @malformed=offend h=12 w=12 | @malformed=overlap:2 @malformed=count h=12 w=12 \
  | @malformed=short @malformed=column:2 h=12 w=12 | h=8 w=8"
# A row whose header count is over W_in and whose length covers the next row's packet, which
# starts one beat after that header. Both rows fail, because the first one still ends the
# previous row for the offset check. First on the 8 x 16 one-channel k = 1 map with every output
# retained, then three such rows among overlapping k = 3 windows, then the first map clean.
TB_ONE_CHANNEL := h=8 w=16 cin=1 cout=1 k=1 t=1 retain=1 present=0x1 thr=1 wmin=1 wmax=64
TB_ARGS_top_err_countspan := +verilator+seed+142 +test=chain +seed=142 \
  +spec="@malformed=countspan $(TB_ONE_CHANNEL) | @malformed=countspan:3 h=16 w=24 cin=20 cout=20 \
  k=3 t=2 retain=0.9 slack=0.3 $(TB_ACTIVE) | $(TB_ONE_CHANNEL)"
# Streamed weights over a batch of timesteps, 512 input channels (design review case S1)
TB_ARGS_top_streamed_batch := +verilator+seed+81 +test=chain +seed=81 +timeout=4000000 \
  +spec="h=16 w=16 cin=512 cout=16 k=3 s=1 p=1 t=4 wi=4 density=0.5"
TB_ARGS_top_err_masktable := +verilator+seed+55 +test=chain +seed=55 \
  +spec="@masktable=decrease h=8 w=8 | @masktable=rowfull:1 h=8 w=8; h=8 w=8 | @masktable=large h=8 w=8 \
  | @masktable=large:1 h=8 w=8; h=8 w=8"

# Chains of two layers where the second one's descriptor, tables, masks and weights can be read
# while the first drains. The visible outcome is that of the chain run layer by layer.
TB_ARGS_top_layer_change := +verilator+seed+101 +test=chain +seed=101 +spec="h=16 w=16 cin=16 \
  cout=32 k=3 t=2 wi=5 wo=7 leak=200 thr=40; cout=16 k=3 wo=3 leak=90 thr=100 reset=zero \
  | h=12 w=20 cin=32 cout=16 k=5 t=3 wi=8 wo=4 leak=0 thr=24 mem=0; cout=24 k=1 wo=8 leak=255 thr=300"
# A failing descriptor on layer 1: layer 0 completes and is counted, then the chain stops
TB_ARGS_top_next_desc := +verilator+seed+102 +test=chain +seed=102 +spec="@desc=thresh:1 h=16 w=16 \
  cin=16 cout=32 t=2; cout=16 | @desc=cout:1 h=12 w=12 cin=32 cout=32; cout=16 | @desc=shape:1 \
  h=12 w=12 cin=16 cout=16; cout=16 | @desc=align:1 h=16 w=16 cin=16 cout=48 t=2; cout=16"
# Error responses on layer 1's row pointer table, masks and weights
TB_ARGS_top_next_read_err := +verilator+seed+103 +test=chain +seed=103 +spec="@err=read:rowptr:2:1 \
  h=16 w=16 cin=16 cout=32 t=2; cout=16 | @err=read:mask:1:1 @resp=decerr h=16 w=16 cin=16 cout=32; \
  cout=16 | @err=read:weight:5:1 h=16 w=16 cin=16 cout=32 t=2; cout=32"
TB_ARGS_top_next_masktable := +verilator+seed+104 +test=chain +seed=104 +spec="@masktable=decrease:1 \
  h=16 w=16 cin=16 cout=32 t=2; cout=16 | @masktable=rowfull:1 h=12 w=12 cin=16 cout=16; cout=32"
# An error response on layer 0's class counts, the last write of the layer, answered 600 cycles
# late, while an error response on layer 1's row pointer table or descriptor is held. Layer 0's
# error must be reported and the held one dropped.
TB_ARGS_top_next_err_dropped := +verilator+seed+139 +test=chain +seed=139 +latency=20 +wlatency=600 \
  +spec="@err=write:count:1 @held=read:rowptr:1:1 h=8 w=8 cin=16 cout=16 t=2 cls=1; cout=16 \
  | @err=write:count:1 @resp=decerr @held=read:desc:2:1 h=8 w=8 cin=16 cout=32 t=2 cls=1; cout=16"
# A middle layer without any mask entry, whose (empty) work is issued while R stalls under the
# first-window directory prefetch, so that the next descriptor is requested while the prefetch
# holds the descriptor client. AR is also held for the first 70 cycles of the stall, so that
# the requests made in that time wait for AR together. Every chain must end DONE with each
# descriptor read once.
TB_PREFETCH_CHAIN := h=6 w=6 cin=15 cout=15 k=7 s=1 p=3 t=1 wi=4 wo=4; cout=15 k=7 s=1 p=3 wo=4 \
  pruned=0x1; cout=15 k=7 s=1 p=3 wo=4
TB_ARGS_top_next_desc_prefetch := +verilator+seed+140 +test=chain +seed=140 +latency=4 \
  +read_stall=output:0:220:70 +read_once=desc +expect_done=1 +spec="$(TB_PREFETCH_CHAIN) \
  | $(TB_PREFETCH_CHAIN) | $(TB_PREFETCH_CHAIN) | $(TB_PREFETCH_CHAIN) | $(TB_PREFETCH_CHAIN) \
  | $(TB_PREFETCH_CHAIN) | $(TB_PREFETCH_CHAIN) | $(TB_PREFETCH_CHAIN)"
# ABORT shortly after the second layer's descriptor is read
TB_ARGS_top_abort_next := +verilator+seed+105 +test=abort +seed=105 +abort_at=desc:1 +after_cycles=30 \
  +spec="h=16 w=16 cin=16 cout=32 t=2; cout=16 k=3"
# 25 mask entries in every output row, so that the first tile ends at 10 rows and 250 entries
TB_ARGS_top_first_tile := +verilator+seed+106 +test=chain +seed=106 +spec="h=24 w=32 cin=16 cout=32 \
  k=3 t=2 rowentries=25 | h=48 w=56 cin=16 cout=16 k=3 s=2 t=2 rowentries=25"
# k = 1, 16 columns and a 32-row tile (8 entries a row): channel 0 spikes in every row, channel 5
# of the same block only in row 31, both present in the weight block
TB_ARGS_top_decoder_queue := +verilator+seed+107 +test=chain +seed=107 +spec="h=32 w=16 cin=16 \
  cout=16 k=1 p=0 t=2 density=0 fill=0 lone=5:31 present=0x21 rowentries=8"
# Dense 128-column windows with 8-bit codewords, about 1,040 beats each, so that the 2,560-beat
# S-Buffer ring holds two and later items wait for space
TB_ARGS_top_ring_private := +verilator+seed+108 +test=chain +seed=108 +spec="h=16 w=128 cin=16 \
  cout=16 k=3 t=4 wi=8 density=0.5"

# Design review cases as the review states them: skewed contexts at T = 8 with idle SPUs (R2),
# C_out of 1, 16, 17, 63, 65 and 512 with guard bands (R3), and a streamed C_in = 256 layer at
# 95% sparsity and 250-cycle latency with its SPU utilization reported (R11)
TB_ARGS_top_review_r2 := +verilator+seed+89 +test=chain +seed=89 +bp=10 +spec="h=12 w=12 cin=32 \
  cout=16 t=8 density=0.5 later=0.02 | h=12 w=12 cin=32 cout=48 t=8 density=0.4 later=0"
TB_ARGS_top_review_r3 := +verilator+seed+90 +test=chain +seed=90 +spec="h=6 w=6 t=1 cout=1 \
  | h=6 w=6 t=1 cout=16 | h=6 w=6 t=1 cout=17 | h=6 w=6 t=1 cout=63 | h=6 w=6 t=1 cout=65 \
  | h=6 w=6 t=1 cout=512"
TB_ARGS_top_review_r11 := +verilator+seed+95 +test=chain +seed=95 +perf=events +timeout=8000000 \
  +spec="h=16 w=16 cin=256 cout=64 k=3 t=2 density=0.05"

# Performance against the requirements
TB_ARGS_perf_target := +verilator+seed+61 +test=chain +seed=61 +perf=adds \
  +spec="$(TB_TARGET_LAYER) density=0.1 retain=0.5"
# Eight-bit codewords make the longest row packets, so the S-Buffer reads the most beats per pair
TB_ARGS_perf_target_w8 := +verilator+seed+63 +test=chain +seed=63 +perf=events \
  +spec="$(TB_TARGET_LAYER) density=0.1 retain=0.5 wi=8 wo=8" +timeout=4000000
TB_ARGS_perf_skew := +verilator+seed+62 +test=chain +seed=62 +perf=spu +thin=4 \
  +spec="$(TB_TARGET_LAYER) density=0.4 retain=0.5"
# Two target layers in a chain, for the cycles between the first layer's last add and the
# second layer's first add (PERF layer lines)
TB_ARGS_perf_chain := +verilator+seed+67 +test=chain +seed=67 +perf=events \
  +spec="$(TB_TARGET_LAYER) density=0.1 retain=0.5; cout=64 k=3 s=1 p=1 t=4 retain=0.5"
# Target layer over spike sparsity, for information (make test-sparsity)
TB_SPARSITY := perf_sparsity_50 perf_sparsity_90 perf_sparsity_95 perf_sparsity_99
TB_ARGS_perf_sparsity_50 := +verilator+seed+63 +test=chain +seed=63 +perf=events \
  +spec="$(TB_TARGET_LAYER) density=0.5 retain=0.5"
TB_ARGS_perf_sparsity_90 := +verilator+seed+64 +test=chain +seed=64 +perf=events \
  +spec="$(TB_TARGET_LAYER) density=0.1 retain=0.5"
TB_ARGS_perf_sparsity_95 := +verilator+seed+65 +test=chain +seed=65 +perf=events \
  +spec="$(TB_TARGET_LAYER) density=0.05 retain=0.5"
TB_ARGS_perf_sparsity_99 := +verilator+seed+66 +test=chain +seed=66 +perf=events \
  +spec="$(TB_TARGET_LAYER) density=0.01 retain=0.5"

# Long runs
TB_ARGS_top_channels_512 := +verilator+seed+71 +test=chain +seed=71 \
  +spec="h=4 w=4 cin=512 cout=512 k=3 t=1 density=0.2" +timeout=20000000
TB_ARGS_top_map_128 := +verilator+seed+72 +test=chain +seed=72 \
  +spec="h=128 w=128 cin=16 cout=16 k=3 t=2 density=0.05" +timeout=20000000
TB_ARGS_top_abort_streamed := +verilator+seed+73 +test=abort +seed=73 +after_reads=200 \
  +spec="$(TB_TARGET_LAYER) density=0.1" +timeout=20000000
TB_ARGS_top_reset_streamed := +verilator+seed+74 +test=reset +seed=74 +after_writes=20 \
  +spec="@base=0 @gap=0 $(TB_TARGET_LAYER) density=0.1" +timeout=20000000
TB_ARGS_top_random_1 := +verilator+seed+75 +test=chain +seed=75 +bp=15 \
  +spec="h=20 w=18 cin=24 cout=40 k=5 s=1 t=5 density=0.15; cout=18 k=3 s=2 wo=6; cout=70 k=1"
TB_ARGS_top_random_2 := +verilator+seed+76 +test=chain +seed=76 +bp=40 +latency=100 \
  +spec="h=30 w=9 cin=5 cout=48 k=7 s=2 t=4 wi=5 wo=3; cout=16 k=3 wo=7; cout=33 k=5 p=0"
TB_ARGS_top_random_3 := +verilator+seed+77 +test=repeat +seed=77 +bp=5 \
  +spec="h=14 w=27 cin=48 cout=24 k=3 t=8 density=0.3 | h=40 w=40 cin=16 cout=16 k=1 t=3"
TB_ARGS_top_latency_1 := +verilator+seed+78 +test=chain +seed=78 +latency=1 +wlatency=1 \
  +spec="h=16 w=16 cin=32 cout=32 k=3 t=3; cout=24 k=3 s=2"
TB_ARGS_top_latency_600 := +verilator+seed+79 +test=chain +seed=79 +latency=600 +bp=50 \
  +spec="h=16 w=16 cin=32 cout=32 k=3 t=3; cout=24 k=3 s=2" +timeout=20000000

.PHONY: tb-build tb-list test-top test-top-long test-sparsity

$(TB_BUILD)/model/%.o: $(MODEL_DIR)/%.c $(MODEL_HDRS)
	@mkdir -p $(dir $@)
	$(or $(MODEL_CC),gcc) $(MODEL_CFLAGS) -c -o $@ $<

$(TB_BUILD)/model/esn_regs_dpi.o: include/esn_regs.h

$(TB_BUILD)/libesn_model.a: $(TB_MODEL_OBJS)
	@test -n "$(strip $(TB_MODEL_OBJS))" || { echo "tb: no C model sources (MODEL_SRCS)"; exit 1; }
	rm -f $@
	ar rcs $@ $^

$(TB_BIN): $(TB_SRCS) $(TB_DIR)/esn_tb_apb.svh $(TB_DIR)/esn_tb_ports.svh $(TB_DIR)/esn_tb_header.svh $(TB_RTL) $(TB_MODEL_LIB) \
  $(TB_BUILD)/vflags
	@mkdir -p $(TB_BUILD)
	$(VERILATOR) $(TB_VFLAGS) -Mdir $(TB_BUILD) -o tb_esn_mem --top-module tb_esn_mem \
	  $(TB_RTL) $(TB_SRCS) $(abspath $(TB_MODEL_LIB)) > $(TB_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TB_BUILD)/build.log; exit 1; }

tb-build: $(TB_BIN)

tb-list:
	@for name in $(TB_TESTS) $(TB_TESTS_LONG); do echo $$name; done

# One test, in the foreground, failing like the test does
tb-%: $(TB_BIN)
	$(if $(TB_ARGS_$*),,$(error tb: no test named $*))
	@mkdir -p $(TB_LOGS) $(DATA_DIR)
	$(TB_BIN) $(TB_RUNFLAGS) $(TB_ARGS_$*) +name=$*

# One test of a list, with its log and exit status kept for the summary
tb-result-%: $(TB_BIN)
	@mkdir -p $(TB_LOGS) $(DATA_DIR)
	@$(TB_BIN) $(TB_RUNFLAGS) $(TB_ARGS_$*) +name=$* > $(TB_LOGS)/$*.log 2>&1; \
	  echo $$? > $(TB_LOGS)/$*.status; \
	  grep -E '^(PASS|FAIL) ' $(TB_LOGS)/$*.log | tail -1 \
	  || echo "FAIL $* (no result line, exit status $$(cat $(TB_LOGS)/$*.status))"

# A test passes only with exit status 0 and its PASS line. Known failures
# still run and are listed, but do not fail the suite.
define TB_SUMMARY
passed=0; failed=0; known=0; failures=""; \
for name in $(1); do \
  log=$(TB_LOGS)/$$name.log; \
  status=$$(cat $(TB_LOGS)/$$name.status 2>/dev/null || echo 1); \
  if [ "$$status" = 0 ] && grep -q "^PASS $$name " $$log; then result=pass; else result=fail; fi; \
  case " $(TB_KNOWN_FAIL) " in *" $$name "*) listed=1;; *) listed=0;; esac; \
  if [ $$result = pass ]; then \
    passed=$$((passed + 1)); \
    [ $$listed = 1 ] && echo "note: $$name passes but is listed in TB_KNOWN_FAIL"; \
  elif [ $$listed = 1 ]; then \
    known=$$((known + 1)); echo "known failure: $$name"; \
  else \
    failed=$$((failed + 1)); failures="$$failures $$name"; \
  fi; \
done; \
grep -h '^PERF ' $(addprefix $(TB_LOGS)/,$(addsuffix .log,$(1))) 2>/dev/null; \
echo "$(2): $$passed passed, $$failed failed"; \
[ $$known = 0 ] || echo "$(2): $$known known failures"; \
[ $$failed = 0 ] || { echo "$(2): failing:$$failures (logs in $(TB_LOGS))"; exit 1; }
endef

test-top: $(TB_BIN)
	@rm -f $(addprefix $(TB_LOGS)/,$(addsuffix .status,$(TB_TESTS)))
	@$(MAKE) --no-print-directory $(addprefix tb-result-,$(TB_TESTS))
	@$(call TB_SUMMARY,$(TB_TESTS),test-top)

test-top-long: $(TB_BIN)
	@rm -f $(addprefix $(TB_LOGS)/,$(addsuffix .status,$(TB_TESTS_LONG)))
	@$(MAKE) --no-print-directory $(addprefix tb-result-,$(TB_TESTS_LONG))
	@$(call TB_SUMMARY,$(TB_TESTS_LONG),test-top-long)

test-sparsity: $(TB_BIN)
	@rm -f $(addprefix $(TB_LOGS)/,$(addsuffix .status,$(TB_SPARSITY)))
	@$(MAKE) --no-print-directory $(addprefix tb-result-,$(TB_SPARSITY))
	@$(call TB_SUMMARY,$(TB_SPARSITY),test-sparsity)

# Cycle watchdogs of the lists above
include $(TB_DIR)/watchdog.mk
