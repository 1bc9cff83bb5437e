// ============================================================================
// bqt_cls_test_smoke.svh
// A few frames of each size through one service
// ============================================================================

task automatic test_smoke();
  int sizes[8] = '{14, 60, 64, 65, 128, 1518, 4000, 9216};
  int data;

  // Register basics
  reg_read(REG_ID, data);
  reg_write(REG_SCRATCH, 'h5A5A_1234);
  reg_read(REG_SCRATCH, data);
  reg_read(REG_STATUS, data);
  reg_check('h0_0010);
  reg_check('h0_0102);
  reg_write(REG_ID, 1);

  // Service 5 of class 3 on four ports, its service policer at 10 Gb/s
  set_profile_mbps(1, 10000.0, 20000.0, 64000, 128000);
  set_service(5, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 3);
  set_spolicer(5, 1);
  for (int p = 0; p < 4; p++) set_port(p, KEY_PORT, 1'b0, 1'b0, p, 5);
  reg_check(reg_service(5));
  reg_check(reg_port_ctrl(2));

  // The largest sizes are cut to the frame limit of the reduced configuration
  measure_start();
  foreach (sizes[i]) if (sizes[i] > CFG.max_frame_bytes) sizes[i] = CFG.max_frame_bytes;
  for (int p = 0; p < 4; p++) begin
    foreach (sizes[i]) send(sized_frame("ipv4_udp", sizes[i]), p);
  end
  send(frame_like("ptp_eth"), 1);
  drain_and_check();
endtask
