// ============================================================================
// bqt_test_errors.svh
// Malformed, oversize and misaddressed frames
// ============================================================================

task automatic test_errors();
  bqt_frame f;

  for (int p = 0; p < 4; p++) enable_port(p, 10000);
  tuser_noise = 1;

  // Bad tkeep in a middle beat
  f = frame_of_size(1518);
  f.keep_override[5] = 64'hFFFF_FFFF_0000_FFFF;
  send(f, 0, 0, 0, 0);

  // Null last beat after a full frame
  f = frame_of_size(128);
  f.extra_beats = 1;
  send(f, 1, 8, 0, 0);

  // One-beat frame with no byte enabled
  f = frame_of_size(64);
  f.keep_override[0] = 64'h0;
  send(f, 2, 16, 0, 0);

  // Last beat with a hole in tkeep
  f = frame_of_size(65);
  f.keep_override[1] = 64'h0F0F;
  send(f, 3, 512 + 8, 0, 0);

  // Oversize frames cut at the port limit, and one exactly at it
  reg_write(ADM_PORT_MAX + 4 * 5, 1000);
  reg_write(ADM_PORT_MAX + 4 * 6, 1518);
  reg_write(ADM_PORT_MAX + 4 * 7, 12000);
  send(frame_of_size(1518), 5, 24, 0, 0);
  send(frame_of_size(1518), 6, 32, 0, 0);
  send(frame_of_size(2047), 6, 40, 0, 0);
  f = frame_of_size(9216);
  f.extra_beats = 1;
  f.keep_override[144] = '1;
  send(f, 7, 512 + 16, 0, 0);

  // Express frames cut at EXPRESS_MAX_LEN, and one with a bad first beat
  send(frame_of_size(4096), 8, EXPRESS_BASE + 2, 7, 0);
  f = new_frame(KIND_SYNC, 90);
  f.keep_override[0] = 64'h7FFF_FFFF_FFFF_FFFF;
  send(f, 8, EXPRESS_BASE + 3, 7, 0);

  // Invalid queue IDs and a disabled queue
  reg_write(ADM_QCFG + 4 * (1536 + 1), 8 << 1);
  send(frame_of_size(64), 9, EXPRESS_BASE + PORTS, 0, 0);
  send(frame_of_size(65), 9, 16383, 0, 0);
  send(frame_of_size(1518), 10, 1536 + 1, 0, 0);
  send(frame_of_size(64), 10, 1536 + 1, 0, 0);

  // Good frames behind them on the same queues
  send(frame_of_size(64), 11, 0, 0, 0);
  send(frame_of_size(65), 11, 1536 + 2, 0, 0);
  send(new_frame(KIND_DELAY_REQ, 64), 11, EXPRESS_BASE + 2, 7, 0);

  drain_and_check();
  expect_drops(1);
  expect_drops(2);
endtask
