// ============================================================================
// bqt_test_dwrr_overdraft.svh
// DWRR quanta below the frame length at every level
// ============================================================================

// A quantum below the frame length leaves a deficit that one more quantum
// does not repay, so children are passed over for whole turns. The shares
// must still follow the quanta, but the port may fall below its rate because
// each pass costs a decision, so the fluid rates are scaled to the measured
// total of the port before the shares are compared.
task automatic test_dwrr_overdraft();
  longint span   = 150_000;
  int     settle = 20_000;
  real    measured_total;
  real    fluid_total;
  real    scale;
  int     vmiss;

  void'($value$plusargs("DWRR_SPAN=%d", span));
  void'($value$plusargs("DWRR_SETTLE=%d", settle));
  max_cycles = max_cycles > span + 2 * settle + 200_000 ? max_cycles : span + 2 * settle + 200_000;
  topology_defaults();
  shape_defaults();
  feed_reset();
  for (int p = 0; p < PORTS; p++) reg_write(ADM_PORT_MAX + 4 * p, MAX_FRAME);
  enable_port(0, 25000);

  // A port CIR below the rate only orders ports, so the shares keep the quanta
  shape_set(0, 1'b1, 5.0, MAX_FRAME + 20);

  // Sites 0 and 1 of port 0 at 1:3
  site_quantum(0, 64);
  site_quantum(1, 192);
  shape_backlog(8 * 0 + 2, MAX_FRAME, 4);

  // Services 4 and 5 of site 1 at 1:3
  service_quantum(4, 100);
  service_quantum(5, 300);
  shape_backlog(8 * 4 + 2, MAX_FRAME, 4);

  // Queues 2 and 3 of service 5 at 1:2
  queue_quantum(8 * 5 + 2, 64);
  queue_quantum(8 * 5 + 3, 128);
  shape_backlog(8 * 5 + 2, MAX_FRAME, 4);
  shape_backlog(8 * 5 + 3, MAX_FRAME, 4);

  feed_start();
  repeat (settle) @(posedge clk);
  shape_interval_begin();
  repeat (span) @(posedge clk);
  shape_solve();
  reg_peek(SCH_VMISS, vmiss);

  measured_total = node_measured(SITE_NODE + 0) + node_measured(SITE_NODE + 1);
  fluid_total    = bqt_shares_rate(SHARES_SITE, 0) + bqt_shares_rate(SHARES_SITE, 1);
  scale          = measured_total / fluid_total;
  $display("[%0d] dwrr_overdraft: port 0 at %.3f Gb/s of %.3f, VMISS %0d, rate not checked", cycle,
           to_gbps(measured_total), to_gbps(fluid_total), vmiss);
  if (measured_total <= 0) tb_error("dwrr_overdraft: port 0 sent nothing");

  check_share("site 0", node_measured(SITE_NODE + 0), scale * bqt_shares_rate(SHARES_SITE, 0), 0.02, 1'b1);
  check_share("site 1", node_measured(SITE_NODE + 1), scale * bqt_shares_rate(SHARES_SITE, 1), 0.02, 1'b1);
  check_share("service 4", node_measured(SERVICE_NODE + 4), scale * bqt_shares_rate(SHARES_SERVICE, 4),
              0.02, 1'b1);
  check_share("service 5", node_measured(SERVICE_NODE + 5), scale * bqt_shares_rate(SHARES_SERVICE, 5),
              0.02, 1'b1);
  check_share("queue 42", queue_measured(8 * 5 + 2), scale * bqt_shares_rate(SHARES_QUEUE, 8 * 5 + 2),
              0.02, 1'b1);
  check_share("queue 43", queue_measured(8 * 5 + 3), scale * bqt_shares_rate(SHARES_QUEUE, 8 * 5 + 3),
              0.02, 1'b1);

  feed_stop();
  fast_drain();
  drain_and_check();
endtask
