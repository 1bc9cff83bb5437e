// ============================================================================
// bqt_test_line_rate.svh
// Backlogged ports at their configured rates
// ============================================================================

// ==========================================================================
// Sizes and egress tracking state
// ==========================================================================

localparam int SITES          = CFG.sites;
localparam int SERVICES       = CFG.services;
localparam int QUEUES         = CFG.services * 8;
localparam int NODES          = PORTS + SITES + SERVICES;
localparam int SITE_NODE      = PORTS;
localparam int SERVICE_NODE   = PORTS + SITES;
localparam int FAST_MBPS      = 46000;
localparam real CYCLES_PER_US = 360.0;
localparam int FEED_ALTERNATE = -1;

typedef string text_list_t[$];

bit        track_on;
bit        track_unique;
bit        track_data;
int        track_queue[int];
int        track_cells[int];
int        track_port[int];
int        track_length[int];
bqt_frame  track_frame[int];
int        track_gone_port[int];
int        track_last_tag[int];
longint    track_sent;
longint    track_left;

int        service_site[SERVICES];
int        site_port[SITES];
int        prio_of_index[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
int        overhead_of[PORTS];

longint    node_bytes[NODES];
longint    queue_bytes[QUEUES];
int        queue_left[QUEUES];
int        queue_fed[QUEUES];
longint    prio_bytes[PORTS][NUM_PRIOS];
longint    express_bytes[PORTS];
longint    port_bytes_out[PORTS];

bit        open_frame[PORTS];
int        open_queue[PORTS];
int        open_tag[PORTS];
int        open_beats[PORTS];
int        open_prio[PORTS];

bit        sop_watch;
int        sop_watch_port;
longint    sop_cycle_log[$];
int        sop_prio_log[$];

// Service bound: the port's scheduled bytes at each service's last start,
// and whether the service has stayed backlogged since
localparam int BOUND_WAITING = 2;

bit        bound_on;
longint    bound_limit[SERVICES];
longint    bound_mark[SERVICES];
bit        bound_valid[SERVICES];
longint    bound_worst[SERVICES];
int        bound_checked;
int        bound_misses;
int        bound_held[QUEUES];
longint    port_started[PORTS];
bit        ingress_open;
int        ingress_qid;

// ==========================================================================
// Feeder state
// ==========================================================================

bit        feeding;
int        feed_depth[int];
int        feed_length[int];
int        feed_size;
int        feed_longest = 9216;
int        feed_refill[$];
int        feed_port_queues[PORTS][$];
int        feed_port_next[PORTS];
int        feed_target[PORTS];
longint    feed_outstanding[PORTS];

int        sized_frames[int][$];
int        short_frames[int][$];

// ==========================================================================
// Topology mirror and frame choice
// ==========================================================================

function automatic void topology_defaults();
  for (int v = 0; v < SERVICES; v++) service_site[v] = v / (SERVICES / SITES);
  for (int s = 0; s < SITES; s++) site_port[s] = s / (SITES / PORTS);
  for (int p = 0; p < PORTS; p++) overhead_of[p] = 20;
endfunction

function automatic int port_of_queue(int queue);
  if (queue >= EXPRESS_BASE) return queue - EXPRESS_BASE;
  return site_port[service_site[queue/8]];
endfunction

function automatic text_list_t split_list(string text);
  text_list_t items;
  int         start = 0;
  for (int i = 0; i <= text.len(); i++) begin
    if (i == text.len() || text[i] == ",") begin
      if (i > start) items.push_back(text.substr(start, i - 1));
      start = i + 1;
    end
  end
  return items;
endfunction

// Library indices of UDP frames by exact length, and by longest length
function automatic void index_library();
  for (int i = 0; i < frame_library.size(); i++) begin
    if (frame_library.kind[i] == KIND_UDP) sized_frames[frame_library.length[i]].push_back(i);
  end
endfunction

// Mean length of the UDP frames that make_frame draws from
function automatic real library_mean(input int length, input int longest = 9216);
  real total = 0;
  int  count = 0;
  if (length > 0) return real'(length);
  if (sized_frames.size() == 0) index_library();
  foreach (sized_frames[size]) begin
    if (size <= longest) begin
      total += real'(size * sized_frames[size].size());
      count += sized_frames[size].size();
    end
  end
  return total / real'(count);
endfunction

function automatic bqt_frame make_frame(input int length, input int longest = 9216);
  int       index;
  bqt_frame f;
  if (sized_frames.size() == 0) index_library();
  if (length > 0) begin
    if (!sized_frames.exists(length)) $fatal(1, "no UDP frame of %0d bytes in the library", length);
    index = sized_frames[length][$urandom_range(sized_frames[length].size() - 1)];
  end else begin
    if (!short_frames.exists(longest)) begin
      foreach (sized_frames[size]) begin
        if (size <= longest) begin
          for (int i = 0; i < sized_frames[size].size(); i++) begin
            short_frames[longest].push_back(sized_frames[size][i]);
          end
        end
      end
    end
    index = short_frames[longest][$urandom_range(short_frames[longest].size() - 1)];
  end
  f = frame_library.make(index);
  f.stamp(next_tag++);
  return f;
endfunction

// ==========================================================================
// Sending and egress tracking
// ==========================================================================

task automatic track_send(input bqt_frame f, input int in_port, input int queue, input int prio = 0,
                          input int color = 0);
  track_queue[f.tag] = queue;
  track_cells[f.tag] = f.beats();
  track_port[f.tag]  = port_of_queue(queue);
  track_length[f.tag] = f.length;
  if (track_data) track_frame[f.tag] = f;
  track_sent++;
  send(f, in_port, queue, prio, color);
endtask

task automatic track_clear();
  track_queue.delete();
  track_cells.delete();
  track_port.delete();
  track_length.delete();
  track_frame.delete();
  track_gone_port.delete();
  track_last_tag.delete();
  track_sent = 0;
  track_left = 0;
  for (int p = 0; p < PORTS; p++) open_frame[p] = 0;
endtask

task automatic track_sop(input int port);
  int tag = int'(m_axis_tdata[8*TAG_BYTE+:32]);
  int queue;
  open_tag[port]   = tag;
  open_beats[port] = 0;
  queue            = track_queue.exists(tag) ? track_queue[tag] : -1;
  open_queue[port] = queue;
  if (queue < 0 && track_unique && track_gone_port.exists(tag)) begin
    tb_error($sformatf("port %0d: frame with tag %0d left a second time", port, tag));
  end
  if (queue >= 0 && queue < QUEUES) open_prio[port] = prio_of_index[queue%8];
  else open_prio[port] = -1;
  // Under a topology change a frame may leave on the port of either topology
  if (queue >= 0 && track_port[tag] != port && (!track_unique || port_of_queue(queue) != port)) begin
    tb_error($sformatf("frame %0d of queue %0d left on port %0d, expected %0d", tag, queue, port,
                       track_port[tag]));
  end
  if (sop_watch && port == sop_watch_port) begin
    sop_cycle_log.push_back(cycle);
    sop_prio_log.push_back(open_prio[port]);
  end
  if (queue >= 0 && queue < QUEUES) bound_start(port, queue, track_length[tag]);
endtask

// A queue holds a frame while more of its frames are admitted and not yet
// started than the port can hold as waiting descriptors. That count only
// grows between two starts of the queue, so one test at a start covers the
// whole gap up to the next one.
function automatic bit bound_backlogged(input int queue);
  return bound_held[queue] > BOUND_WAITING;
endfunction

task automatic bound_start(input int port, input int queue, input int length);
  int     service = queue / 8;
  longint gap     = port_started[port] - bound_mark[service];
  bound_held[queue]--;
  if (bound_on && bound_limit[service] > 0) begin
    if (bound_valid[service]) begin
      bound_checked++;
      if (gap > bound_worst[service]) bound_worst[service] = gap;
      if (gap > bound_limit[service]) begin
        bound_misses++;
        if (bound_misses <= 5) begin
          tb_error($sformatf("service %0d of port %0d waited %0d bytes of its port's traffic, bound %0d",
                             service, port, gap, bound_limit[service]));
        end
      end
    end
    bound_mark[service]  = port_started[port] + longint'(length);
    bound_valid[service] = bound_backlogged(queue);
  end
  port_started[port] += longint'(length);
endtask

always @(posedge clk) begin
  if (rst_n && s_axis_tvalid && s_axis_tready) begin
    if (!ingress_open) ingress_qid = int'(s_axis_tuser[13:0]);
    ingress_open = !s_axis_tlast;
    if (s_axis_tlast && ingress_qid < QUEUES) bound_held[ingress_qid]++;
  end
end

task automatic track_beat(input int port, input int bytes);
  int queue = open_queue[port];
  port_bytes_out[port] += bytes;
  if (queue < 0) return;
  node_bytes[port] += bytes;
  if (queue >= EXPRESS_BASE) begin
    express_bytes[port] += bytes;
    return;
  end
  begin
    int service = queue / 8;
    int site    = service_site[service];
    queue_bytes[queue]                += bytes;
    node_bytes[SERVICE_NODE+service]  += bytes;
    prio_bytes[port][open_prio[port]] += bytes;
    if (site >= 0) node_bytes[SITE_NODE+site] += bytes;
  end
  if (track_data && track_frame.exists(open_tag[port])) begin
    bqt_frame        f    = track_frame[open_tag[port]];
    int              beat = open_beats[port];
    longint unsigned keep = f.keep_of(beat);
    bit [511:0]      want = f.data_of(beat);
    for (int i = 0; i < 64; i++) begin
      if (keep[i] && m_axis_tdata[8*i+:8] !== want[8*i+:8]) begin
        tb_error($sformatf("frame %0d of queue %0d beat %0d byte %0d differs", open_tag[port], queue,
                           beat, i));
        break;
      end
    end
  end
endtask

task automatic track_eop(input int port);
  int queue = open_queue[port];
  int tag   = open_tag[port];
  if (queue < 0) return;
  if (open_beats[port] != track_cells[tag]) begin
    tb_error($sformatf("frame %0d of queue %0d left with %0d beats, sent with %0d", tag, queue,
                       open_beats[port], track_cells[tag]));
  end
  if (queue < QUEUES) queue_left[queue]++;
  feed_outstanding[track_port[tag]] -= track_cells[tag];
  if (feeding && feed_depth.exists(queue)) feed_refill.push_back(queue);
  // Frames of one queue enter through one upstream port, so tags rise in
  // queue order
  if (track_unique && queue < QUEUES) begin
    if (track_last_tag.exists(queue) && track_last_tag[queue] > tag) begin
      tb_error($sformatf("queue %0d: frame %0d left after frame %0d", queue, tag,
                         track_last_tag[queue]));
    end
    track_last_tag[queue] = tag;
  end
  if (track_unique) track_gone_port[tag] = port;
  track_queue.delete(tag);
  track_cells.delete(tag);
  track_port.delete(tag);
  if (track_data) track_frame.delete(tag);
  track_left++;
endtask

always @(posedge clk) begin
  if (track_on && rst_n && m_axis_tvalid === 1'b1 && m_axis_tready && int'(m_axis_tdest) < PORTS) begin
    automatic int port  = int'(m_axis_tdest);
    automatic bit last  = m_axis_tlast === 1'b1;
    automatic int bytes = keep_bytes(m_axis_tkeep) + (last ? overhead_of[port] : 0);
    if (!open_frame[port]) track_sop(port);
    track_beat(port, bytes);
    open_beats[port]++;
    if (last) track_eop(port);
    open_frame[port] = !last;
  end
end

// ==========================================================================
// Feeder
// ==========================================================================

task automatic feed_one(input int queue);
  int       length = feed_length.exists(queue) ? feed_length[queue] : feed_size;
  bqt_frame f;
  if (length == FEED_ALTERNATE) length = 64 + (queue_fed[queue < QUEUES ? queue : 0] + queue / 8) % 2;
  f = make_frame(length, feed_longest);
  feed_outstanding[port_of_queue(queue)] += f.beats();
  if (queue < QUEUES) queue_fed[queue]++;
  track_send(f, queue % PORTS, queue, 0, 0);
endtask

task automatic run_feeder();
  foreach (feed_depth[queue]) begin
    repeat (feed_depth[queue]) feed_one(queue);
  end
  while (feeding) begin
    while (feed_refill.size() != 0) feed_one(feed_refill.pop_front());
    for (int p = 0; p < PORTS; p++) begin
      while (feed_target[p] > 0 && feed_outstanding[p] < longint'(feed_target[p]) &&
             feed_port_queues[p].size() != 0) begin
        feed_one(feed_port_queues[p][feed_port_next[p]]);
        feed_port_next[p] = (feed_port_next[p] + 1) % feed_port_queues[p].size();
      end
    end
    @(posedge clk);
  end
endtask

task automatic feed_start();
  track_on = 1;
  feeding  = 1;
  fork
    run_feeder();
  join_none
endtask

task automatic feed_stop();
  feeding = 0;
  @(posedge clk);
  feed_refill.delete();
endtask

task automatic feed_reset();
  feed_depth.delete();
  feed_length.delete();
  feed_refill.delete();
  for (int p = 0; p < PORTS; p++) begin
    feed_port_queues[p].delete();
    feed_port_next[p]   = 0;
    feed_target[p]      = 0;
    feed_outstanding[p] = 0;
  end
endtask

// Every enabled MAC drains at the most one port can carry, so the buffer
// empties in a few thousand cycles whatever the configured rates were
task automatic fast_drain();
  int saved[PORTS];
  for (int p = 0; p < PORTS; p++) begin
    saved[p] = mac_mbps[p];
    if (port_enabled[p]) mac_mbps[p] = FAST_MBPS;
  end
  wait_drain();
  for (int p = 0; p < PORTS; p++) mac_mbps[p] = saved[p];
endtask

// Keeps the per-queue statistics sweep at the end of a test to a sample
task automatic sample_touched_queues(input int keep);
  int queues[$];
  foreach (touched_queue[q]) queues.push_back(q);
  queues.shuffle();
  touched_queue.delete();
  for (int i = 0; i < keep && i < queues.size(); i++) touched_queue[queues[i]] = 1;
endtask

function automatic longint drops_total();
  longint total = 0;
  for (int r = 1; r <= 10; r++) total += bqt_model_stat(STAT_DROP_REASON, r);
  return total;
endfunction

function automatic real gbps_of(input real bytes, input longint cycles);
  return bytes * 8.0 * CYCLES_PER_US / 1000.0 / real'(cycles);
endfunction

function automatic real bytes_per_cycle(input int mbps);
  return real'(mbps) / real'(BYTE_UNITS);
endfunction

// ==========================================================================
// Line rate
// ==========================================================================

int line_mbps[PORTS];

task automatic line_rate_ports(input string mix);
  for (int p = 0; p < PORTS; p++) line_mbps[p] = 0;
  if (mix == "quad") begin
    for (int p = 0; p < 4; p++) line_mbps[p] = 25000;
  end else if (mix == "mix16") begin
    for (int p = 0; p < PORTS; p++) line_mbps[p] = p < 2 ? 25000 : (p < 6 ? 10000 : 1000);
  end else begin
    tb_error($sformatf("unknown port mix %s", mix));
  end

  // Four ports share all 256 sites in quad, so 1,024 services stay active
  for (int p = 0; p < PORTS; p++) begin
    int first;
    int last;
    if (mix == "quad") begin
      first = p < 4 ? 64 * p : 1;
      last  = p < 4 ? 64 * p + 63 : 0;
    end else begin
      first = 16 * p;
      last  = 16 * p + 15;
    end
    reg_write(SCH_PORT_SITES + 4 * p, first | (last << 8));
    for (int s = first; s <= last; s++) site_port[s] = p;
  end

  for (int p = 0; p < PORTS; p++) begin
    if (line_mbps[p] != 0) enable_port(p, line_mbps[p]);
    else if (port_enabled[p]) disable_port(p);
  end
endtask

// Quanta of every site and service, written only when they change
int line_quantum = 9216;
int line_quantum_forced;
int line_depth_forced = -1;

task automatic line_rate_quanta(input int quantum);
  if (quantum == line_quantum) return;
  for (int s = 0; s < SITES; s++) reg_write(SCH_SITE_QUANT + 4 * s, quantum);
  for (int v = 0; v < SERVICES; v++) reg_write(SCH_SVC_QUANT + 4 * v, quantum);
  line_quantum = quantum;
endtask

// One frame through each queue and a drain. Every deficit starts at 9,216
// after reset, and a node's deficit falls to at most its quantum only when
// the node empties, so this comes after the quanta are written.
task automatic prime_queues(input int queues[$]);
  foreach (queues[i]) track_send(make_frame(64), queues[i] % PORTS, queues[i], 0, 0);
  fast_drain();
  for (int p = 0; p < PORTS; p++) feed_outstanding[p] = 0;
endtask

task automatic line_rate_prime();
  int queues[$];
  for (int p = 0; p < PORTS; p++) begin
    foreach (feed_port_queues[p][i]) queues.push_back(feed_port_queues[p][i]);
  end
  prime_queues(queues);
endtask

function automatic int largest_frame(input int length);
  int largest = 0;
  if (length == FEED_ALTERNATE) return 65;
  if (length > 0) return length;
  if (sized_frames.size() == 0) index_library();
  foreach (sized_frames[size]) if (size <= feed_longest && size > largest) largest = size;
  return largest;
endfunction

// Backlog of every service at small sizes, for the service bound
function automatic int bound_depth(input int length);
  if (length == 64) return BOUND_WAITING + 3;
  if (length == FEED_ALTERNATE || length == 65) return BOUND_WAITING + 2;
  return 0;
endfunction

task automatic line_rate_point(input string mix, input int length, input longint window,
                               input int settle);
  string  name = $sformatf("%s %s", mix, length == 0 ? "mixed" :
                           length == FEED_ALTERNATE ? "64/65 B" : $sformatf("%0d B", length));
  real    mean = length == FEED_ALTERNATE ? 64.5 : library_mean(length);
  int     cells = int'($ceil(mean / 64.0));
  int     largest = largest_frame(length);
  int     depth = line_depth_forced >= 0 ? line_depth_forced : bound_depth(length);
  longint bound_most = 0;
  longint bound_least = 0;
  longint bound_seen = 0;
  int     bound_open = 0;
  int     total_target = 0;
  longint start_bytes[PORTS];
  longint start_frames[PORTS];
  longint start_out[PORTS];
  int     start_left[int];
  int     start_fed[int];
  longint start_drops;
  real    total_pps = 0;
  real    expected_pps = 0;
  int     served[PORTS];
  int     checked_ports = 0;
  int     served_total = 0;
  int     active_total = 0;
  int     shown = 0;
  int     vmiss;
  int     active = 0;

  line_rate_ports(mix);
  feed_reset();
  feed_size = length;
  track_on  = 1;
  for (int q = 0; q < QUEUES; q++) begin
    if (bound_held[q] != 0) tb_error($sformatf("line_rate: queue %0d counted %0d frames at rest", q, bound_held[q]));
    bound_held[q] = 0;
  end

  // One queue in every service of every active port
  for (int v = 0; v < SERVICES; v++) begin
    int queue = 8 * v + 2 + v % 6;
    int port  = port_of_queue(queue);
    if (line_mbps[port] == 0) continue;
    feed_port_queues[port].push_back(queue);
    active++;
  end

  // Three frames a service, or 4,000 cycles of the port's traffic if that is
  // more, scaled down together to leave the shared pool a margin
  for (int p = 0; p < PORTS; p++) begin
    int  services = feed_port_queues[p].size();
    real frames   = 4000.0 * bytes_per_cycle(line_mbps[p]) / (mean + real'(WIRE_GAP));
    if (line_mbps[p] == 0) continue;
    feed_target[p] = 3 * services * cells;
    if (int'(frames) * cells > feed_target[p]) feed_target[p] = int'(frames) * cells;
    total_target += feed_target[p];
    feed_port_queues[p].shuffle();
  end
  for (int p = 0; p < PORTS; p++) begin
    if (total_target > 9000) feed_target[p] = int'(real'(feed_target[p]) * 9000.0 / real'(total_target));
  end

  // Quanta at the largest frame, deficits settled, and at small sizes every
  // service kept backlogged in place of the per-port targets
  line_rate_quanta(line_quantum_forced > 0 ? line_quantum_forced : largest);
  line_rate_prime();
  if (depth > 0) begin
    for (int p = 0; p < PORTS; p++) begin
      feed_target[p] = 0;
      foreach (feed_port_queues[p][i]) feed_depth[feed_port_queues[p][i]] = depth;
    end
  end

  feed_start();
  repeat (settle) @(posedge clk);

  // Service bound from the model, marked from the window's start
  bound_checked = 0;
  bound_misses  = 0;
  for (int v = 0; v < SERVICES; v++) begin
    int queue = 8 * v + 2 + v % 6;
    int port  = port_of_queue(queue);
    bound_limit[v] = 0;
    bound_worst[v] = 0;
    if (depth == 0 || line_mbps[port] == 0) continue;
    bound_limit[v] = bqt_model_service_bound(v, largest);
    bound_mark[v]  = port_started[port];
    bound_valid[v] = bound_backlogged(queue);
  end
  bound_on = depth > 0;

  // Window
  for (int p = 0; p < PORTS; p++) begin
    start_bytes[p]  = wire_bytes[p];
    start_frames[p] = wire_frames[p];
    start_out[p]    = port_bytes_out[p];
  end
  for (int p = 0; p < PORTS; p++) begin
    for (int i = 0; i < feed_port_queues[p].size(); i++) begin
      start_left[feed_port_queues[p][i]] = queue_left[feed_port_queues[p][i]];
      start_fed[feed_port_queues[p][i]]  = queue_fed[feed_port_queues[p][i]];
    end
  end
  start_drops = drops_total();
  repeat (window) @(posedge clk);
  bound_on = 0;

  // A service still waiting at the end counts as an open gap
  if (depth > 0) begin
    int dry = 0;
    for (int v = 0; v < SERVICES; v++) begin
      int     port = port_of_queue(8 * v + 2 + v % 6);
      longint gap;
      if (bound_limit[v] <= 0) continue;
      gap = port_started[port] - bound_mark[v];
      if (bound_valid[v] && gap > bound_worst[v]) bound_worst[v] = gap;
      if (bound_valid[v] && gap > bound_limit[v]) begin
        bound_open++;
        if (bound_open <= 5) begin
          tb_error($sformatf("line_rate %s: service %0d of port %0d sent nothing while its port sent %0d bytes, bound %0d",
                             name, v, port, gap, bound_limit[v]));
        end
      end
      if (bound_least == 0 || bound_limit[v] < bound_least) bound_least = bound_limit[v];
      if (bound_limit[v] > bound_most) bound_most = bound_limit[v];
      if (bound_worst[v] > bound_seen) bound_seen = bound_worst[v];
    end
    for (int v = 0; v < SERVICES; v++) if (bound_limit[v] > 0 && bound_held[8 * v + 2 + v % 6] == 0) dry++;
    $display("[%0d] line_rate %s: service bound %0d to %0d bytes, %0d gaps checked, longest %0d bytes, %0d beyond the bound, %0d open beyond it, %0d frames upstream, %0d services without a frame",
             cycle, name, bound_least, bound_most, bound_checked, bound_seen, bound_misses, bound_open,
             upstream_frames(), dry);
    if (bound_checked == 0) tb_error($sformatf("line_rate %s: no service gap could be checked", name));
  end

  for (int p = 0; p < PORTS; p++) begin
    real bytes;
    real expected;
    real ratio;
    real pps;
    if (line_mbps[p] == 0) continue;
    bytes    = real'(wire_bytes[p] - start_bytes[p]);
    expected = real'(window) * bytes_per_cycle(line_mbps[p]);
    ratio    = bytes / expected;
    pps      = real'(wire_frames[p] - start_frames[p]) * CYCLES_PER_US * 1.0e6 / real'(window);

    // The MAC model moves whole beats, so a window must resolve 0.5% with room
    if (real'(64 + WIRE_GAP) > 0.0025 * expected) begin
      tb_error($sformatf("line_rate %s: a %0d-cycle window is too short to measure port %0d to 0.5%%",
                         name, window, p));
    end
    total_pps += pps;
    if (length != 0) expected_pps += real'(line_mbps[p]) * 1.0e6 / ((mean + real'(WIRE_GAP)) * 8.0);
    $display("[%0d] line_rate %s: port %2d %7.3f Gb/s of %7.3f (ratio %.5f), egress %7.3f Gb/s, %7.3f Mpps",
             cycle, name, p, gbps_of(bytes, window), real'(line_mbps[p]) / 1000.0, ratio,
             gbps_of(real'(port_bytes_out[p] - start_out[p]), window), pps / 1.0e6);
    if (ratio < 0.995 || ratio > 1.005) begin
      tb_error($sformatf("line_rate %s: port %0d at %.3f%% of its configured rate", name, p,
                         100.0 * ratio));
    end
  end

  // Every service of a port must send in the window where the port carries
  // at least four frames per service in it
  for (int p = 0; p < PORTS; p++) served[p] = 0;
  foreach (start_left[queue]) begin
    int  port     = port_of_queue(queue);
    real expected = real'(window) * bytes_per_cycle(line_mbps[port]) / (mean + real'(WIRE_GAP));
    if (expected < 4.0 * real'(feed_port_queues[port].size())) continue;
    if (queue_left[queue] != start_left[queue]) begin
      served[port]++;
    end else if (shown++ < 12) begin
      $display("[%0d] line_rate %s: queue %0d of port %0d sent nothing, %0d fed in the window, %0d fed and %0d left in all",
               cycle, name, queue, port, queue_fed[queue] - start_fed[queue], queue_fed[queue],
               queue_left[queue]);
    end
  end
  for (int p = 0; p < PORTS; p++) begin
    real expected = real'(window) * bytes_per_cycle(line_mbps[p]) / (mean + real'(WIRE_GAP));
    if (line_mbps[p] == 0 || expected < 4.0 * real'(feed_port_queues[p].size())) continue;
    checked_ports++;
    served_total += served[p];
    active_total += feed_port_queues[p].size();
  end
  reg_peek(SCH_VMISS, vmiss);
  $display("[%0d] line_rate %s: %.3f Mpps in total%s, %0d services active, %0d of %0d served on the %0d ports that carry four frames a service, %0d drops, VMISS %0d",
           cycle, name, total_pps / 1.0e6,
           length != 0 ? $sformatf(" (expected %.3f)", expected_pps / 1.0e6) : "", active,
           served_total, active_total, checked_ports, drops_total() - start_drops, vmiss);
  // The frame count resolves 0.5% only for short frames, and the byte rate
  // above covers the long ones
  if (cells <= 2 && (total_pps < 0.995 * expected_pps || total_pps > 1.005 * expected_pps)) begin
    tb_error($sformatf("line_rate %s: %.3f Mpps, expected %.3f", name, total_pps / 1.0e6,
                       expected_pps / 1.0e6));
  end
  if (served_total != active_total) begin
    tb_error($sformatf("line_rate %s: only %0d of %0d services sent in the window", name,
                       served_total, active_total));
  end
  if (drops_total() != start_drops) begin
    tb_error($sformatf("line_rate %s: %0d frames dropped, the backlog was sized for none", name,
                       drops_total() - start_drops));
  end

  feed_stop();
  fast_drain();
  check_idle();
endtask

task automatic test_line_rate();
  string      sizes_text = "64,65,1518,9216,mixed,alternate";
  string      mixes_text = "quad,mix16";
  longint     window     = 200_000;
  int         settle     = 20_000;
  text_list_t sizes;
  text_list_t mixes;

  void'($value$plusargs("LR_SIZES=%s", sizes_text));
  void'($value$plusargs("LR_MIXES=%s", mixes_text));
  void'($value$plusargs("LR_WINDOW=%d", window));
  void'($value$plusargs("LR_SETTLE=%d", settle));
  void'($value$plusargs("LR_QUANTUM=%d", line_quantum_forced));
  void'($value$plusargs("LR_DEPTH=%d", line_depth_forced));
  sizes = split_list(sizes_text);
  mixes = split_list(mixes_text);
  if (max_cycles < longint'(sizes.size() * mixes.size()) * (window + settle + 120_000) + 200_000) begin
    max_cycles = longint'(sizes.size() * mixes.size()) * (window + settle + 120_000) + 200_000;
  end
  $display("line_rate: sizes %s, mixes %s, window %0d cycles, settle %0d", sizes_text, mixes_text,
           window, settle);

  topology_defaults();
  foreach (mixes[m]) begin
    foreach (sizes[s]) begin
      line_rate_point(mixes[m], sizes[s] == "mixed" ? 0 : sizes[s] == "alternate" ? FEED_ALTERNATE :
                      sizes[s].atoi(), window, settle);
    end
  end

  sample_touched_queues(32);
  drain_and_check();
endtask
