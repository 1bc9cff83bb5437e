// ============================================================================
// bqt_test_lossless.svh
// Incast on a lossless priority with lossy overflow
// ============================================================================

localparam int LOSSLESS_PRIO  = 3;
localparam int LOSSLESS_LEN   = 65;
localparam int PAIR_CLASS0    = 0;
localparam int FRAME_CELLS    = 144;
localparam int PAIR_XOFF      = 64;
localparam int PAIR_XON       = 32;
localparam int LOSSY_LONGEST  = 1518;
localparam int FULL_QUANTUM   = 9216;
localparam int SLOW_QUANTUM   = 256;

// Link rates in Mb/s: lossless upstream ports 0 to 7, lossy ones 12 and 13
int ingress_link[PORTS] = '{25000, 25000, 10000, 10000, 1000, 1000, 1000, 1000,
                            0, 0, 0, 0, 25000, 25000, 0, 0};
int lossless_headroom[PORTS];
int lossless_queue[PORTS];
int lossless_quantum[PORTS];
int lossless_xoffs[PORTS];
int lossy_queues[$];
bit lossless_feeding;
bit lossy_feeding;

// ==========================================================================
// Upstream links
// ==========================================================================

// A frame waits here until its link may start it: the link rate allows it
// and XOFF of its priority has not been seen for the response time. One
// frame at a time is handed to the ingress driver, so it starts within a
// few cycles of that decision.
bqt_frame                   link_pending[PORTS][$];
longint                     link_budget[PORTS];
int                         link_mbps[PORTS];
bit                         link_on;
bit [PORTS*NUM_PRIOS-1:0]   link_xoff_history[XOFF_DEPTH];

function automatic bit link_xoff_seen(input int port, input int prio);
  bit [PORTS*NUM_PRIOS-1:0] level;
  if (cycle < longint'(xoff_delay)) return 1'b0;
  level = link_xoff_history[int'((cycle - longint'(xoff_delay)) % XOFF_DEPTH)];
  return level[port*NUM_PRIOS+prio];
endfunction

always @(posedge clk) begin
  link_xoff_history[int'(cycle % XOFF_DEPTH)] <= pfc_xoff;
  if (link_on) begin
    for (int p = 0; p < PORTS; p++) begin
      bit held;
      if (link_mbps[p] == 0) continue;
      link_budget[p] += longint'(link_mbps[p]);
      held = link_pending[p].size() != 0 && link_xoff_seen(p, link_pending[p][0].prio);
      if ((link_pending[p].size() == 0 || held) && link_budget[p] > longint'(link_mbps[p])) begin
        link_budget[p] = longint'(link_mbps[p]);
      end
      if (link_pending[p].size() != 0 && !held && link_budget[p] >= 0 && upstream[p].size() == 0) begin
        automatic bqt_frame f = link_pending[p].pop_front();
        link_budget[p] -= longint'(f.length + WIRE_GAP) * longint'(BYTE_UNITS);
        upstream[p].push_back(f);
      end
    end
  end
end

task automatic link_send(input int in_port, input int queue);
  bqt_frame f = make_frame(LOSSLESS_LEN);
  f.in_port = in_port;
  f.qid     = queue;
  f.prio    = LOSSLESS_PRIO;
  f.color   = 0;
  track_queue[f.tag] = queue;
  track_cells[f.tag] = f.beats();
  track_port[f.tag]  = port_of_queue(queue);
  track_sent++;
  touched_queue[queue] = 1;
  link_pending[in_port].push_back(f);
endtask

function automatic int link_frames();
  int total = 0;
  for (int p = 0; p < PORTS; p++) total += link_pending[p].size();
  return total;
endfunction

// Every MAC at full speed until the links have sent all they hold and the
// buffer is empty
task automatic lossless_drain();
  int     saved[PORTS];
  longint start = cycle;
  for (int p = 0; p < PORTS; p++) begin
    saved[p] = mac_mbps[p];
    if (port_enabled[p]) mac_mbps[p] = FAST_MBPS;
  end
  while (link_frames() != 0 && cycle - start < 500_000) repeat (64) @(posedge clk);
  if (link_frames() != 0) tb_error($sformatf("lossless: %0d frames still held upstream", link_frames()));
  wait_drain();
  for (int p = 0; p < PORTS; p++) mac_mbps[p] = saved[p];
endtask

// Reserve R in cells for one pair, as the specification gives it
function automatic int headroom_reserve(input int mbps, input int delay_cycles, input int frame_cells);
  real seconds = real'(delay_cycles + 10) / (CYCLES_PER_US * 1.0e6);
  real bits    = real'(mbps) * 1.0e6 * seconds;
  return 2 * int'($ceil(bits / (85.0 * 8.0))) + frame_cells;
endfunction

function automatic int pair_of(input int in_port);
  return 2 * in_port + PAIR_CLASS0;
endfunction

// ==========================================================================
// Upstream feeds
// ==========================================================================

task automatic lossless_feed();
  while (lossless_feeding) begin
    for (int p = 0; p < 12; p++) begin
      if (ingress_link[p] == 0) continue;
      while (link_pending[p].size() < 16) link_send(p, lossless_queue[p]);
    end
    @(posedge clk);
  end
endtask

task automatic lossy_feed(input int first_port, input int last_port);
  while (lossy_feeding) begin
    for (int p = first_port; p <= last_port; p++) begin
      while (upstream[p].size() < 8) begin
        track_send(make_frame(0, LOSSY_LONGEST), p, lossy_queues[$urandom_range(lossy_queues.size() - 1)], 0,
                   $urandom_range(2));
      end
    end
    @(posedge clk);
  end
endtask

// ==========================================================================
// Checks
// ==========================================================================

task automatic lossless_pairs_check(input string phase, input bit expect_xoff);
  int drops;
  reg_peek(REG_DROP_COUNT + 8 * 6, drops);
  if (drops != 0) tb_error($sformatf("lossless %s: DROP_COUNT[6] reads %0d", phase, drops));
  if (bqt_model_stat(STAT_LOSSLESS_DROPS, 0) != 0 || bqt_model_stat(STAT_DROP_REASON, 6) != 0) begin
    tb_error($sformatf("lossless %s: the model saw %0d lossless drops", phase,
                       bqt_model_stat(STAT_LOSSLESS_DROPS, 0)));
  end
  for (int p = 0; p < 12; p++) begin
    int xoffs;
    int high;
    if (ingress_link[p] == 0) continue;
    reg_peek(ADM_PAIR_STATS + 8 * pair_of(p), xoffs);
    reg_peek(ADM_PAIR_STATS + 8 * pair_of(p) + 4, high);
    $display("[%0d] lossless %s: ingress port %0d at %5.1f Gb/s, headroom high-water %4d of R %4d, %0d XOFF assertions, %0d in all",
             cycle, phase, p, real'(ingress_link[p]) / 1000.0, high, lossless_headroom[p],
             xoffs - lossless_xoffs[p], xoffs);
    if (high > lossless_headroom[p]) begin
      tb_error($sformatf("lossless %s: ingress port %0d headroom high-water %0d above R %0d", phase, p,
                         high, lossless_headroom[p]));
    end
    // XOFF_COUNT is never cleared, so the phase's own assertions are
    // counted from the previous reading
    if (expect_xoff && xoffs == lossless_xoffs[p]) begin
      tb_error($sformatf("lossless %s: ingress port %0d never saw XOFF, the incast did not congest",
                         phase, p));
    end
    reg_write(ADM_PAIR_STATS + 8 * pair_of(p) + 4, 0);
    lossless_xoffs[p] = xoffs;
  end
endtask

function automatic longint lossy_drops();
  return bqt_model_stat(STAT_DROP_REASON, 3) + bqt_model_stat(STAT_DROP_REASON, 4) +
         bqt_model_stat(STAT_DROP_REASON, 5);
endfunction

// Backlog the incast must build at every lossless pair, from the fluid
// shares of the egress ports. Twice XOFF_THRESH is asked for, because the
// fluid rates leave out the DWRR turns and the drain of the previous phase.
task automatic lossless_fluid_check(input string phase, input int egress_mbps, input longint duration);
  int  frame_cells = (LOSSLESS_LEN + 63) / 64;
  real lossy_mean  = library_mean(0, LOSSY_LONGEST);

  bqt_shares_clear();
  bqt_shares_port(0, bytes_per_cycle(egress_mbps), overhead_of[0]);
  bqt_shares_port(1, bytes_per_cycle(mac_mbps[1]), overhead_of[1]);
  for (int p = 0; p < 12; p++) begin
    int site;
    if (ingress_link[p] == 0) continue;
    site = service_site[lossless_queue[p] / 8];
    bqt_shares_site(site, site_port[site], 0.0, -1.0, lossless_quantum[p]);
    bqt_shares_queue(lossless_queue[p], FULL_QUANTUM, real'(LOSSLESS_LEN), bytes_per_cycle(ingress_link[p]));
  end
  foreach (lossy_queues[i]) bqt_shares_queue(lossy_queues[i], FULL_QUANTUM, lossy_mean, -1.0);
  bqt_shares_solve();

  for (int p = 0; p < 12; p++) begin
    real offered;
    real served;
    real backlog;
    if (ingress_link[p] == 0) continue;
    offered = bytes_per_cycle(ingress_link[p]);
    served  = bqt_shares_rate(SHARES_QUEUE, lossless_queue[p]);
    backlog = (offered - served) * real'(duration) / real'(LOSSLESS_LEN + WIRE_GAP) * real'(frame_cells);
    $display("[%0d] lossless %s: ingress port %0d fluid share %5.2f of %5.2f Gb/s, %0d cells of backlog in %0d cycles",
             cycle, phase, p, gbps_of(served, 1), gbps_of(offered, 1), int'(backlog), duration);
    if (backlog < real'(2 * PAIR_XOFF)) begin
      tb_error($sformatf("lossless %s: ingress port %0d builds only %0d cells by the fluid shares, the incast would not congest",
                         phase, p, int'(backlog)));
    end
  end
endtask

// ==========================================================================
// Phases
// ==========================================================================

task automatic lossless_incast(input int egress_mbps, input longint duration);
  string  phase = $sformatf("incast into %0d Gb/s", egress_mbps / 1000);
  longint lossy_before = lossy_drops();

  mac_mbps[0] = egress_mbps;
  mac_mbps[1] = 1000;
  for (int p = 0; p < 12; p++) link_mbps[p] = ingress_link[p];
  for (int p = 12; p < PORTS; p++) ingress_mbps[p] = ingress_link[p];
  lossless_fluid_check(phase, egress_mbps, duration);

  lossless_feeding = 1;
  lossy_feeding    = 1;
  fork
    lossless_feed();
    lossy_feed(12, 13);
  join_none
  repeat (duration) @(posedge clk);
  lossless_feeding = 0;
  lossy_feeding    = 0;

  // The lossless upstream ports go on as XOFF is released during the drain
  lossless_drain();
  $display("[%0d] lossless %s: %0d lossy drops, %0d lossless", cycle, phase,
           lossy_drops() - lossy_before, bqt_model_stat(STAT_LOSSLESS_DROPS, 0));
  if (lossy_drops() == lossy_before) tb_error($sformatf("lossless %s: lossy classes never overflowed", phase));
  lossless_pairs_check(phase, 1'b1);
  check_idle();
endtask

// Lossy frames fill the shared pool while the ports are disabled, lossless
// frames then land in headroom, and a lossy burst meets the full buffer
task automatic lossless_full_buffer();
  int     used;
  int     limit;
  int     status_before[4];
  int     status_after[4];
  longint lossy_before;
  longint headroom_before;

  disable_port(0);
  disable_port(1);
  for (int p = 0; p < PORTS; p++) begin
    ingress_mbps[p] = 0;
    link_mbps[p]    = 0;
  end

  // Lossy fill through the two queues at alpha 128
  reg_peek(ADM_SHARED_LIM, limit);
  for (int n = 0; n < limit / 24 + 60; n++) begin
    track_send(make_frame(1518), 12 + n % 2, lossy_queues[n%2 == 0 ? 1 : 5], 0, 0);
  end
  wait_ingress_empty();
  repeat (100) @(posedge clk);
  reg_peek(ADM_SHARED_USED, used);
  $display("[%0d] lossless full buffer: shared pool %0d of %0d cells", cycle, used, limit);
  if (used < limit - FRAME_CELLS - 24) tb_error($sformatf("lossless full buffer: only %0d of %0d cells used", used, limit));

  // Lossless frames into headroom
  for (int p = 0; p < 4; p++) begin
    link_mbps[p] = ingress_link[p];
    repeat (400) link_send(p, lossless_queue[p]);
  end
  repeat (3 * xoff_delay + 2000) @(posedge clk);
  for (int p = 0; p < 4; p++) begin
    reg_peek(ADM_PAIR + 16 * pair_of(p) + 'hC, status_before[p]);
    if (status_before[p][30:16] == 0 || !status_before[p][31]) begin
      tb_error($sformatf("lossless full buffer: ingress port %0d pair status %08h, expected headroom in use and XOFF",
                         p, status_before[p]));
    end
    if (pfc_xoff[p][LOSSLESS_PRIO] !== 1'b1) begin
      tb_error($sformatf("lossless full buffer: pfc_xoff of ingress port %0d not asserted", p));
    end
  end
  reg_peek(ADM_HEAD_USED, used);
  headroom_before = used;
  $display("[%0d] lossless full buffer: %0d headroom cells in use", cycle, used);

  // Lossy burst
  lossy_before = lossy_drops();
  for (int n = 0; n < 200; n++) begin
    track_send(make_frame(0, LOSSY_LONGEST), 14 + n % 2, lossy_queues[n%lossy_queues.size()], 0, n % 3);
  end
  while (upstream[14].size() != 0 || upstream[15].size() != 0 || current != null) @(posedge clk);
  repeat (200) @(posedge clk);
  reg_peek(ADM_HEAD_USED, used);
  for (int p = 0; p < 4; p++) begin
    reg_peek(ADM_PAIR + 16 * pair_of(p) + 'hC, status_after[p]);
    if (status_after[p][30:16] != status_before[p][30:16]) begin
      tb_error($sformatf("lossless full buffer: ingress port %0d headroom count moved from %0d to %0d during the lossy burst",
                         p, status_before[p][30:16], status_after[p][30:16]));
    end
  end
  $display("[%0d] lossless full buffer: lossy burst of 200 frames, %0d dropped, headroom %0d cells before and %0d after",
           cycle, lossy_drops() - lossy_before, headroom_before, used);
  if (lossy_drops() - lossy_before != 200) begin
    tb_error($sformatf("lossless full buffer: %0d of 200 lossy frames dropped with the buffer full",
                       lossy_drops() - lossy_before));
  end
  if (used != headroom_before) tb_error("lossless full buffer: HEADROOM_USED changed during the lossy burst");

  // Everything leaves once the ports are enabled
  enable_port(0, 25000);
  enable_port(1, 1000);
  lossless_drain();
  lossless_pairs_check("full buffer", 1'b0);
  for (int p = 0; p < 4; p++) begin
    if (pfc_xoff[p][LOSSLESS_PRIO] !== 1'b0) begin
      tb_error($sformatf("lossless full buffer: pfc_xoff of ingress port %0d still asserted", p));
    end
  end
endtask

task automatic test_lossless();
  longint duration = 60_000;
  int     delay_ns = 4000;
  int     reserved = 0;
  int     shared;

  void'($value$plusargs("LOSSLESS_CYCLES=%d", duration));
  void'($value$plusargs("XOFF_DELAY_NS=%d", delay_ns));
  topology_defaults();
  track_on = 1;

  // Upstream response T
  xoff_delay = int'(real'(delay_ns) * CYCLES_PER_US / 1000.0);
  if (xoff_delay >= XOFF_DEPTH) $fatal(1, "XOFF delay of %0d cycles is beyond the upstream model", xoff_delay);
  link_on = 1;

  // Class 0 on priority 3, one pair per ingress port
  reg_write(ADM_LOSSLESS, 'h8 | LOSSLESS_PRIO);
  for (int p = 0; p < PORTS; p++) begin
    bit lossless = ingress_link[p] != 0 && p < 12;
    lossless_headroom[p] = lossless ? headroom_reserve(ingress_link[p], xoff_delay, FRAME_CELLS) : 0;
    lossless_queue[p]    = 8 * (4 * p) + 2;
    reserved += lossless_headroom[p] + FRAME_CELLS;
    reg_write(ADM_PAIR + 16 * pair_of(p) + 'h0, PAIR_XOFF);
    reg_write(ADM_PAIR + 16 * pair_of(p) + 'h4, PAIR_XON);
    reg_write(ADM_PAIR + 16 * pair_of(p) + 'h8, lossless_headroom[p]);
  end
  shared = TOTAL_CELLS - reserved - 2048;
  reg_write(ADM_SHARED_LIM, shared);
  $display("lossless: T %0d ns (%0d cycles), R %0d / %0d / %0d cells at 25 / 10 / 1 Gb/s, SHARED_LIMIT %0d",
           delay_ns, xoff_delay, lossless_headroom[0], lossless_headroom[2], lossless_headroom[4], shared);

  // Small quantum for the sites of the 1 Gb/s upstream ports. With equal
  // quanta their DWRR share of the egress port is above their link rate in
  // the 25 and 10 Gb/s phases, and their pairs would never reach XOFF.
  for (int p = 0; p < 12; p++) begin
    if (ingress_link[p] == 0) continue;
    lossless_quantum[p] = ingress_link[p] <= 1000 ? SLOW_QUANTUM : FULL_QUANTUM;
    reg_write(SCH_SITE_QUANT + 4 * service_site[lossless_queue[p] / 8], lossless_quantum[p]);
  end

  // Lossy queues on the congested port and on a 1 Gb/s port. Alpha 1/32
  // makes most of them overflow their threshold at once, and two at alpha
  // 128 go on to fill the shared pool.
  for (int i = 0; i < 8; i++) begin
    int queue = i < 4 ? 8 * (40 + i) + 3 : 8 * (64 + i) + 3;
    lossy_queues.push_back(queue);
    reg_write(ADM_QCFG + 4 * queue, 1 | ((i == 1 || i == 5 ? 15 : 3) << 1));
  end

  enable_port(0, 25000);
  enable_port(1, 1000);
  lossless_incast(25000, duration);
  lossless_incast(10000, duration);
  lossless_incast(1000, duration);
  lossless_full_buffer();

  link_on = 0;
  for (int p = 0; p < PORTS; p++) ingress_mbps[p] = 0;
  drain_and_check();
  if (bqt_model_stat(STAT_LOSSLESS_DROPS, 0) != 0) tb_error("lossless frames were dropped");
endtask
