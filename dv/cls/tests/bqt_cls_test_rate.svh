// ============================================================================
// bqt_cls_test_rate.svh
// 100 Gb/s streams of fixed, mixed and jumbo-among-small sizes
// ============================================================================

localparam int WORST_DELAY = 305;

// Every port on one service and one class, or services, classes and
// profiles drawn at random
task automatic rate_config(input bit random_policers);
  if (!random_policers) begin
    set_profile_mbps(1, 40000.0, 70000.0, 40000, 80000);
    set_profile_mbps(2, 60000.0, 90000.0, 60000, 120000, 20);
    set_service(300, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 5);
    set_cpolicer(CLASSES * 300 + 5, 1);
    set_spolicer(300, 2);
    for (int p = 0; p < PORTS; p++) set_port(p, KEY_PORT, 1'b0, 1'b0, p % 8, 300);
    return;
  end
  for (int n = 1; n < 9; n++) begin
    real cir = 1000.0 * $urandom_range(1, 60);
    set_profile_mbps(n, cir, cir + 1000.0 * $urandom_range(40), 2000 + $urandom_range(60000),
                     80000 + $urandom_range(100000), int'($urandom_range(40)) - 8);
  end
  for (int i = 0; i < COS_ENTRIES; i++) set_cos(0, i, $urandom_range(7), $urandom_range(2));
  for (int p = 0; p < PORTS; p++) begin
    int service = 300 + p;
    set_service(service, 1'b1, TRUST_DSCP, 0, $urandom_range(1), $urandom_range(1), p % 8);
    set_spolicer(service, $urandom_range(8));
    for (int c = 0; c < CLASSES; c++) set_cpolicer(CLASSES * service + c, $urandom_range(8));
    set_port(p, KEY_PORT, 1'b0, 1'b1, 0, service);
  end
endtask

task automatic test_rate();
  string  size_name = "64";
  string  policers  = "one";
  longint span      = 20_000;
  int     length;
  real    gbps;

  void'($value$plusargs("RATE_SIZE=%s", size_name));
  void'($value$plusargs("RATE_POLICERS=%s", policers));
  void'($value$plusargs("RATE_CYCLES=%d", span));
  length = size_name == "mixed" ? LENGTH_MIX : size_name == "jumbo" ? LENGTH_JUMBO : size_name.atoi();
  rate_config(policers == "random");

  measure_start();
  gap_check = 1;
  offer_random(policers == "random" ? "ipv4_dscp" : "ipv4_udp", 0, PORTS, 100000, span, length);
  gbps = real'(wire_bytes_in) * 8.0 / (real'(measured_cycles) * real'(CORE_PERIOD) * 1.0e-3);
  $display("[%0d] %s bytes, %s policers: %0d frames, %.2f Gb/s offered with the wire gap, %.2f Mpps",
           cycle, size_name, policers, frames_in, gbps,
           real'(frames_in) / (real'(measured_cycles) * real'(CORE_PERIOD) * 1.0e-6));
  wait_drain();

  // Only the one-cycle pacing of a one-beat frame after a last beat may hold
  // a beat back
  $display("[%0d] %0d one-beat frames waited one cycle for the pacing", cycle, pacing_waits);
  if (held_beats != 0) begin
    tb_error($sformatf("s_axis_tready held back %0d beats of the 100 Gb/s stream other than by the pacing, longest %0d cycles",
                       held_beats, held_worst));
  end
  if (offer_delay_max > WORST_DELAY) begin
    tb_error($sformatf("first offer to SOP took %0d cycles, worst case %0d", offer_delay_max, WORST_DELAY));
  end
  if (gbps < 99.0) tb_error($sformatf("offered only %.2f Gb/s", gbps));

  // At a steady size the next frame arrives as the one ahead leaves, so
  // only mixed sizes reach the gap check
  if (length <= 0 && gap_checks == 0) tb_error("no egress gap was checked");
  check_counters();
endtask
