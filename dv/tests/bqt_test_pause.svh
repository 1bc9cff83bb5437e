// ============================================================================
// bqt_test_pause.svh
// Received PFC pause with every queue of a port backlogged
// ============================================================================

localparam int PAUSE_PORT  = 0;
localparam int OTHER_PORT  = 1;
localparam int PAUSE_GRANT = 3;

localparam int PAUSE_SERVICES = 64;
localparam int PAUSE_LONGEST  = 192;
localparam int PAUSE_QUANTUM  = 192;

int  pause_latency;
real pause_rates[NUM_PRIOS];
real pause_other_rate;
int  pause_cycles;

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
  pause_cycles     = cycles;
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

// Per-priority rates of the paused port from the fluid computation, with
// the queues of paused priorities taken out
function automatic void pause_fluid(input bit [NUM_PRIOS-1:0] mask, output real fluid[NUM_PRIOS]);
  real mean = library_mean(0, PAUSE_LONGEST);
  for (int c = 0; c < NUM_PRIOS; c++) fluid[c] = 0;
  bqt_shares_clear();
  for (int p = 0; p < PORTS; p++) bqt_shares_port(p, 0.0, overhead_of[p]);
  bqt_shares_port(PAUSE_PORT, bytes_per_cycle(mac_mbps[PAUSE_PORT]), overhead_of[PAUSE_PORT]);
  for (int v = 0; v < PAUSE_SERVICES; v++) begin
    for (int k = 0; k < 8; k++) begin
      bqt_shares_queue(8 * v + k, PAUSE_QUANTUM, mean, mask[prio_of_index[k]] ? 0.0 : -1.0);
    end
  end
  bqt_shares_solve();
  for (int v = 0; v < PAUSE_SERVICES; v++) begin
    for (int k = 0; k < 8; k++) fluid[prio_of_index[k]] += bqt_shares_rate(SHARES_QUEUE, 8 * v + k);
  end
endfunction

// Measured rates against the fluid ones. A DWRR queue can be ahead of or
// behind its share by its quantum plus one frame at each end of the
// interval, so twice that much per service is allowed beside the 2%. With
// 64 services this is more than a priority's share in a short interval, and
// the shares themselves are checked by the shaping test. A priority that the
// computation gives nothing must send nothing, apart from the frames that
// its descriptor FIFO held when the interval began.
task automatic pause_expect_model(input string step, input bit [NUM_PRIOS-1:0] mask);
  real    fluid[NUM_PRIOS];
  longint waiting = 4 * PAUSE_LONGEST;
  pause_fluid(mask, fluid);
  for (int c = 0; c < NUM_PRIOS; c++) begin
    real expected = gbps_of(fluid[c] * real'(pause_cycles), pause_cycles);
    real slack    = c >= 2 ? real'(2 * PAUSE_SERVICES * (PAUSE_QUANTUM + PAUSE_LONGEST + overhead_of[PAUSE_PORT])) : 0.0;
    real limit    = 0.02 * expected + gbps_of(slack, pause_cycles);
    real error    = pause_rates[c] - expected;
    if (fluid[c] == 0.0) limit = gbps_of(real'(waiting), pause_cycles);
    $display("[%0d] pause %s: priority %0d at %6.3f Gb/s, fluid %6.3f, allowed deviation %6.3f", cycle,
             step, c, pause_rates[c], expected, limit);
    if ((error < 0 ? -error : error) > limit) begin
      tb_error($sformatf("pause %s: priority %0d at %.3f Gb/s, fluid %.3f", step, c, pause_rates[c],
                         expected));
    end
  end
endtask

task automatic test_pause();
  int  measure = 20_000;

  void'($value$plusargs("PAUSE_CYCLES=%d", measure));
  topology_defaults();
  feed_reset();

  // Every queue of the paused port, sixteen queues on the other
  enable_port(PAUSE_PORT, 25000);
  enable_port(OTHER_PORT, 10000);
  feed_longest = 192;
  for (int v = 0; v < PAUSE_SERVICES; v++) begin
    for (int k = 2; k < 8; k++) reg_write(SCH_QUEUE_QUANT + 4 * (8 * v + k), PAUSE_QUANTUM);
  end
  feed_longest = PAUSE_LONGEST;
  begin
    int queues[$];
    for (int v = 0; v < PAUSE_SERVICES; v++) begin
      for (int k = 0; k < 8; k++) queues.push_back(8 * v + k);
    end
    for (int v = 64; v < 80; v++) queues.push_back(8 * v + 2);
    prime_queues(queues);
  end

  // A strict queue must not run dry while its refills travel back through
  // ingress, or the queues below it are served in the gap
  for (int v = 0; v < PAUSE_SERVICES; v++) begin
    for (int k = 0; k < 8; k++) feed_depth[8*v+k] = k < 2 ? 12 : 6;
  end
  for (int v = 64; v < 80; v++) feed_depth[8*v+2] = 4;
  feed_start();
  repeat (15_000) @(posedge clk);

  // Nothing paused: strict queue 0 of every service takes the port
  pause_measure("none paused", measure);
  pause_expect_model("none paused", 8'h00);

  // Queue 0 paused: strict queue 1 takes the port
  pause_latency = 0;
  pause_gated(8'h01, 2000);
  pause_measure("0 paused", measure);
  pause_expect_model("0 paused", 8'h01);

  // Strict queues paused: DWRR priorities 2 to 7 share the port
  pause_gated(8'h03, 2000);
  pause_gated(8'h00, 2000);
  pause_gated(8'h03, 2000);
  pause_measure("0 and 1 paused", measure);
  pause_expect_model("0 and 1 paused", 8'h03);

  // Three more priorities paused in mid-traffic
  pause_free(8'h1F, measure);
  pause_measure("0 to 4 paused", measure);
  pause_expect_model("0 to 4 paused", 8'h1F);

  // Released again in mid-traffic
  pause_free(8'h03, measure);
  pause_measure("0 and 1 paused again", measure);
  pause_expect_model("0 and 1 paused again", 8'h03);

  // Every priority paused with credits held: the port must go silent
  pause_gated(8'hFF, measure);
  pause_measure("all paused", measure);
  pause_expect_model("all paused", 8'hFF);

  // Release all, then the strict queues again
  pause_free(8'h00, measure);
  pause_measure("released", measure);
  pause_expect_model("released", 8'h00);
  pause_free(8'h03, measure);
  pause_measure("0 and 1 paused after release", measure);
  pause_expect_model("0 and 1 paused after release", 8'h03);
  pause_free(8'h00, 2000);

  // Every priority paused for four cycles only, after which the port must
  // share as before
  pause_free(8'hFF, 4);
  pfc_pause[PAUSE_PORT] <= 8'h00;
  repeat (2000) @(posedge clk);
  pause_measure("after a short pause", measure);
  pause_expect_model("after a short pause", 8'h00);

  feed_stop();
  sample_touched_queues(32);
  fast_drain();
  drain_and_check();
endtask
