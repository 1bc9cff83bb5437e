// ============================================================================
// bqt_test_pause.svh
// Received PFC pause with every queue of a port backlogged
// ============================================================================

localparam int PAUSE_PORT  = 0;
localparam int OTHER_PORT  = 1;
localparam int PAUSE_GRANT = 3;

int  pause_latency;
real pause_rates[NUM_PRIOS];
real pause_other_rate;

// Per-priority rates of the paused port and the rate of the other port
task automatic pause_measure(input string step, input int cycles);
  longint start[NUM_PRIOS];
  longint start_wire = wire_bytes[PAUSE_PORT];
  longint other_wire = wire_bytes[OTHER_PORT];
  real    port_rate;
  string  line = "";
  for (int c = 0; c < NUM_PRIOS; c++) start[c] = prio_bytes[PAUSE_PORT][c];
  repeat (cycles) @(posedge clk);

  for (int c = 0; c < NUM_PRIOS; c++) begin
    pause_rates[c] = gbps_of(real'(prio_bytes[PAUSE_PORT][c] - start[c]), cycles);
    line = {line, $sformatf(" %6.3f", pause_rates[c])};
  end
  port_rate        = gbps_of(real'(wire_bytes[PAUSE_PORT] - start_wire), cycles);
  pause_other_rate = gbps_of(real'(wire_bytes[OTHER_PORT] - other_wire), cycles);
  $display("[%0d] pause %s: priorities 0 to 7 at%s Gb/s, port %0d wire %6.3f, port %0d wire %6.3f",
           cycle, step, line, PAUSE_PORT, port_rate, OTHER_PORT, pause_other_rate);
  if (port_rate < 0.995 * real'(mac_mbps[PAUSE_PORT]) / 1000.0 && pfc_pause[PAUSE_PORT] != '1) begin
    tb_error($sformatf("pause %s: port %0d fell below its rate with unpaused priorities backlogged",
                       step, PAUSE_PORT));
  end
  if (pause_other_rate < 0.995 * real'(mac_mbps[OTHER_PORT]) / 1000.0) begin
    tb_error($sformatf("pause %s: port %0d slowed down by pause on port %0d", step, OTHER_PORT,
                       PAUSE_PORT));
  end
endtask

// Credits are held back until the port has gone quiet, the pause changes, and
// credits return several cycles later, so every frame start after that must
// follow the new pause state exactly
task automatic pause_gated(input bit [NUM_PRIOS-1:0] mask, input int cycles);
  int     saved = mac_mbps[PAUSE_PORT];
  longint quiet;
  longint resumed;
  longint first_beat;
  int     seen;

  mac_mbps[PAUSE_PORT] = 0;
  quiet = cycle;
  while (cycle - quiet < 200) begin
    @(posedge clk);
    if (m_axis_tvalid === 1'b1 && int'(m_axis_tdest) == PAUSE_PORT) quiet = cycle;
  end
  @(posedge clk);
  pfc_pause[PAUSE_PORT] <= mask;
  repeat (PAUSE_GRANT + 5) @(posedge clk);

  sop_cycle_log.delete();
  sop_prio_log.delete();
  sop_watch_port = PAUSE_PORT;
  sop_watch      = 1;
  mac_mbps[PAUSE_PORT] = saved;
  while (credit_return[PAUSE_PORT] !== 1'b1) @(posedge clk);
  resumed = cycle;
  first_beat = -1;
  while (first_beat < 0 && cycle - resumed < 2000) begin
    @(posedge clk);
    if (m_axis_tvalid === 1'b1 && int'(m_axis_tdest) == PAUSE_PORT) first_beat = cycle;
  end
  if (first_beat < 0 && mask != '1) tb_error("pause: no egress beat after credits returned");
  if (first_beat >= 0 && first_beat - resumed > pause_latency) pause_latency = int'(first_beat - resumed);

  repeat (cycles) @(posedge clk);
  sop_watch = 0;
  seen = 0;
  foreach (sop_prio_log[i]) begin
    if (sop_prio_log[i] >= 0 && mask[sop_prio_log[i]]) begin
      seen++;
      if (seen <= 5) begin
        tb_error($sformatf("pause: frame of paused priority %0d started at cycle %0d with pause mask %02h set before any credit returned",
                           sop_prio_log[i], sop_cycle_log[i], mask));
      end
    end
  end
  $display("[%0d] pause: mask %02h applied with credits held, %0d frame starts after, %0d of paused priorities, credit to beat %0d cycles",
           cycle, mask, sop_prio_log.size(), seen, first_beat < 0 ? -1 : int'(first_beat - resumed));
endtask

// Pause changed in mid-traffic: a frame of a newly paused priority may show
// only if its read could have been granted before the change took hold
task automatic pause_free(input bit [NUM_PRIOS-1:0] mask, input int cycles);
  bit [NUM_PRIOS-1:0] earlier  = pfc_pause[PAUSE_PORT];
  bit [NUM_PRIOS-1:0] released = earlier & ~mask;
  longint             change;
  longint             bound;
  longint             last_paused = -1;
  int                 late = 0;
  int                 allowed = 0;
  longint             resumed[NUM_PRIOS];

  repeat ($urandom_range(40)) @(posedge clk);
  sop_cycle_log.delete();
  sop_prio_log.delete();
  sop_watch_port = PAUSE_PORT;
  sop_watch      = 1;
  pfc_pause[PAUSE_PORT] <= mask;
  @(posedge clk);
  change = cycle;
  bound  = change + PAUSE_GRANT + pause_latency;
  repeat (cycles) @(posedge clk);
  sop_watch = 0;

  for (int c = 0; c < NUM_PRIOS; c++) resumed[c] = -1;
  foreach (sop_prio_log[i]) begin
    int c = sop_prio_log[i];
    if (c < 0) continue;
    if (mask[c]) begin
      if (sop_cycle_log[i] > bound) begin
        late++;
        if (late <= 5) begin
          tb_error($sformatf("pause: frame of priority %0d started at cycle %0d, pause set at %0d (last allowed %0d)",
                             c, sop_cycle_log[i], change, bound));
        end
      end else begin
        allowed++;
        last_paused = sop_cycle_log[i];
      end
    end else if (released[c] && resumed[c] < 0) begin
      resumed[c] = sop_cycle_log[i];
    end
  end
  $display("[%0d] pause: mask %02h -> %02h at cycle %0d, %0d paused-priority frames shown by cycle %0d (bound %0d), %0d late",
           cycle, earlier, mask, change, allowed, last_paused, bound, late);
  for (int c = 0; c < NUM_PRIOS; c++) begin
    if (released[c]) begin
      $display("[%0d] pause: priority %0d released, first frame after %0d cycles", cycle, c,
               resumed[c] < 0 ? -1 : int'(resumed[c] - change));
    end
  end
endtask

// Priorities released from pause must resume when nothing else outranks them
task automatic pause_expect_resumed(input bit [NUM_PRIOS-1:0] expected);
  for (int c = 0; c < NUM_PRIOS; c++) begin
    if (expected[c] && pause_rates[c] == 0.0) tb_error($sformatf("pause: priority %0d did not resume", c));
  end
endtask

// Unpaused priorities keep at least their rate when others pause
task automatic pause_expect_kept(input real earlier[NUM_PRIOS], input bit [NUM_PRIOS-1:0] mask);
  for (int c = 0; c < NUM_PRIOS; c++) begin
    if (!mask[c] && pause_rates[c] < 0.98 * earlier[c]) begin
      tb_error($sformatf("pause: unpaused priority %0d fell from %.3f to %.3f Gb/s", c, earlier[c],
                         pause_rates[c]));
    end
    if (mask[c] && pause_rates[c] != 0.0) begin
      tb_error($sformatf("pause: paused priority %0d still at %.3f Gb/s", c, pause_rates[c]));
    end
  end
endtask

task automatic test_pause();
  int  measure = 20_000;
  real previous[NUM_PRIOS];

  void'($value$plusargs("PAUSE_CYCLES=%d", measure));
  topology_defaults();
  feed_reset();

  // Every queue of the paused port, sixteen queues on the other
  enable_port(PAUSE_PORT, 25000);
  enable_port(OTHER_PORT, 10000);
  feed_longest = 192;
  for (int v = 0; v < 64; v++) begin
    for (int k = 0; k < 8; k++) feed_depth[8*v+k] = 4;
  end
  for (int v = 64; v < 80; v++) feed_depth[8*v+2] = 4;
  feed_start();
  repeat (10_000) @(posedge clk);

  // Nothing paused
  pause_measure("none paused", measure);
  if (pause_rates[0] == 0.0) tb_error("pause: priority 0 carries nothing before any pause");

  // Strict queues paused: DWRR priorities 2 to 7 share the port
  pause_latency = 0;
  pause_gated(8'h03, 2000);
  pause_gated(8'h00, 2000);
  pause_gated(8'h03, 2000);
  pause_measure("0 and 1 paused", measure);
  pause_expect_kept('{0, 0, 0, 0, 0, 0, 0, 0}, 8'h03);
  pause_expect_resumed(8'hFC);
  previous = pause_rates;

  // Three more priorities paused in mid-traffic
  pause_free(8'h1F, measure);
  pause_measure("0 to 4 paused", measure);
  pause_expect_kept(previous, 8'h1F);

  // Released again in mid-traffic
  pause_free(8'h03, measure);
  pause_measure("0 and 1 paused again", measure);
  pause_expect_resumed(8'hFC);

  // Every priority paused with credits held: the port must go silent
  pause_gated(8'hFF, measure);
  pause_measure("all paused", measure);
  pause_expect_kept('{0, 0, 0, 0, 0, 0, 0, 0}, 8'hFF);

  // Release all
  pause_free(8'h00, measure);
  pause_measure("released", measure);
  pause_expect_resumed(8'hFF);

  feed_stop();
  sample_touched_queues(32);
  fast_drain();
  drain_and_check();
endtask
