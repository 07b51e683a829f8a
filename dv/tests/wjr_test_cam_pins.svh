// ============================================================================
// wjr_test_cam_pins.svh : Pin maps that overlap or exceed the pins
// ============================================================================

int unsigned cam_channel_modes[3] = '{8, 4, 2};

// A start with a pin map that overlaps or exceeds 16 pins is refused with
// ERROR.CONFIG for each channel count. A map with unaligned bases and an
// inactive partition on used pins is then accepted and its session passes.
task automatic test_cam_pin_map();
  logic        [NUM_PARTITIONS-1:0] active;
  logic        [              31:0] data;
  logic        [   STATUS_BITS-1:0] status;
  int unsigned                      refusals = 0;

  if (!$test$plusargs("WATCHDOG")) watchdog_limit = 300000;
  setup_tester(4);

  foreach (cam_channel_modes[m]) begin
    int unsigned channels = cam_channel_modes[m];
    tap_write(REG_SHIFT_CFG, (32'(cube_warmup) << 16) | (32'(channels / 4) << 4));
    for (int kind = 0; kind < 2; kind++) begin
      int unsigned first = generator.range(0, NUM_PARTITIONS - 1);
      int unsigned other;
      do other = generator.range(0, NUM_PARTITIONS - 1); while (other == first);
      for (int p = 0; p < NUM_PARTITIONS; p++) session_base[p] = 0;
      active        = '0;
      active[first] = 1'b1;
      if (kind == 0) begin
        // Two partitions sharing at least one pin
        session_base[first] = generator.range(0, NUM_PINS - channels);
        session_base[other] = session_base[first] + generator.range(0, channels - 1);
        if (session_base[other] + channels > NUM_PINS) session_base[other] = session_base[first];
        active[other] = 1'b1;
      end else begin
        // One partition past pin 15
        session_base[first] = generator.range(NUM_PINS - channels + 1, NUM_PINS - 1);
      end
      tap_write(REG_PART_ENABLE, 32'(active));
      tap_write(REG_PIN_MAP, pin_map_word());
      tap_write(REG_CMD, CMD_START);
      tap_status(status);
      tap_read(REG_ERROR, data);
      check(data == (32'(1) << ERROR_CONFIG), $sformatf(
            "%0d channels, PIN_MAP 0x%08h, active 0x%02h: ERROR 0x%08h, expected CONFIG",
            channels,
            pin_map_word(),
            active,
            data
            ));
      tap_read(REG_STATUS, data);
      check(data == 0 && !status[ST_START_READY], $sformatf(
            "refused start: STATUS 0x%08h, status segment 0x%02h", data, status));
      tap_write(REG_ERROR, 32'hFFFF_FFFF);
      refusals++;
    end
  end

  // Three partitions at unaligned bases, the inactive ones anywhere
  tap_write(REG_SHIFT_CFG, (32'(cube_warmup) << 16) | (32'(cube_channels / 4) << 4));
  begin
    int unsigned offset = generator.range(1, NUM_PINS - 3 * cube_channels);
    int unsigned order                                                     [$];
    for (int p = 0; p < NUM_PARTITIONS; p++) order.insert(generator.range(0, order.size()), p);
    active = '0;
    foreach (order[i]) begin
      if (i < 3) begin
        active[order[i]]       = 1'b1;
        session_base[order[i]] = offset + i * cube_channels;
      end else begin
        session_base[order[i]] = generator.range(0, NUM_PINS - 1);
      end
    end
    session_set = cube_session_set(active);
    check(session_set.unknown_bits == 0, $sformatf(
          "model: %0d unknown bits reach an unmasked compactor input", session_set.unknown_bits));
    tap_write(REG_PART_ENABLE, 32'(active));
    tap_write(REG_PIN_MAP, pin_map_word());
    run_tester_session();
    check_tester_session($sformatf("PIN_MAP 0x%08h", pin_map_word()));
  end
  finish_test($sformatf(
              ", %0d starts refused, then PIN_MAP 0x%08h accepted", refusals, pin_map_word()));
endtask
