// ============================================================================
// bqt_test_admission.svh
// Pools, thresholds, WRED and express limits with no egress
// ============================================================================

task automatic wait_decided();
  wait_ingress_empty();
  repeat (64) @(posedge clk);
endtask

task automatic test_admission();
  int data;
  int shared_queue    = 512 * 4 + 2;
  int threshold_queue[3] = '{512 * 4 + 10, 512 * 4 + 18, 512 * 4 + 26};
  int threshold_code[3]  = '{6, 8, 10};
  int wred_queue      = 512 * 5 + 3;
  int lossless_queue  = 512 * 8 + 4;
  int lossless_pair   = 2 * 9 + 0;
  int reasons[6]      = '{3, 4, 5, 6, 7, 8};

  // Ports 4, 5 and 8 stay disabled and ports 6 and 7 hold their only credit,
  // so nothing is released while pools fill. Express frames need an enabled
  // port.
  ingress_idle_percent = 0;
  hold_express_port(6);
  hold_express_port(7);

  // Shared pool at its limit
  reg_write(ADM_SHARED_LIM, 600);
  reg_write(ADM_QCFG + 4 * shared_queue, 1 | (15 << 1));
  for (int n = 0; n < 30; n++) send(frame_of_size(1518), n % 4, shared_queue, 0, 0);
  wait_decided();
  reg_read(ADM_SHARED_USED, data);

  // Dynamic thresholds at three alpha codes
  reg_write(ADM_SHARED_LIM, 5000);
  for (int i = 0; i < 3; i++) begin
    reg_write(ADM_QCFG + 4 * threshold_queue[i], 1 | (threshold_code[i] << 1));
  end
  for (int n = 0; n < 36; n++) send(frame_of_size(9216), n % 3, threshold_queue[n%3], 0, 0);
  wait_decided();
  reg_read(ADM_SHARED_USED, data);

  // WRED, one set of values per color
  reg_write(ADM_SHARED_LIM, 14336);
  reg_write(ADM_QCFG + 4 * wred_queue, 1 | (15 << 1) | (3 << 5) | (1 << 9));
  reg_write(ADM_WRED + 64 * 3 + 'h30, 1);
  reg_write(ADM_WRED + 64 * 3 + 'h00, 20);
  reg_write(ADM_WRED + 64 * 3 + 'h04, 200);
  reg_write(ADM_WRED + 64 * 3 + 'h08, 'h0100_0000);
  reg_write(ADM_WRED + 64 * 3 + 'h10, 10);
  reg_write(ADM_WRED + 64 * 3 + 'h14, 100);
  reg_write(ADM_WRED + 64 * 3 + 'h18, 'h0200_0000);
  reg_write(ADM_WRED + 64 * 3 + 'h20, 5);
  reg_write(ADM_WRED + 64 * 3 + 'h24, 40);
  reg_write(ADM_WRED + 64 * 3 + 'h28, 'h0800_0000);
  reg_write(ADM_LFSR, 'h1234_5678);
  reg_read(ADM_LFSR, data);
  for (int n = 0; n < 160; n++) send(frame_of_size(65), n % 8, wred_queue, 0, $urandom_range(3));
  wait_decided();
  reg_read(ADM_LFSR, data);
  reg_write(ADM_LFSR, 0);
  reg_read(ADM_LFSR, data);

  // Express FIFO filled, then one-beat frames back to back into its last places
  for (int n = 0; n < 14; n++) send(new_frame(KIND_SYNC, 64), 12, EXPRESS_BASE + 6, 7, 0);
  wait_decided();
  for (int n = 0; n < 6; n++) send(new_frame(KIND_DELAY_REQ, 64), 12, EXPRESS_BASE + 6, 7, 0);
  wait_decided();

  // Express pool at its limit
  reg_write(ADM_EXPRESS_LIM, 48);
  for (int n = 0; n < 12; n++) send(new_frame(KIND_SYNC, 90), 13, EXPRESS_BASE + 7, 7, 0);
  wait_decided();
  reg_read(ADM_EXPR_USED, data);

  // One lossless pair through shared, headroom and drop
  reg_write(ADM_LOSSLESS, 'h8 | 3);
  reg_write(ADM_PAIR + 16 * lossless_pair + 0, 100);
  reg_write(ADM_PAIR + 16 * lossless_pair + 4, 50);
  reg_write(ADM_PAIR + 16 * lossless_pair + 8, 60);
  for (int n = 0; n < 12; n++) send(frame_of_size(1518), 9, lossless_queue, 3, 0);
  wait_decided();
  reg_read(ADM_PAIR + 16 * lossless_pair + 'hC, data);
  reg_read(ADM_HEAD_USED, data);
  if (pfc_xoff[9][3] !== 1'b1) tb_error("pfc_xoff of port 9 priority 3 not asserted");
  if (bqt_model_stat(STAT_AMBIGUOUS, 0) != 0) tb_error("admission decisions were ambiguous");

  // Let everything leave
  reg_write(ADM_EXPRESS_LIM, 2048);
  for (int p = 4; p <= 8; p++) begin
    if (p == 6 || p == 7) mac_mbps[p] = 10000;
    else enable_port(p, 10000);
  end
  drain_and_check();
  foreach (reasons[i]) expect_drops(reasons[i]);
  if (pfc_xoff[9][3] !== 1'b0) tb_error("pfc_xoff of port 9 priority 3 still asserted after drain");
endtask
