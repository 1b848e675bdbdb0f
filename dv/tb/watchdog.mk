# Cycle watchdogs, four times the cycles of a test's clean run rounded up to a thousand

# esn_mem list
WATCHDOG_top_smoke := 7000
WATCHDOG_top_regs := 4000
WATCHDOG_top_shapes := 51000
WATCHDOG_top_k1 := 72000
WATCHDOG_top_k3 := 84000
WATCHDOG_top_k5 := 108000
WATCHDOG_top_k7 := 138000
WATCHDOG_top_k3_pads := 81000
WATCHDOG_top_k5_pads := 119000
WATCHDOG_top_k7_pads := 167000
WATCHDOG_top_code_widths := 45000
WATCHDOG_top_channels := 75000
WATCHDOG_top_channels_narrow := 28000
WATCHDOG_top_channels_wide := 190000
WATCHDOG_top_maps := 30000
WATCHDOG_top_classifier_1x1 := 48000
WATCHDOG_top_timesteps := 44000
WATCHDOG_top_latency_bp := 34000
WATCHDOG_top_streams := 48000
WATCHDOG_top_sparsity := 87000
WATCHDOG_top_contexts := 49000
WATCHDOG_top_psum_hits := 70000
WATCHDOG_top_neuron := 20000
WATCHDOG_top_busy := 43000
WATCHDOG_top_repeat := 40000
WATCHDOG_top_abort := 41000
WATCHDOG_top_abort_write := 41000
WATCHDOG_top_abort_early := 8000
WATCHDOG_top_abort_streamed_k7 := 33000
WATCHDOG_top_reset := 69000
WATCHDOG_top_reset_write := 37000
WATCHDOG_top_reset_points := 229000
WATCHDOG_top_reset_points_streamed := 104000
WATCHDOG_top_err_read := 83000
WATCHDOG_top_err_write := 54000
WATCHDOG_top_err_streamed := 138000
WATCHDOG_top_err_desc := 30000
WATCHDOG_top_err_shape := 28000
WATCHDOG_top_err_malformed := 39000
WATCHDOG_top_err_countspan := 30000
WATCHDOG_top_err_masktable := 38000
WATCHDOG_perf_target := 83000
WATCHDOG_perf_skew := 114000
WATCHDOG_top_ext_chains := 57000
WATCHDOG_top_pruned_blocks := 38000
WATCHDOG_top_err_streamed_decerr := 138000
WATCHDOG_top_abort_streamed_write := 73000
WATCHDOG_top_review_r2 := 49000
WATCHDOG_top_abort_desc_held := 6000
WATCHDOG_top_err_desc_read := 21000
WATCHDOG_top_next_err_dropped := 53000
WATCHDOG_top_abort_desc_wait := 28000
WATCHDOG_top_saturation := 524000
WATCHDOG_top_next_desc_prefetch := 78000
WATCHDOG_top_err_end := 389000
WATCHDOG_top_review_r3 := 53000
WATCHDOG_top_maps_1x1 := 110000
WATCHDOG_top_layer_change := 65000
WATCHDOG_top_next_desc := 100000
WATCHDOG_top_next_read_err := 126000
WATCHDOG_top_next_masktable := 44000
WATCHDOG_top_abort_next := 31000
WATCHDOG_top_first_tile := 38000
WATCHDOG_top_decoder_queue := 10000
WATCHDOG_top_header := 9000
WATCHDOG_top_timesteps_mid := 90000
WATCHDOG_top_abort_states := 188000
WATCHDOG_top_reset_states := 172000
WATCHDOG_top_matrix_short_k1 := 46000
WATCHDOG_top_matrix_short_k3 := 97000
WATCHDOG_top_matrix_short_k5 := 137000
WATCHDOG_top_matrix_short_k7 := 230000

# esn_mem long list
WATCHDOG_top_channels_512 := 577000
WATCHDOG_top_map_128 := 204000
WATCHDOG_top_abort_streamed := 111000
WATCHDOG_top_reset_streamed := 190000
WATCHDOG_top_random_1 := 98000
WATCHDOG_top_random_2 := 53000
WATCHDOG_top_random_3 := 270000
WATCHDOG_top_latency_1 := 24000
WATCHDOG_top_latency_600 := 55000
WATCHDOG_top_streamed_batch := 551000
WATCHDOG_perf_target_w8 := 84000
WATCHDOG_perf_chain := 199000
WATCHDOG_top_matrix_k1 := 96000
WATCHDOG_top_matrix_k3 := 260000
WATCHDOG_top_matrix_k5 := 385000
WATCHDOG_top_matrix_k7 := 531000
WATCHDOG_top_review_r11 := 53000
WATCHDOG_top_matrix_k3_bp := 308000
WATCHDOG_top_ring_private := 163000

# Sparsity runs
WATCHDOG_perf_sparsity_50 := 299000
WATCHDOG_perf_sparsity_90 := 83000
WATCHDOG_perf_sparsity_95 := 82000
WATCHDOG_perf_sparsity_99 := 82000

# esn_sensor list
WATCHDOG_sensor_smoke := 125000
WATCHDOG_sensor_reset_class := 87000
WATCHDOG_sensor_rates := 74000
WATCHDOG_sensor_window_long := 33000
WATCHDOG_sensor_wrap := 100000
WATCHDOG_sensor_backward := 80000
WATCHDOG_sensor_range := 72000
WATCHDOG_sensor_still_markers := 89000
WATCHDOG_sensor_still_idle := 459000
WATCHDOG_sensor_idle_edges := 250000
WATCHDOG_sensor_backpressure := 559000
WATCHDOG_sensor_enable := 199000
WATCHDOG_sensor_abort := 138000
WATCHDOG_sensor_abort_class := 164000
WATCHDOG_sensor_reset := 86000
WATCHDOG_sensor_race := 309000
WATCHDOG_sensor_scan_error := 120000
WATCHDOG_sensor_reenable := 94000
WATCHDOG_sensor_enable_running := 197000
WATCHDOG_sensor_scan_error_running := 40000
WATCHDOG_sensor_class_error := 111000
WATCHDOG_sensor_abort_scan := 80000
WATCHDOG_sensor_idle_close := 250000
WATCHDOG_sensor_counters_live := 248000
WATCHDOG_sensor_result_race := 228000
WATCHDOG_sensor_header := 5000
WATCHDOG_sensor_class_read_error := 109000
WATCHDOG_sensor_bin_starts := 109000

# esn_sensor long list
WATCHDOG_sensor_map_128 := 618000
WATCHDOG_sensor_deep := 240000
WATCHDOG_sensor_many := 2706000

# The watchdog goes ahead of a test's own plusargs, because the testbench takes the first
# +timeout it is given. A test without a value keeps the testbench default, with a warning.
define watchdog_add
$(if $(TB_ARGS_$(1)),$(if $(filter +timeout=%,$(firstword $(TB_ARGS_$(1)))),,$(if $(WATCHDOG_$(1)),$(eval TB_ARGS_$(1) := +timeout=$(WATCHDOG_$(1)) $$(TB_ARGS_$(1))),$(warning watchdog: no cycle limit for $(1)))))
endef

$(foreach name,$(TB_TESTS) $(TB_TESTS_LONG) $(TB_SPARSITY) $(TB_SENSOR_TESTS) \
  $(TB_SENSOR_TESTS_LONG),$(call watchdog_add,$(name)))
