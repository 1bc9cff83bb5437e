// ============================================================================
// bqt_test_pause.svh
// Received PFC pause with every queue of a port backlogged
// ============================================================================

localparam int PAUSE_PORT  = 0;
localparam int OTHER_PORT  = 1;
localparam int PAUSE_GRANT = 3;

localparam int PAUSE_SERVICES = 64;
localparam int PAUSE_LONGEST  = 192;
localparam int PAUSE_LIMIT    = 32;

// Frame length and quantum of each queue index. Every DWRR quantum is a
// whole number of its queue's frames, and a service quantum of 9,216 bytes
// holds four rounds of queues 2 to 7 and eight of queues 5 to 7, so a turn
// of a service ends where it began in its queues' round.
localparam int PAUSE_LENGTH[8]  = '{128, 128, 64, 128, 192, 64, 128, 192};
localparam int PAUSE_QUANTUM[8] = '{0, 0, 192, 384, 576, 320, 256, 576};
localparam int PAUSE_DEPTH      = 12;

// A queue holds a frame while more of its frames are past ingress and not
// yet started than two waiting descriptors, two granted reads and one
// enqueue in flight
localparam int PAUSE_HELD_MIN   = 6;

int  pause_latency;
real pause_rates[NUM_PRIOS];
real pause_other_rate;
int  pause_cycles;
int  pause_held_least;
int  pause_held_queue;

// Lowest count of frames held for an unpaused DWRR queue of the paused port
function automatic void pause_held_check();
  for (int v = 0; v < PAUSE_SERVICES; v++) begin
    for (int k = 2; k < 8; k++) begin
      if (pfc_pause[PAUSE_PORT][prio_of_index[k]]) continue;
      if (bound_held[8 * v + k] < pause_held_least) begin
        pause_held_least = bound_held[8 * v + k];
        pause_held_queue = 8 * v + k;
      end
    end
  end
endfunction

// Per-priority rates of the paused port and the rate of the other port
task automatic pause_measure(input string step, input int cycles);
  longint start[NUM_PRIOS];
  longint start_wire = wire_bytes[PAUSE_PORT];
  longint other_wire = wire_bytes[OTHER_PORT];
  real    port_rate;
  string  line = "";
  longint drops = drops_total();
  for (int c = 0; c < NUM_PRIOS; c++) start[c] = prio_bytes[PAUSE_PORT][c];
  pause_held_least = 32'h7FFF_FFFF;
  pause_held_queue = -1;
  repeat (cycles) begin
    @(posedge clk);
    pause_held_check();
  end
  if (drops_total() != drops) begin
    tb_error($sformatf("pause %s: %0d frames dropped, the backlog was sized for none", step,
                       drops_total() - drops));
  end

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
  for (int c = 0; c < NUM_PRIOS; c++) fluid[c] = 0;
  bqt_shares_clear();
  for (int p = 0; p < PORTS; p++) bqt_shares_port(p, 0.0, overhead_of[p]);
  bqt_shares_port(PAUSE_PORT, bytes_per_cycle(mac_mbps[PAUSE_PORT]), overhead_of[PAUSE_PORT]);
  for (int v = 0; v < PAUSE_SERVICES; v++) begin
    for (int k = 0; k < 8; k++) begin
      bqt_shares_queue(8 * v + k, PAUSE_QUANTUM[k], real'(PAUSE_LENGTH[k]),
                       mask[prio_of_index[k]] ? 0.0 : -1.0);
    end
  end
  bqt_shares_solve();
  for (int v = 0; v < PAUSE_SERVICES; v++) begin
    for (int k = 0; k < 8; k++) fluid[prio_of_index[k]] += bqt_shares_rate(SHARES_QUEUE, 8 * v + k);
  end
endfunction

// Measured rates against the fluid ones, within 2%. A priority that the
// computation gives nothing must send nothing, apart from the frames that
// its descriptor FIFO held when the interval began.
//
// The shares hold only over whole rounds of a service's queues. At each end
// of the interval the service in its turn can be up to one quantum and one
// frame of a priority away from its share, and the MAC FIFO between egress
// and the wire can hold up to its credit limit of beats, so the interval
// must be long enough that 2% of a share covers twice the first and the
// priority's part of the second. A service whose turn spans a pause change
// can be further off until its next turn, which this bound leaves out.
task automatic pause_expect_model(input string step, input bit [NUM_PRIOS-1:0] mask);
  real    fluid[NUM_PRIOS];
  real    total = 0;
  longint waiting = 4 * (PAUSE_LONGEST + overhead_of[PAUSE_PORT]);
  pause_fluid(mask, fluid);
  for (int c = 0; c < NUM_PRIOS; c++) total += fluid[c];
  for (int c = 0; c < NUM_PRIOS; c++) begin
    real expected = gbps_of(fluid[c] * real'(pause_cycles), pause_cycles);
    real limit    = 0.02 * expected;
    real error    = pause_rates[c] - expected;
    if (fluid[c] == 0.0) begin
      limit = gbps_of(real'(waiting), pause_cycles);
    end else if (PAUSE_QUANTUM[c] != 0) begin
      real frame = real'(PAUSE_LENGTH[c] + overhead_of[PAUSE_PORT]);
      real turn  = real'(PAUSE_QUANTUM[c]) * frame / real'(PAUSE_LENGTH[c]);
      real ends  = 2.0 * (turn + frame) + fluid[c] / total * real'(PAUSE_LIMIT * 64);
      if (ends > 0.02 * fluid[c] * real'(pause_cycles)) begin
        tb_error($sformatf("pause %s: %0d cycles are too short to resolve 2%% of priority %0d",
                           step, pause_cycles, c));
      end
    end
    $display("[%0d] pause %s: priority %0d at %6.3f Gb/s, fluid %6.3f (%s%.2f%%), allowed deviation %6.3f",
             cycle, step, c, pause_rates[c], expected, error < 0 ? "-" : "+",
             expected > 0 ? 100.0 * (error < 0 ? -error : error) / expected : 0.0, limit);
    if ((error < 0 ? -error : error) > limit) begin
      tb_error($sformatf("pause %s: priority %0d at %.3f Gb/s, fluid %.3f", step, c, pause_rates[c],
                         expected));
    end
  end

  // The shares assume that no unpaused queue ran dry
  if (pause_held_queue >= 0) begin
    $display("[%0d] pause %s: least frames held by an unpaused DWRR queue %0d (queue %0d)", cycle,
             step, pause_held_least, pause_held_queue);
  end
  if (pause_held_queue >= 0 && pause_held_least < PAUSE_HELD_MIN) begin
    tb_error($sformatf("pause %s: queue %0d held %0d frames, so it may have run dry", step,
                       pause_held_queue, pause_held_least));
  end
endtask

task automatic test_pause();
  int measure = 20_000;
  int share   = 200_000;

  void'($value$plusargs("PAUSE_CYCLES=%d", measure));
  void'($value$plusargs("PAUSE_SHARE_CYCLES=%d", share));
  if (max_cycles < 4 * longint'(share) + 20 * longint'(measure) + 200_000) begin
    max_cycles = 4 * longint'(share) + 20 * longint'(measure) + 200_000;
  end
  topology_defaults();
  feed_reset();

  // Queue index k has priority k, so the lengths and quanta above are per
  // priority too
  foreach (prio_of_index[k]) begin
    if (prio_of_index[k] != k) tb_error("pause: the test needs the reset PRIO_MAP");
  end

  // Every queue of the paused port, sixteen queues on the other
  enable_port(PAUSE_PORT, 25000, PAUSE_LIMIT);
  enable_port(OTHER_PORT, 10000);
  for (int v = 0; v < PAUSE_SERVICES; v++) begin
    for (int k = 2; k < 8; k++) reg_write(SCH_QUEUE_QUANT + 4 * (8 * v + k), PAUSE_QUANTUM[k]);
  end
  feed_longest = PAUSE_LONGEST;
  track_on     = 1;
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
    for (int k = 0; k < 8; k++) begin
      feed_depth[8*v+k]  = PAUSE_DEPTH;
      feed_length[8*v+k] = PAUSE_LENGTH[k];
    end
  end
  for (int v = 64; v < 80; v++) feed_depth[8*v+2] = 4;
  // The first fill goes in ahead of the refills, so the settle counts from
  // when it has gone in
  feed_start();
  @(posedge clk);
  begin
    longint fill_start = cycle;
    while (upstream_frames() > PORTS && cycle - fill_start < 200_000) @(posedge clk);
    if (upstream_frames() > PORTS) tb_error("pause: the first fill did not go in");
    $display("[%0d] pause: first fill in after %0d cycles", cycle, cycle - fill_start);
  end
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
  pause_gated(8'h03, measure);
  pause_measure("0 and 1 paused", share);
  pause_expect_model("0 and 1 paused", 8'h03);

  // Three more priorities paused in mid-traffic
  pause_free(8'h1F, measure);
  pause_measure("0 to 4 paused", share);
  pause_expect_model("0 to 4 paused", 8'h1F);

  // Released again in mid-traffic
  pause_free(8'h03, measure);
  pause_measure("0 and 1 paused again", share);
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
  pause_measure("0 and 1 paused after release", share);
  pause_expect_model("0 and 1 paused after release", 8'h03);
  pause_free(8'h00, 2000);

  feed_stop();
  sample_touched_queues(32);
  fast_drain();
  drain_and_check();
endtask
