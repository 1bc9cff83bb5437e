// ============================================================================
// bqt_test_errors.svh
// Malformed, oversize and misaddressed frames
// ============================================================================

// Unmapped addresses sit between the tables of every window
task automatic check_register_map();
  int unmapped[] = '{'h0_0010, 'h0_00FC, 'h0_0100, 'h0_0104, 'h0_0148, 'h0_0218, 'h0_021C,
                     'h0_0400, 'h1_0020, 'h1_003C, 'h1_0080, 'h1_040C, 'h1_0434, 'h1_0800,
                     'h2_8000, 'h3_0008, 'h3_0080, 'h3_0C00, 'h3_3000, 'h4_5100, 'h4_6008,
                     'h4_600C, 'h4_7040, 'h4_8008, 'h4_D100, 'h4_E004, 'h4_E100, 'h5_0084,
                     'h5_0100, 'h6_0000, 'h7_0000, 'hC_0000, 'hF_FFFC, 'h0_0009,
                     'h0_010A, 'h1_0007, 'h2_0001, 'h3_0002, 'h4_0003, 'h5_0001, 'h8_0012};
  int mapped[]   = '{'h0_0108, 'h0_0144, 'h0_0214, 'h0_03F4, 'h1_02FC, 'h1_0300, 'h1_03F8,
                     'h1_03FC, 'h1_07F0, 'h2_7FFC, 'h3_0BFC, 'h3_2FFC, 'h3_8000, 'h3_FFFC,
                     'h4_50FC, 'h4_60F4, 'h4_703C, 'h4_D0F4, 'h4_E0F0, 'h5_003C, 'h5_007C,
                     'h5_0080, 'hB_FFFC};
  int read_only[] = '{'h0_0000, 'h0_000C, 'h0_0140, 'h1_0010, 'h1_010C, 'h1_0308, 'h3_0004,
                      'h4_8000, 'h5_0040, 'h8_0010};
  int data;

  foreach (unmapped[i]) begin
    reg_read(unmapped[i], data);
    reg_write(unmapped[i], 'hFFFF_FFFF);
  end
  foreach (mapped[i]) reg_read(mapped[i], data);

  // Writes to read-only registers are refused and change nothing
  foreach (read_only[i]) reg_write(read_only[i], 'h5A5A_5A5A);
  reg_write(ADM_PAIR_STATS + 8 * 5 + 4, 'h1234);
  reg_read(ADM_PAIR_STATS + 8 * 5 + 4, data);
  reg_read(REG_ID, data);
  reg_read(REG_FREE_CELLS, data);
  reg_read(REG_SCRATCH, data);
endtask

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
  check_register_map();
endtask
