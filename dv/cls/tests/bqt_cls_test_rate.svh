// ============================================================================
// bqt_cls_test_rate.svh
// 100 Gb/s streams of fixed, mixed and jumbo-among-small sizes
// ============================================================================

// ============================================================================
// Bounds
// ============================================================================

// Worst-case delay and buffer bound with egress ready
localparam int DECIDE_CYCLES = 28;
localparam int FREE_BEATS    = CFG.buffer_beats - CFG.records + 1;
localparam int OLDEST_BEATS  = FRAME_BEATS < FREE_BEATS ? FRAME_BEATS : FREE_BEATS;
localparam int AHEAD_DELAY   = CFG.buffer_beats + READ_AHEAD;
localparam int OWN_DELAY     = OLDEST_BEATS + FRAME_BEATS + DECIDE_CYCLES + 4;
localparam int WORST_DELAY   = AHEAD_DELAY > OWN_DELAY ? AHEAD_DELAY : OWN_DELAY;
localparam int BUFFER_BOUND  = FRAME_BEATS + DECIDE_CYCLES + 1;

// Latency and recovery bounds
localparam int LATENCY_BOUND = 32;
localparam int RECOVER_BOUND = 3;

// Once m_axis_tready rises a later beat waits only for buffer space. A first
// beat may also wait for a record, which the worst-case delay covers.
task automatic check_recovery();
  if (recover_later_max > RECOVER_BOUND) begin
    tb_error($sformatf("a later beat waited %0d cycles after m_axis_tready rose, bound %0d", recover_later_max,
                       RECOVER_BOUND));
  end
  if (recover_first_max > WORST_DELAY) begin
    tb_error($sformatf("a first beat waited %0d cycles after m_axis_tready rose, bound %0d", recover_first_max,
                       WORST_DELAY));
  end
endtask

// Services and profiles inside the reduced tables
localparam int RATE_SERVICE  = CFG.services > 300 + PORTS ? 300 : CFG.services - PORTS;
localparam int RATE_PROFILES = CFG.profiles > 8 ? 8 : CFG.profiles - 1;

// ============================================================================
// Test
// ============================================================================

// Every port on one service and one class, or services, classes and
// profiles drawn at random
task automatic rate_config(input bit random_policers);
  if (!random_policers) begin
    set_profile_mbps(1, 40000.0, 70000.0, 40000, 80000);
    set_profile_mbps(2, 60000.0, 90000.0, 60000, 120000, 20);
    set_service(RATE_SERVICE, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 5);
    set_cpolicer(CLASSES * RATE_SERVICE + 5, 1);
    set_spolicer(RATE_SERVICE, 2);
    for (int p = 0; p < PORTS; p++) set_port(p, KEY_PORT, 1'b0, 1'b0, p % 8, RATE_SERVICE);
    return;
  end
  for (int n = 1; n <= RATE_PROFILES; n++) begin
    real cir = 1000.0 * $urandom_range(1, 60);
    set_profile_mbps(n, cir, cir + 1000.0 * $urandom_range(40), 2000 + $urandom_range(60000),
                     80000 + $urandom_range(100000), int'($urandom_range(40)) - 8);
  end
  for (int i = 0; i < COS_ENTRIES; i++) set_cos(0, i, $urandom_range(7), $urandom_range(2));
  for (int p = 0; p < PORTS; p++) begin
    int service = RATE_SERVICE + p;
    set_service(service, 1'b1, TRUST_DSCP, 0, $urandom_range(1), $urandom_range(1), p % 8);
    set_spolicer(service, $urandom_range(RATE_PROFILES));
    for (int c = 0; c < CLASSES; c++) set_cpolicer(CLASSES * service + c, $urandom_range(RATE_PROFILES));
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
  if (latency_max > LATENCY_BOUND) begin
    tb_error($sformatf("last beat to SOP took %0d cycles with the path clear, bound %0d", latency_max, LATENCY_BOUND));
  end
  if (gbps < 99.0) tb_error($sformatf("offered only %.2f Gb/s", gbps));

  // Up to three beats may have left the buffer for egress and not yet
  // m_axis
  if (buffer_peak - READ_AHEAD > BUFFER_BOUND) begin
    tb_error($sformatf("%0d beats written and not yet sent or dropped, more than the buffer bound %0d and %0d read ahead",
                       buffer_peak, BUFFER_BOUND, READ_AHEAD));
  end

  // At a steady size the next frame arrives as the one ahead leaves, so
  // only mixed sizes reach the gap check. A frame at the reduced limit
  // leaves within the gap check's window, so at 100 Gb/s a frame behind it
  // is hardly ever old enough, and the reduced runs do not require one.
  if (length <= 0 && FRAME_BEATS > DECISION_PRESENT && gap_checks == 0) tb_error("no egress gap was checked");
  check_counters();
endtask
