// ============================================================================
// bqt_test_shaped_services.svh
// Peak-shaped services beside unshaped siblings under line-rate offers
// ============================================================================

// ==========================================================================
// Settings
// ==========================================================================

localparam int  SVC_QUANTUM         = 9216;
localparam int  SVC_ALPHA           = 3;
localparam int  SVC_RETURN_MOST     = 4;
localparam int  SVC_WINDOW_STEP     = 1800;
localparam int  SVC_READY_CELLS     = 5;
localparam int  SVC_OFFER_MOST      = 130000;
localparam int  SVC_UPSTREAM_MOST   = 64;
localparam real SVC_LINE_TOLERANCE  = 0.005;
localparam real SVC_SHARE_TOLERANCE = 0.02;

// Ports of several busy sites
localparam int  SVC_BUSY_LIMIT      = 64;
localparam int  SVC_BUSY_SPAN_LEAST = 144_000;
localparam real SVC_BUSY_FRACTION   = 0.89;
localparam real SVC_OFFER_MARGIN    = 1.5;

// ==========================================================================
// State
// ==========================================================================

string  svc_case    = "fixed";
string  svc_lengths = "imix";

int     svc_mbps[PORTS];
int     svc_ports[$];
int     svc_shaped[$];
int     svc_unshaped[$];
int     svc_queue_of[int];
int     svc_sites[$];

// Offer of every queue, paced at its port's line rate or a part of it
int     svc_queue[$];
longint svc_budget[$];
int     svc_length[$];
int     svc_offer_mbps[$];
bit     svc_offering;

bit     svc_measuring;
longint svc_idle[PORTS];

// ==========================================================================
// Frames
// ==========================================================================

// IMIX draws 64, 594 and 1,518 bytes at 7:4:1
function automatic int svc_draw_length();
  int draw;
  if (svc_lengths == "uniform") return $urandom_range(64, MAX_FRAME);
  draw = $urandom_range(11);
  if (draw < 7) return 64;
  if (draw < 11) return 594;
  return MAX_FRAME;
endfunction

function automatic real svc_mean_length();
  if (svc_lengths == "uniform") return real'(64 + MAX_FRAME) / 2.0;
  return real'(7 * 64 + 4 * 594 + MAX_FRAME) / 12.0;
endfunction

// The library has no frame of most lengths, so a maximum frame is cut down
// to the length and its FCS rewritten. Nothing downstream parses the IP
// header, whose length field then no longer matches.
function automatic bqt_frame svc_frame(input int length);
  bqt_frame f;
  int       beats = (length + 63) / 64;
  int       rest  = length % 64;
  if (sized_frames.size() == 0) index_library();
  if (sized_frames.exists(length)) return make_frame(length);
  f           = frame_library.make(sized_frames[MAX_FRAME][$urandom_range(sized_frames[MAX_FRAME].size() - 1)]);
  f.length    = length;
  f.beat_data = new[beats](f.beat_data);
  if (rest != 0) f.beat_data[beats-1] &= (512'h1 << (8 * rest)) - 512'h1;
  f.stamp(next_tag++);
  return f;
endfunction

// Each queue's budget gains its port's rate every cycle and pays a frame's
// wire bytes, as in the MAC model
task automatic svc_offer();
  while (svc_offering) begin
    @(posedge clk);
    foreach (svc_queue[i]) begin
      longint cost = longint'(svc_length[i] + WIRE_GAP) * longint'(BYTE_UNITS);
      svc_budget[i] += longint'(svc_offer_mbps[i]);
      if (svc_budget[i] >= cost) begin
        svc_budget[i] -= cost;
        track_send(svc_frame(svc_length[i]), $urandom_range(PORTS - 1), svc_queue[i], 0, 0);
        svc_length[i] = svc_draw_length();
      end
    end
  end
endtask

// Sampled after the MAC model has moved, so an empty FIFO is an idle line
task automatic svc_watch_idle();
  forever begin
    @(negedge clk);
    if (!svc_measuring) continue;
    foreach (svc_ports[i]) begin
      if (mac_fifo[svc_ports[i]].size() == 0) svc_idle[svc_ports[i]]++;
    end
  end
endtask

// ==========================================================================
// Setup
// ==========================================================================

task automatic svc_port(input int port, input int mbps, input int limit = 32);
  svc_mbps[port]          = mbps;
  credit_delay_most[port] = SVC_RETURN_MOST;
  svc_ports.push_back(port);
  enable_port(port, mbps, limit);
endtask

// One DWRR queue of the service, at alpha 1/32, on the given queue index or
// a drawn one when the index is zero
task automatic svc_service(input int service, input real peak_gbps, input int index = 0);
  int queue = 8 * service + (index != 0 ? index : $urandom_range(2, 7));
  int port  = site_port[service_site[service]];
  service_quantum(service, SVC_QUANTUM);
  queue_quantum(queue, SVC_QUANTUM);
  reg_write(ADM_QCFG + 4 * queue, 1 | (SVC_ALPHA << 1));
  shape_lengths[queue]  = int'(svc_mean_length() + 0.5);
  svc_queue_of[service] = queue;
  svc_queue.push_back(queue);
  svc_budget.push_back(0);
  svc_length.push_back(svc_draw_length());
  svc_offer_mbps.push_back(svc_mbps[port]);
  if (peak_gbps > 0) begin
    shape_set(SERVICE_NODE + service, 1'b0, peak_gbps, MAX_FRAME + overhead_of[port]);
    svc_shaped.push_back(service);
  end else begin
    svc_unshaped.push_back(service);
  end
endtask

task automatic svc_site(input int site, input int services[$], input real peaks[$], input int sites = 1,
                        input int index = 0);
  site_quantum(site, SVC_QUANTUM);
  foreach (services[i]) svc_service(services[i], peaks[i], index);
  $display("[%0d] shaped_services: port %0d at %0d Gb/s, site %0d, equal share %.3f Gb/s", cycle,
           site_port[site], svc_mbps[site_port[site]] / 1000, site,
           real'(svc_mbps[site_port[site]]) / 1000.0 / real'(sites) / real'(services.size()));
  foreach (services[i]) begin
    $display("[%0d] shaped_services:   service %0d queue %0d %s", cycle, services[i],
             svc_queue_of[services[i]], peaks[i] > 0 ? $sformatf("PIR %.3f Gb/s", peaks[i]) : "unshaped");
  end
endtask

// Services of a site in random order, the first shaped ones at a fraction
// of the equal share drawn from 15% to 95%
task automatic svc_random_site(input int port, input int count, input int shaped);
  int  site = 16 * port + $urandom_range(15);
  int  services[$];
  real peaks[$];
  for (int v = 4 * site; v < 4 * site + 4; v++) services.push_back(v);
  services.shuffle();
  services = services[0:count-1];
  for (int i = 0; i < count; i++) begin
    real share = real'(svc_mbps[port]) / 1000.0 / real'(count);
    peaks.push_back(i < shaped ? share * real'($urandom_range(150, 950)) / 1000.0 : 0.0);
  end
  svc_site(site, services, peaks);
endtask

// One or two ports of 10 or 25 Gb/s, each with one site of three or four
// services, one or two of them shaped. Every queue is offered its port's
// line rate, and the offers together must fit through the one ingress.
// A port carries one site only, because while another site of the port
// holds the DWRR pointer a shaped service waits for the whole of that
// site's turn, which section 7.3 of the specification does not allow for.
task automatic svc_random_case();
  int ports[$];
  int mbps[$];
  int count[$];
  int offered;
  do begin
    int all[$];
    for (int p = 0; p < PORTS; p++) all.push_back(p);
    all.shuffle();
    ports   = all[0:$urandom_range(1)];
    offered = 0;
    mbps    = {};
    count   = {};
    foreach (ports[i]) begin
      mbps.push_back($urandom_range(1) ? 25000 : 10000);
      count.push_back($urandom_range(3, 4));
      offered += mbps[i] * count[i];
    end
  end while (offered > SVC_OFFER_MOST);
  foreach (ports[i]) svc_port(ports[i], mbps[i]);
  foreach (ports[i]) svc_random_site(ports[i], count[i], $urandom_range(1, 2));
endtask

// A site of a port with several busy sites. Its first service is shaped at
// the given fraction of its equal share of the site, and the others are
// unshaped.
task automatic svc_busy_site(input int site, input int services[$], input int sites, input real fraction,
                             input int index = 0);
  real share = real'(svc_mbps[site_port[site]]) / 1000.0 / real'(sites) / real'(services.size());
  real peaks[$];
  foreach (services[i]) peaks.push_back(i == 0 ? fraction * share : 0.0);
  svc_site(site, services, peaks, sites, index);
  svc_sites.push_back(site);
endtask

// Offers as a fraction of the line rate, so that all of them fit through
// the one ingress
function automatic real svc_offer_scale(input int total_mbps);
  return total_mbps > SVC_OFFER_MOST ? real'(SVC_OFFER_MOST) / real'(total_mbps) : 1.0;
endfunction

// One or two ports of 10 or 25 Gb/s with two or three busy sites each. The
// shaped site holds one or two unshaped siblings beside its shaped service,
// which runs at 50% to 95% of its equal share, and every other site holds
// two unshaped services. A draw is kept only if each queue's offer is well
// above its equal share.
task automatic svc_busy_random_case();
  int  ports[$];
  int  mbps[$];
  int  sites[$];
  int  siblings[$];
  real fraction[$];
  real scale;
  bit  enough;
  do begin
    int all[$];
    int total = 0;
    for (int p = 0; p < PORTS; p++) all.push_back(p);
    all.shuffle();
    ports    = all[0:$urandom_range(1)];
    mbps     = {};
    sites    = {};
    siblings = {};
    fraction = {};
    foreach (ports[i]) begin
      mbps.push_back($urandom_range(1) ? 25000 : 10000);
      sites.push_back($urandom_range(2, 3));
      siblings.push_back($urandom_range(1, 2));
      fraction.push_back(real'($urandom_range(50, 95)) / 100.0);
      total += mbps[i] * (2 * (sites[i] - 1) + siblings[i] + 1);
    end
    scale  = svc_offer_scale(total);
    enough = 1;
    foreach (ports[i]) begin
      real site    = real'(mbps[i]) / real'(sites[i]);
      real shaped  = fraction[i] * site / real'(siblings[i] + 1);
      real sibling = (site - shaped) / real'(siblings[i]);
      real largest = sibling > site / 2.0 ? sibling : site / 2.0;
      if (scale * real'(mbps[i]) < SVC_OFFER_MARGIN * largest) enough = 0;
    end
  end while (!enough);

  foreach (ports[i]) svc_port(ports[i], mbps[i], SVC_BUSY_LIMIT);
  foreach (ports[i]) begin
    int chosen[$];
    for (int s = 16 * ports[i]; s < 16 * ports[i] + 16; s++) chosen.push_back(s);
    chosen.shuffle();
    chosen = chosen[0:sites[i]-1];
    foreach (chosen[k]) begin
      int services[$];
      for (int v = 4 * chosen[k]; v < 4 * chosen[k] + 4; v++) services.push_back(v);
      services.shuffle();
      services = services[0:(k == 0 ? siblings[i] : 1)];
      svc_busy_site(chosen[k], services, sites[i], k == 0 ? fraction[i] : 0.0);
    end
  end
endtask

// Offers scaled to fit the ingress, each well above the queue's fluid rate
task automatic svc_busy_offers();
  int  total = 0;
  real scale;
  foreach (svc_offer_mbps[i]) total += svc_offer_mbps[i];
  scale = svc_offer_scale(total);
  foreach (svc_offer_mbps[i]) begin
    real fluid = bqt_shares_rate(SHARES_QUEUE, svc_queue[i]);
    svc_offer_mbps[i] = int'(scale * real'(svc_offer_mbps[i]));
    if (bytes_per_cycle(svc_offer_mbps[i]) < SVC_OFFER_MARGIN * fluid) begin
      tb_error($sformatf("shaped_services setup: queue %0d offered %.3f Gb/s against a fluid rate of %.3f",
                         svc_queue[i], real'(svc_offer_mbps[i]) / 1000.0, to_gbps(fluid)));
    end
  end
  $display("[%0d] shaped_services: each queue offered %.1f%% of its port's line rate", cycle, 100.0 * scale);
endtask

task automatic svc_setup();
  case (svc_case)
    "fixed": begin
      svc_port(0, 10000);
      svc_port(14, 25000);
      svc_site(4, {16, 17, 18}, {3.0, 0.0, 0.0});
      svc_site(232, {928, 929, 930, 931}, {2.0, 0.5, 0.0, 0.0});
    end
    "near": begin
      int port = $urandom_range(PORTS - 1);
      int site = 16 * port + $urandom_range(15);
      svc_port(port, 25000);
      svc_site(site, {4 * site, 4 * site + 1, 4 * site + 2}, {7.917, 0.0, 0.0});
    end
    "random": svc_random_case();
    "busy": begin
      svc_port(8, 10000, SVC_BUSY_LIMIT);
      svc_busy_site(133, {533, 534}, 3, 0.0, 2);
      svc_busy_site(138, {553, 554}, 3, 0.0, 2);
      svc_busy_site(143, {573, 574}, 3, SVC_BUSY_FRACTION, 2);
    end
    "busy_fast": begin
      svc_port(13, 25000, SVC_BUSY_LIMIT);
      svc_busy_site(209, {836, 837}, 3, 0.0);
      svc_busy_site(214, {858, 856}, 3, 0.0);
      svc_busy_site(220, {881, 883}, 3, SVC_BUSY_FRACTION);
    end
    "busy_random": svc_busy_random_case();
    default: tb_error($sformatf("shaped_services: unknown case %s", svc_case));
  endcase
endtask

// ==========================================================================
// Checks
// ==========================================================================

// A service whose PIR bucket has refilled waits for its port to be ready
// before it can be picked, and section 7.3 of the specification lets it
// send r times that wait later. The port is ready only once fewer than L
// cells wait (section 6.3), so the frame decided last must start, which
// takes a credit for its first cell read (section 5.3). Ahead of that read
// are the cells of the frame in progress, at most one maximum frame, and the
// fewer than L cells that waited at its decision. Each of those reads takes
// a credit that comes back only as the MAC sends a beat, so the wait is at
// most the line time of that many beats of 64 bytes, each with a frame's
// preamble and gap.
function automatic real svc_wait_bytes(input int port);
  int beats = (MAX_FRAME + 63) / 64 + SVC_READY_CELLS - 1;
  return real'(beats * (64 + overhead_of[port]));
endfunction

// Frame lengths plus OVERHEAD, counted at each frame's first egress beat
task automatic svc_starts(input int service, input longint from, input longint to,
                          output longint at[$], output int bytes[$]);
  at    = {};
  bytes = {};
  foreach (egress_starts[i]) begin
    bqt_frame f;
    if (egress_starts[i].cycle < from || egress_starts[i].cycle >= to) continue;
    f = started_frame(egress_starts[i]);
    if (f == null || f.qid / 8 != service) continue;
    at.push_back(egress_starts[i].cycle);
    bytes.push_back(f.length + overhead_of[egress_starts[i].port]);
  end
endtask

// Every window of WINDOW_CYCLES from one cycle, stepped, against the bytes
// expected, with the worst shortfall and overshoot and the windows beyond
// the allowance and beyond a plain bound
task automatic svc_windows(input string label, input int service, input longint at[$], input int bytes[$],
                           input longint from, input longint to, input int step, input real expected,
                           input real allowed, input real plain_bound, output int windows,
                           output int misses, output int plain, output real short_most,
                           output real over_most);
  int  first = 0;
  int  last  = 0;
  real seen  = 0;
  windows    = 0;
  misses     = 0;
  plain      = 0;
  short_most = 0;
  over_most  = 0;
  for (longint a = from; a + WINDOW_CYCLES <= to; a += step) begin
    real error;
    while (last < at.size() && at[last] < a + WINDOW_CYCLES) seen += real'(bytes[last++]);
    while (first < last && at[first] < a) seen -= real'(bytes[first++]);
    error = seen - expected;
    windows++;
    if (-error > short_most) short_most = -error;
    if (error > over_most) over_most = error;
    if (error > plain_bound || -error > plain_bound) plain++;
    if (error > allowed || -error > allowed) begin
      misses++;
      if (misses <= 5) begin
        tb_error($sformatf("%s: service %0d sent %0.0f bytes in the window from cycle %0d, expected %0.0f, allowed %0.0f either way",
                           label, service, seen, a, expected, allowed));
      end
    end
  end
endtask

// Every 100 us window of the span against the requirement of 1% or one
// maximum frame, whichever is larger, of the peak rate times the window,
// plus r times the wait behind the port's FIFOs. The span as a whole is
// held to the same rule, which is 1% of its bytes once the span is long
// enough for one frame and the wait to fall below that.
task automatic svc_check_shaped(input int service, input longint from, input longint to);
  int     port       = site_port[service_site[service]];
  real    rate       = register_rate(shape_pir[SERVICE_NODE + service]);
  real    frame      = real'(MAX_FRAME + overhead_of[port]);
  real    wait_bytes = rate * svc_wait_bytes(port) / bytes_per_cycle(svc_mbps[port]);
  real    expected   = rate * real'(WINDOW_CYCLES);
  real    allowed    = (0.01 * expected > frame ? 0.01 * expected : frame) + wait_bytes;
  real    short_most;
  real    over_most;
  real    span_bytes = 0;
  real    span_expected;
  real    span_allowed;
  real    span_error;
  int     windows;
  int     misses;
  int     plain;
  longint at[$];
  int     bytes[$];

  svc_starts(service, from, to, at, bytes);
  svc_windows("shaped_services", service, at, bytes, from, to, SVC_WINDOW_STEP, expected, allowed, frame,
              windows, misses, plain, short_most, over_most);
  if (windows == 0) tb_error($sformatf("shaped_services: no complete window for service %0d", service));

  foreach (bytes[i]) span_bytes += real'(bytes[i]);
  span_expected = rate * real'(to - from);
  span_allowed  = (0.01 * span_expected > frame ? 0.01 * span_expected : frame) + wait_bytes;
  span_error    = span_bytes - span_expected;
  $display("[%0d] shaped_services: service %0d of port %0d at %.3f Gb/s, PIR %.3f (%s%.2f%%, allowed %.2f%%), %0d windows, worst %0.0f B short and %0.0f B over against %0.0f allowed (%0.0f plus %0.0f of FIFO wait), %0d beyond it, %0d beyond one frame",
           cycle, service, port, gbps_of(span_bytes, to - from), to_gbps(rate), span_error < 0 ? "-" : "+",
           100.0 * (span_error < 0 ? -span_error : span_error) / span_expected,
           100.0 * span_allowed / span_expected, windows, short_most, over_most, allowed,
           allowed - wait_bytes, wait_bytes, misses, plain);
  if (span_error > span_allowed || -span_error > span_allowed) begin
    tb_error($sformatf("shaped_services: service %0d at %.3f Gb/s over the span, PIR %.3f", service,
                       gbps_of(span_bytes, to - from), to_gbps(rate)));
  end
endtask

// At quanta of 9,216 bytes a 144,000-cycle span holds only about 18 turns
// of a 3.5 Gb/s service, and where the span cuts the turns moves a share by
// several percent. A turn sends at most Q + M - 1 bytes (section 6.6 of the
// specification), so each unshaped sibling and each site is held to 2% of
// its fluid share or one turn and one more frame, whichever is larger,
// scaled to wire bytes. Only a longer span makes the 2% of the requirement
// the limit.
function automatic real svc_share_limit(input int port, input real fluid, input longint cycles);
  real mean  = svc_mean_length();
  real turn  = real'(SVC_QUANTUM + 2 * MAX_FRAME) * (mean + real'(overhead_of[port])) / mean;
  real limit = turn / (fluid * real'(cycles));
  return limit < SVC_SHARE_TOLERANCE ? SVC_SHARE_TOLERANCE : limit;
endfunction

task automatic svc_sent(input int service, input longint from, input longint to, output real sent);
  longint at[$];
  int     bytes[$];
  svc_starts(service, from, to, at, bytes);
  sent = 0;
  foreach (bytes[i]) sent += real'(bytes[i]);
endtask

task automatic svc_check_unshaped(input int service, input longint from, input longint to);
  int  port      = site_port[service_site[service]];
  real fluid     = bqt_shares_rate(SHARES_SERVICE, service);
  real tolerance = svc_share_limit(port, fluid, to - from);
  real sent;
  svc_sent(service, from, to, sent);
  check_share($sformatf("unshaped service %0d of port %0d (limit %.2f%%)", service, port, 100.0 * tolerance),
              sent / real'(to - from), fluid, tolerance, 1'b1);
endtask

// Each site keeps its quantum's share of the port, whatever its shaped
// service leaves to its siblings
task automatic svc_check_site(input int site, input longint from, input longint to);
  int  port      = site_port[site];
  real fluid     = bqt_shares_rate(SHARES_SITE, site);
  real tolerance = svc_share_limit(port, fluid, to - from);
  real total     = 0;
  foreach (svc_queue_of[v]) begin
    real sent;
    if (service_site[v] != site) continue;
    svc_sent(v, from, to, sent);
    total += sent;
  end
  check_share($sformatf("site %0d of port %0d (limit %.2f%%)", site, port, 100.0 * tolerance),
              total / real'(to - from), fluid, tolerance, 1'b1);
endtask

// Span in which one turn and one more frame are within 2% of the least
// fluid share of a busy site or an unshaped service, in whole window steps
task automatic svc_busy_span(inout int span);
  int  ports[$];
  real fluids[$];
  real most = 0;
  foreach (svc_sites[i]) begin
    ports.push_back(site_port[svc_sites[i]]);
    fluids.push_back(bqt_shares_rate(SHARES_SITE, svc_sites[i]));
  end
  foreach (svc_unshaped[i]) begin
    ports.push_back(site_port[service_site[svc_unshaped[i]]]);
    fluids.push_back(bqt_shares_rate(SHARES_SERVICE, svc_unshaped[i]));
  end
  foreach (fluids[i]) begin
    real cycles;
    if (fluids[i] <= 0) begin
      tb_error("shaped_services setup: a busy site or an unshaped service has no fluid share");
      continue;
    end
    cycles = svc_share_limit(ports[i], fluids[i], 1) / SVC_SHARE_TOLERANCE;
    if (cycles > most) most = cycles;
  end
  span = SVC_WINDOW_STEP * int'($ceil(most / real'(SVC_WINDOW_STEP)));
  if (span < SVC_BUSY_SPAN_LEAST) span = SVC_BUSY_SPAN_LEAST;
endtask

// ==========================================================================
// Test
// ==========================================================================

task automatic test_shaped_services();
  int     span   = 144_000;
  int     settle = 15_000;
  bit     busy;
  bit     span_given;
  longint t_begin;
  longint t_end;
  longint wire_start[PORTS];
  longint dropped_start[int];

  void'($value$plusargs("SVC_CASE=%s", svc_case));
  void'($value$plusargs("SVC_LENGTHS=%s", svc_lengths));
  span_given = $value$plusargs("SVC_SPAN=%d", span);
  busy       = svc_case == "busy" || svc_case == "busy_fast" || svc_case == "busy_random";
  void'($value$plusargs("SVC_SETTLE=%d", settle));
  if (svc_lengths != "imix" && svc_lengths != "uniform") begin
    tb_error($sformatf("shaped_services: unknown lengths %s", svc_lengths));
    return;
  end
  if (busy && !span_given) begin
    $display("shaped_services: case %s, %s lengths, span from the least share, from %0d after the offer starts",
             svc_case, svc_lengths, settle);
  end else begin
    $display("shaped_services: case %s, %s lengths, span %0d cycles from %0d after the offer starts", svc_case,
             svc_lengths, span, settle);
  end

  topology_defaults();
  shape_defaults();
  feed_reset();
  for (int p = 0; p < PORTS; p++) begin
    reg_write(ADM_PORT_MAX + 4 * p, MAX_FRAME);
    reg_write(SHP_OVERHEAD + 4 * p, overhead_of[p]);
  end
  svc_setup();

  // Shaped services must sit at their peak rates in the fluid solution
  shape_solve();
  foreach (svc_shaped[i]) begin
    int  node = SERVICE_NODE + svc_shaped[i];
    real fluid = bqt_shares_rate(SHARES_SERVICE, svc_shaped[i]);
    if (fluid < 0.999 * register_rate(shape_pir[node])) begin
      tb_error($sformatf("shaped_services setup: service %0d gets %.3f Gb/s in the fluid model, below its peak %.3f",
                         svc_shaped[i], to_gbps(fluid), to_gbps(register_rate(shape_pir[node]))));
    end
  end

  // Offers and span of several busy sites
  if (busy) begin
    svc_busy_offers();
    if (!span_given) begin
      svc_busy_span(span);
      $display("[%0d] shaped_services: span %0d cycles", cycle, span);
    end
  end
  if (max_cycles < longint'(span + settle) + 300_000) max_cycles = longint'(span + settle) + 300_000;

  // Offer
  egress_logging = 1;
  feed_start();
  svc_offering = 1;
  fork
    svc_offer();
    svc_watch_idle();
  join_none
  repeat (settle) @(posedge clk);

  // Span
  t_begin = cycle;
  foreach (svc_ports[i]) wire_start[svc_ports[i]] = wire_bytes[svc_ports[i]];
  foreach (svc_queue[i]) dropped_start[svc_queue[i]] = bqt_model_stat(STAT_Q_DROPPED, svc_queue[i]);
  svc_measuring = 1;
  repeat (span) @(posedge clk);
  svc_measuring = 0;
  t_end = cycle;

  // Every queue backlogged, the ingress keeping up with the offers
  foreach (svc_queue[i]) begin
    longint dropped = bqt_model_stat(STAT_Q_DROPPED, svc_queue[i]) - dropped_start[svc_queue[i]];
    if (dropped == 0) begin
      tb_error($sformatf("shaped_services: queue %0d dropped nothing, so it may have run dry", svc_queue[i]));
    end
  end
  if (upstream_frames() > SVC_UPSTREAM_MOST) begin
    tb_error($sformatf("shaped_services: %0d frames wait upstream, the ingress fell behind the offers",
                       upstream_frames()));
  end

  // Ports at line rate, frames back to back
  foreach (svc_ports[i]) begin
    int  p     = svc_ports[i];
    real bytes = real'(wire_bytes[p] - wire_start[p]);
    real line  = bytes_per_cycle(svc_mbps[p]) * real'(span);
    $display("[%0d] shaped_services: port %0d at %.3f Gb/s of %.3f, %0d idle cycles", cycle, p,
             gbps_of(bytes, span), real'(svc_mbps[p]) / 1000.0, svc_idle[p]);
    if (bytes < (1.0 - SVC_LINE_TOLERANCE) * line || bytes > (1.0 + SVC_LINE_TOLERANCE) * line) begin
      tb_error($sformatf("shaped_services: port %0d at %.3f Gb/s, line rate %.3f", p, gbps_of(bytes, span),
                         real'(svc_mbps[p]) / 1000.0));
    end
    if (real'(svc_idle[p]) > SVC_LINE_TOLERANCE * real'(span)) begin
      tb_error($sformatf("shaped_services: port %0d idle for %0d cycles with its queues backlogged", p,
                         svc_idle[p]));
    end
  end

  foreach (svc_shaped[i]) svc_check_shaped(svc_shaped[i], t_begin, t_end);
  foreach (svc_unshaped[i]) svc_check_unshaped(svc_unshaped[i], t_begin, t_end);
  foreach (svc_sites[i]) svc_check_site(svc_sites[i], t_begin, t_end);

  // Every admitted frame leaves, checked by the model
  svc_offering = 0;
  feed_stop();
  egress_logging = 0;
  fast_drain();
  drain_and_check();
endtask
