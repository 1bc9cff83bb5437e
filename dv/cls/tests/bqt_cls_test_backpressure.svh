// ============================================================================
// bqt_cls_test_backpressure.svh
// Random and patterned egress backpressure under mixed traffic
// ============================================================================

task automatic test_backpressure();
  // Percent low, or cycles on and off of a fixed pattern
  int     phases[6][3] = '{'{50, 0, 0}, '{0, 1, 1}, '{0, 3, 7}, '{90, 0, 0}, '{0, 40, 200}, '{10, 0, 0}};
  longint span = 8_000;

  void'($value$plusargs("BACKPRESSURE_CYCLES=%d", span));
  rate_config(1'b1);
  measure_start();
  gap_check = 1;
  foreach (phases[i]) begin
    tready_low_percent = phases[i][0];
    tready_on          = phases[i][1];
    tready_off         = phases[i][2];
    idle_percent       = i % 2 == 0 ? 0 : 20;
    offer_random("ipv4_dscp", 0, PORTS, i % 2 == 0 ? 100000 : 0, span);
  end

  // A long stall with the buffer full, then release
  tready_low_percent = 0;
  tready_off         = 0;
  idle_percent       = 0;
  tready_hold        = 1;
  for (int n = 0; n < 60; n++) send(sized_frame("ipv4_dscp", mixed_length()), $urandom_range(PORTS - 1));
  repeat (3_000) @(posedge clk);
  tready_hold = 0;
  wait_drain();
  if (gap_checks == 0) tb_error("no egress gap was checked");
  check_recovery();
  check_counters();
endtask
