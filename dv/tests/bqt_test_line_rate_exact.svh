// ============================================================================
// bqt_test_line_rate_exact.svh
// Port mixes offered exactly or above their line rates
// ============================================================================

// ==========================================================================
// Settings
// ==========================================================================

localparam int  EXACT_BACKLOG     = 48;
localparam int  EXACT_SERVICES    = 4;
localparam int  EXACT_LIMIT       = 64;
localparam int  EXACT_RETURN_MOST = 4;
localparam real EXACT_TOLERANCE   = 0.005;
localparam int  EXACT_FAST        = 25000;
localparam int  EXACT_MEDIUM      = 10000;
localparam int  EXACT_SLOW        = 1000;

// Backlog growth allowed over the window. The frames that all 16 ports offer
// in one cycle are 32 beats on the one ingress, which can hold a 25 Gb/s
// port's frame back by about three of its frame times. The four-port mix
// keeps the same limit.
localparam int  EXACT_GROWTH      = 4;

// A frame counts as held back once it has waited longer than the block needs
// with its port idle. That is the 120 cycles from SOP to first beat of section
// 5.3 of the specification, a round of the port pick over 16 ports (32
// cycles), one decision of the port (four slots), two cells at one read per
// port every four cycles and the latest credit return.
localparam int  EXACT_WAIT_BOUND  = 120 + 2 * 16 + 8 + 2 * 4 + EXACT_RETURN_MOST;

// ==========================================================================
// State
// ==========================================================================

// Frame length, port mix and offer above line rate in percent
int     exact_length = 65;
string  exact_mix    = "mix16";
int     exact_over   = 0;

int     exact_mbps[PORTS];
int     exact_queue[PORTS][EXACT_SERVICES];
int     exact_next[PORTS];
longint exact_budget[PORTS];
longint exact_offered[PORTS];
longint exact_wire_base[PORTS];
bit     exact_pacing;
bit     exact_window;
longint exact_idle[PORTS];

// Last-beat cycles of the frames each watched queue holds, oldest first
longint exact_arrival[int][$];
int     exact_queue_of[int];
bit     exact_in_open;
int     exact_in_qid;
bit     exact_out_open[PORTS];

// ==========================================================================
// Frames held in the block
// ==========================================================================

// Runs from the test's start only, so that the processes of the other tests
// keep their random seeds
task automatic exact_watch();
  forever begin
    @(posedge clk);
    if (rst_n && s_axis_tvalid && s_axis_tready) begin
      if (!exact_in_open) exact_in_qid = int'(s_axis_tuser[13:0]);
      exact_in_open = !s_axis_tlast;
      if (s_axis_tlast && exact_arrival.exists(exact_in_qid)) exact_arrival[exact_in_qid].push_back(cycle);
    end
    if (rst_n && m_axis_tvalid === 1'b1 && m_axis_tready && int'(m_axis_tdest) < PORTS) begin
      automatic int port = int'(m_axis_tdest);
      automatic int tag  = beat_tag(m_axis_tdata);
      if (!exact_out_open[port] && exact_queue_of.exists(tag)) begin
        automatic int queue = exact_queue_of[tag];
        if (exact_arrival[queue].size() != 0) void'(exact_arrival[queue].pop_front());
        exact_queue_of.delete(tag);
      end
      exact_out_open[port] = m_axis_tlast !== 1'b1;
    end
  end
endtask

function automatic longint exact_oldest(input int port);
  longint oldest = -1;
  for (int i = 0; i < EXACT_SERVICES; i++) begin
    int queue = exact_queue[port][i];
    if (exact_arrival[queue].size() == 0) continue;
    if (oldest < 0 || exact_arrival[queue][0] < oldest) oldest = exact_arrival[queue][0];
  end
  return oldest;
endfunction

// Sampled after the MAC model has moved, so an empty FIFO is an idle line
task automatic exact_sample();
  forever begin
    @(negedge clk);
    if (!exact_window) continue;
    for (int p = 0; p < PORTS; p++) begin
      longint oldest;
      if (exact_mbps[p] == 0 || mac_fifo[p].size() != 0) continue;
      oldest = exact_oldest(p);
      if (oldest >= 0 && cycle - oldest >= longint'(EXACT_WAIT_BOUND)) exact_idle[p]++;
    end
  end
endtask

// ==========================================================================
// Stimulus and measures
// ==========================================================================

task automatic exact_offer(input int port);
  int       queue = exact_queue[port][exact_next[port]];
  bqt_frame f     = make_frame(exact_length);
  exact_next[port]      = (exact_next[port] + 1) % EXACT_SERVICES;
  exact_queue_of[f.tag] = queue;
  exact_offered[port]++;
  track_send(f, $urandom_range(PORTS - 1), queue, 0, 0);
endtask

// Each port's budget gains its rate every cycle and pays a frame's wire
// bytes, which is the MAC model's own arithmetic. Both sides are scaled by
// 100 so that an offer above line rate stays in whole numbers.
task automatic exact_pace();
  longint cost = 100 * longint'(exact_length + WIRE_GAP) * longint'(BYTE_UNITS);
  while (exact_pacing) begin
    @(posedge clk);
    for (int p = 0; p < PORTS; p++) begin
      if (exact_mbps[p] == 0) continue;
      exact_budget[p] += longint'(exact_mbps[p]) * longint'(100 + exact_over);
      if (exact_budget[p] >= cost) begin
        exact_budget[p] -= cost;
        exact_offer(p);
      end
    end
  end
endtask

// Bytes on the line, with the part of the leading beat already sent
function automatic real exact_line_bytes(input int port);
  real bytes = real'(wire_bytes[port]);
  if (mac_fifo[port].size() != 0) bytes += real'(mac_budget[port]) / real'(BYTE_UNITS);
  return bytes;
endfunction

function automatic longint exact_backlog(input int port);
  return exact_offered[port] - (wire_frames[port] - exact_wire_base[port]);
endfunction

function automatic string exact_list(input int ports[$]);
  string text = "";
  foreach (ports[i]) text = {text, i == 0 ? "" : ", ", $sformatf("%0d", ports[i])};
  return text;
endfunction

function automatic string exact_name(input int index, input int fast_ports[$], input int medium_ports[$]);
  string text = $sformatf("placement %0d (25 Gb/s on %s", index, exact_list(fast_ports));
  if (medium_ports.size() != 0) text = {text, ", 10 Gb/s on ", exact_list(medium_ports)};
  return {text, ")"};
endfunction

// Distinct ports at random, in order
function automatic void exact_draw(output int ports[$], input int count);
  int all[$];
  for (int p = 0; p < PORTS; p++) all.push_back(p);
  all.shuffle();
  ports = all[0:count-1];
  ports.sort();
endfunction

// ==========================================================================
// One placement
// ==========================================================================

task automatic exact_placement(input int index, input int fast_ports[$], input int medium_ports[$],
                               input int window, input int warmup);
  string  name = exact_name(index, fast_ports, medium_ports);
  real    start_bytes[PORTS];
  longint start_frames[PORTS];
  longint start_offered[PORTS];
  longint start_backlog[PORTS];
  longint end_backlog[PORTS];
  longint offer_end;
  real    total_gbps = 0;
  int     failed = error_count;
  int     active[$];

  // Reset and sweep, then only the ports change from their reset values
  if (index > 0) begin
    core_reset();
    wait_core_ready();
  end
  track_clear();
  exact_queue_of.delete();
  exact_arrival.delete();
  exact_in_open = 0;

  // Every port's offer starts in the same cycle, so that all 16 ports offer
  // a frame together every 245 cycles. With phases drawn at random the fault
  // shows on fewer draws. In the four-port mix the other ports stay disabled.
  for (int p = 0; p < PORTS; p++) begin
    exact_mbps[p]     = exact_mix == "quad" ? 0 : EXACT_SLOW;
    exact_next[p]     = 0;
    exact_offered[p]  = 0;
    exact_idle[p]     = 0;
    exact_out_open[p] = 0;
    exact_budget[p]   = 0;
  end
  foreach (fast_ports[i]) exact_mbps[fast_ports[i]] = EXACT_FAST;
  foreach (medium_ports[i]) exact_mbps[medium_ports[i]] = EXACT_MEDIUM;
  for (int p = 0; p < PORTS; p++) if (exact_mbps[p] != 0) active.push_back(p);
  for (int p = 0; p < PORTS; p++) begin
    exact_wire_base[p] = wire_frames[p];
    if (exact_mbps[p] == 0) continue;
    credit_delay_most[p] = EXACT_RETURN_MOST;
    enable_port(p, exact_mbps[p], EXACT_LIMIT);
  end

  // Four services of the port's own 64, one DWRR queue each
  for (int p = 0; p < PORTS; p++) begin
    int services[$];
    if (exact_mbps[p] == 0) continue;
    for (int v = 64 * p; v < 64 * p + 64; v++) services.push_back(v);
    services.shuffle();
    for (int i = 0; i < EXACT_SERVICES; i++) begin
      exact_queue[p][i] = 8 * services[i] + $urandom_range(2, 7);
      exact_arrival[exact_queue[p][i]] = {};
    end
  end

  // Backlog, then the paced offer from the moment it has gone in. In the
  // four-port mix each port's frames go in as one burst, port after port.
  // Interleaved over the ports, the backlog leaves four ports in phases at
  // which they carry their line rates.
  if (exact_mix == "quad") begin
    foreach (active[i]) begin
      for (int n = 0; n < EXACT_BACKLOG; n++) exact_offer(active[i]);
    end
  end else begin
    for (int n = 0; n < EXACT_BACKLOG; n++) begin
      foreach (active[i]) exact_offer(active[i]);
    end
  end
  while (upstream_frames() != 0) @(posedge clk);
  offer_end    = cycle;
  exact_pacing = 1;
  fork
    exact_pace();
  join_none
  repeat (warmup) @(posedge clk);

  // Window
  @(negedge clk);
  for (int p = 0; p < PORTS; p++) begin
    start_bytes[p]   = exact_line_bytes(p);
    start_frames[p]  = wire_frames[p];
    start_offered[p] = exact_offered[p];
    start_backlog[p] = exact_backlog(p);
  end
  exact_window = 1;
  repeat (window) @(negedge clk);
  exact_window = 0;
  $display("[%0d] line_rate_exact %s: backlog offered by %0d, window %0d to %0d", cycle, name,
           offer_end, cycle - window, cycle);

  foreach (active[i]) begin
    int     p        = active[i];
    real    line     = real'(window) * bytes_per_cycle(exact_mbps[p]);
    real    bytes    = exact_line_bytes(p) - start_bytes[p];
    real    error    = 100.0 * (bytes / line - 1.0);
    longint frames   = wire_frames[p] - start_frames[p];
    longint offered  = exact_offered[p] - start_offered[p];
    real    expected = line * real'(100 + exact_over) / 100.0 / real'(exact_length + WIRE_GAP);
    end_backlog[p] = exact_backlog(p);
    total_gbps    += gbps_of(bytes, window);
    $display("[%0d] line_rate_exact %s: port %2d at %2d Gb/s, %5d frames, %7.3f Gb/s (%.2f%%), %4d idle cycles with frames waiting, backlog %3d to %3d frames, %5d offered",
             cycle, name, p, exact_mbps[p] / 1000, frames, gbps_of(bytes, window), error, exact_idle[p],
             start_backlog[p], end_backlog[p], offered);

    // The offer itself must match the line rate to within a frame
    if (real'(offered) < expected - 1.0 || real'(offered) > expected + 1.0) begin
      tb_error($sformatf("line_rate_exact %s: port %0d offered %0d frames, expected %.1f", name, p,
                         offered, expected));
    end
    if (error < -100.0 * EXACT_TOLERANCE || error > 100.0 * EXACT_TOLERANCE) begin
      tb_error($sformatf("line_rate_exact %s: port %0d sent %.3f Gb/s against %.3f (%.2f%%)", name, p,
                         gbps_of(bytes, window), real'(exact_mbps[p]) / 1000.0, error));
    end
    if (real'(exact_idle[p]) > EXACT_TOLERANCE * real'(window)) begin
      tb_error($sformatf("line_rate_exact %s: port %0d idle for %0d cycles with a frame held over %0d cycles",
                         name, p, exact_idle[p], EXACT_WAIT_BOUND));
    end
    // An offer above line rate grows every backlog
    if (exact_over == 0 && end_backlog[p] > start_backlog[p] + EXACT_GROWTH) begin
      tb_error($sformatf("line_rate_exact %s: port %0d backlog grew from %0d to %0d frames", name, p,
                         start_backlog[p], end_backlog[p]));
    end
  end
  $display("[%0d] line_rate_exact %s: %.3f Gb/s in all", cycle, name, total_gbps);

  // Every frame leaves once, and the model has checked its bytes and order
  exact_pacing = 0;
  @(posedge clk);
  fast_drain();
  if (track_left != track_sent) begin
    tb_error($sformatf("line_rate_exact %s: %0d of %0d frames left", name, track_left, track_sent));
  end
  if (drops_total() != 0) tb_error($sformatf("line_rate_exact %s: %0d frames dropped", name, drops_total()));
  check_idle();
  $display("[%0d] line_rate_exact %s: %0d frames sent and left, %s", cycle, name, track_sent,
           error_count == failed ? "passed" : "failed");
endtask

// ==========================================================================
// Test
// ==========================================================================

// Four ports of 25 Gb/s: ports 1, 2, 10 and 15 (6, 9, 14 and 15 when offered
// above line rate), then four adjacent ports, then 0, 2, 4 and 6, then any
// four. Placements 4 to 6 are 0, 1, 6, 7, then 6, 8, 10, 15, then 0, 6, 8, 10.
function automatic void exact_quad_ports(input int index, output int fast_ports[$]);
  int listed[7][4] = '{
      '{1, 2, 10, 15}, '{0, 0, 0, 0}, '{0, 2, 4, 6}, '{0, 0, 0, 0},
      '{0, 1, 6, 7}, '{6, 8, 10, 15}, '{0, 6, 8, 10}};
  int first;
  if (exact_over != 0) listed[0] = '{6, 9, 14, 15};
  fast_ports = {};
  if (index inside {0, 2, 4, 5, 6}) begin
    for (int i = 0; i < 4; i++) fast_ports.push_back(listed[index][i]);
  end else if (index == 1) begin
    first = $urandom_range(PORTS - 4);
    for (int i = 0; i < 4; i++) fast_ports.push_back(first + i);
  end else begin
    exact_draw(fast_ports, 4);
  end
endfunction

// Two 25 Gb/s and four 10 Gb/s ports: ports 8 and 9 first, then an adjacent
// pair, a pair at least seven ports apart, and any pairs
function automatic void exact_mix16_ports(input int index, output int fast_ports[$],
                                          output int medium_ports[$]);
  int rest[$];
  int first;
  fast_ports   = {};
  medium_ports = {};
  case (index)
    0: begin
      fast_ports   = '{8, 9};
      medium_ports = '{1, 2, 5, 7};
    end
    1: begin
      first = $urandom_range(PORTS - 2);
      fast_ports = '{first, first + 1};
    end
    2: begin
      first = $urandom_range(PORTS - 8);
      fast_ports = '{first, $urandom_range(first + 7, PORTS - 1)};
    end
    default: begin
      first = $urandom_range(PORTS - 1);
      fast_ports = '{first, (first + $urandom_range(1, PORTS - 1)) % PORTS};
    end
  endcase
  if (index > 0) begin
    for (int p = 0; p < PORTS; p++) if (!(p inside {fast_ports})) rest.push_back(p);
    rest.shuffle();
    for (int i = 0; i < 4; i++) medium_ports.push_back(rest[i]);
    medium_ports.sort();
  end
  fast_ports.sort();
endfunction

task automatic test_line_rate_exact();
  int window     = 24_000;
  int warmup     = 4_000;
  int placements = 4;

  void'($value$plusargs("EXACT_WINDOW=%d", window));
  void'($value$plusargs("EXACT_WARMUP=%d", warmup));
  void'($value$plusargs("EXACT_PLACEMENTS=%d", placements));
  void'($value$plusargs("EXACT_LENGTH=%d", exact_length));
  void'($value$plusargs("EXACT_MIX=%s", exact_mix));
  void'($value$plusargs("EXACT_OVER=%d", exact_over));
  if (!(exact_mix inside {"mix16", "quad"})) begin
    tb_error($sformatf("line_rate_exact: unknown port mix %s", exact_mix));
    return;
  end
  if (exact_over < 0) begin
    tb_error($sformatf("line_rate_exact: offer of %0d%% above line rate", exact_over));
    return;
  end
  $display("line_rate_exact: %s, %0d-byte frames offered %0d%% above line rate, %0d placements, window %0d cycles after %0d of warm-up",
           exact_mix, exact_length, exact_over, placements, window, warmup);

  topology_defaults();
  track_on = 1;
  fork
    exact_watch();
    exact_sample();
  join_none
  for (int n = 0; n < placements; n++) begin
    int fast_ports[$];
    int medium_ports[$];
    if (exact_mix == "quad") exact_quad_ports(n, fast_ports);
    else exact_mix16_ports(n, fast_ports, medium_ports);
    exact_placement(n, fast_ports, medium_ports, window, warmup);
  end

  sample_touched_queues(32);
  drain_and_check();
endtask
