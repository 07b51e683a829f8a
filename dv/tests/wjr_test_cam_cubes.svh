// ============================================================================
// wjr_test_cam_cubes.svh : Shared cube set through 2, 4 or 8 channels
// ============================================================================

// Every partition of the cube set runs once, in sessions of 16 / C
// partitions, each on its own slot of C pins.
task automatic test_cam_cubes(int unsigned channels);
  int unsigned order                             [$];
  int unsigned per_session = NUM_PINS / channels;
  int unsigned sessions = 0;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  setup_tester(channels);

  // Partitions in random order, 16 / C to a session
  for (int p = 0; p < NUM_PARTITIONS; p++) order.insert(generator.range(0, order.size()), p);

  while (order.size() != 0) begin
    logic  [NUM_PARTITIONS-1:0] active = '0;
    string                      label;
    for (int i = 0; i < per_session && order.size() != 0; i++) active[order.pop_front()] = 1'b1;
    label = $sformatf("session %0d (partitions 0x%02h)", sessions, active);
    prepare_session(active);
    note($sformatf("%s, PIN_MAP 0x%08h", label, pin_map_word()));
    run_tester_session();
    check_tester_session(label);
    sessions++;
  end

  finish_test($sformatf(
              ", %0d channels, %0d sessions of %0d partitions, W %0d, WINDOW_MIN %0d",
              channels,
              sessions,
              per_session,
              cube_warmup,
              session_window_min
              ));
endtask
