# Ring tests per build, as name.seed
PSN_TOP_TESTS_COMMON := smoke.1 load_compare.1 load_compare.2 load_unload.1 load_unload.2 \
  unload_min_p.1 load_length.1 load_trunc.1 capture_single.1 capture_handshake.1 \
  reset_capture.1 handshake_timeout.1 test_mode.1 read_missing.1 header_errors.1 \
  node_errors.1 host_errors.1 source_switch.1 apb_before_enum.1 apb_long_load.1 \
  stream_rate.1 host_reset.1 reset_error_irq.1 node_reset.1 first_access.1 random.1 random.2 \
  random.3

PSN_TOP_TESTS_w16r1 := $(PSN_TOP_TESTS_COMMON) ring_max_latency.1 ring_over_latency.1 ring_big.1 \
  random.4 random.5
PSN_TOP_TESTS_w16r0 := $(PSN_TOP_TESTS_COMMON)
PSN_TOP_TESTS_w32r1 := $(PSN_TOP_TESTS_COMMON) ring_max_latency.1 ring_over_latency.1 ring_big.1 \
  random.4 random.5
PSN_TOP_TESTS_w32r0 := $(PSN_TOP_TESTS_COMMON)
