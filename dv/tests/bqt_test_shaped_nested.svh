// ============================================================================
// bqt_test_shaped_nested.svh
// Shaped sites over shaped services beside unshaped sites
// ============================================================================

localparam int NESTED_STEP    = 1_800;
localparam int NESTED_QCFG    = 1 | (3 << 1);
localparam int NESTED_QUANTUM = 9216;

string  nested_lengths = "imix";

// Offered queues
int     nested_queue[$];
int     nested_mbps[$];
longint nested_budget[$];
int     nested_length[$];
bit     nested_offering;

// Frames sent and not yet started, by tag
int     nested_sent_queue[int];
int     nested_sent_length[int];
bit     nested_counting;
int     nested_unknown;

// Bytes at each frame's first egress beat, sampled every NESTED_STEP cycles
bit     nested_open[PORTS];
longint nested_bytes[NODES];
bit     nested_sampling;
longint nested_next_sample;
longint nested_sample_cycle[$];
longint nested_samples[int][$];
int     nested_tracked[$];
int     nested_upstream_most;

// Shaped nodes, and whether the node's own rate binds
int     nested_shaped[$];
bit     nested_binds[int];

// ==========================================================================
// Frames and offer
// ==========================================================================

// IMIX draws 64, 594 and 1,518 bytes at 7:4:1
function automatic int nested_draw();
  int draw;
  if (nested_lengths == "uniform") return $urandom_range(64, MAX_FRAME);
  draw = $urandom_range(11);
  if (draw < 7) return 64;
  if (draw < 11) return 594;
  return MAX_FRAME;
endfunction

function automatic real nested_mean();
  if (nested_lengths == "uniform") return real'(64 + MAX_FRAME) / 2.0;
  return real'(7 * 64 + 4 * 594 + MAX_FRAME) / 12.0;
endfunction

// Most lengths are missing from the frame library, so a maximum frame is cut
// to length and stamp rewrites its FCS. The block never reads the IP header,
// whose total length is then stale.
function automatic bqt_frame nested_frame(input int length);
  int       index = frame_library.pick(KIND_UDP, MAX_FRAME);
  int       beats = (length + 63) / 64;
  int       rest  = length % 64;
  bqt_frame f;
  if (index < 0) $fatal(1, "no UDP frame of %0d bytes in the frame library", MAX_FRAME);
  f = frame_library.make(index);
  f.beat_data = new[beats](f.beat_data);
  if (rest != 0) f.beat_data[beats-1] &= (512'h1 << (8 * rest)) - 512'h1;
  f.length = length;
  f.stamp(next_tag++);
  return f;
endfunction

// Every queue is offered its port's line rate, gap included
task automatic nested_offer();
  while (nested_offering) begin
    foreach (nested_queue[i]) begin
      nested_budget[i] += longint'(nested_mbps[i]);
      if (nested_budget[i] >= 0) begin
        bqt_frame f = nested_frame(nested_length[i]);
        nested_sent_queue[f.tag]  = nested_queue[i];
        nested_sent_length[f.tag] = f.length;
        track_send(f, $urandom_range(PORTS - 1), nested_queue[i], 0, 0);
        nested_budget[i] -= longint'(nested_length[i] + WIRE_GAP) * longint'(BYTE_UNITS);
        nested_length[i] = nested_draw();
      end
    end
    @(posedge clk);
  end
endtask

// ==========================================================================
// Egress count
// ==========================================================================

always @(posedge clk) begin
  if (nested_counting && rst_n && m_axis_tvalid === 1'b1 && m_axis_tready && int'(m_axis_tdest) < PORTS) begin
    automatic int port = int'(m_axis_tdest);
    if (!nested_open[port] && m_axis_tuser[1] !== 1'b1) begin
      automatic int tag = beat_tag(m_axis_tdata);
      if (nested_sent_queue.exists(tag)) begin
        automatic int service = nested_sent_queue[tag] / 8;
        automatic int bytes   = nested_sent_length[tag] + overhead_of[port];
        nested_bytes[port]                               += bytes;
        nested_bytes[SERVICE_NODE + service]              += bytes;
        nested_bytes[SITE_NODE + service_site[service]] += bytes;
        nested_sent_queue.delete(tag);
        nested_sent_length.delete(tag);
      end else begin
        nested_unknown++;
        if (nested_unknown <= 5) begin
          tb_error($sformatf("shaped_nested: port %0d started frame %0d, which was not sent or already started",
                             port, tag));
        end
      end
    end
    nested_open[port] = m_axis_tlast !== 1'b1;
  end
  if (nested_sampling && cycle >= nested_next_sample) begin
    nested_sample_cycle.push_back(cycle);
    foreach (nested_tracked[i]) nested_samples[nested_tracked[i]].push_back(nested_bytes[nested_tracked[i]]);
    if (upstream_frames() > nested_upstream_most) nested_upstream_most = upstream_frames();
    nested_next_sample += NESTED_STEP;
  end
end

// ==========================================================================
// Set-up
// ==========================================================================

task automatic nested_site(input int site, input int first, input int last, input real peak_gbps);
  site_services(site, first, last);
  site_quantum(site, NESTED_QUANTUM);
  if (peak_gbps > 0) begin
    shape_set(SITE_NODE + site, 1'b0, peak_gbps, MAX_FRAME + overhead_of[site_port[site]]);
    nested_shaped.push_back(SITE_NODE + site);
  end
endtask

task automatic nested_service(input int service, input real peak_gbps);
  int queue = 8 * service + 2;
  service_quantum(service, NESTED_QUANTUM);
  queue_quantum(queue, NESTED_QUANTUM);
  reg_write(ADM_QCFG + 4 * queue, NESTED_QCFG);
  if (peak_gbps > 0) begin
    shape_set(SERVICE_NODE + service, 1'b0, peak_gbps, MAX_FRAME + overhead_of[port_of_queue(queue)]);
    nested_shaped.push_back(SERVICE_NODE + service);
  end
  shape_lengths[queue] = int'(nested_mean() + 0.5);
  nested_queue.push_back(queue);
  nested_mbps.push_back(mac_mbps[port_of_queue(queue)]);
  nested_length.push_back(nested_draw());
  nested_budget.push_back(-longint'($urandom_range(MAX_FRAME + WIRE_GAP)) * longint'(BYTE_UNITS));
endtask

// ==========================================================================
// Checks
// ==========================================================================

// The shaped nodes must sit at their peak in the fluid computation exactly
// where their own rate is meant to bind, or the set-up is wrong
task automatic nested_fluid();
  shape_solve();
  foreach (nested_shaped[i]) begin
    int  node  = nested_shaped[i];
    real peak  = register_rate(shape_pir[node]);
    real fluid = node < SERVICE_NODE ? bqt_shares_rate(SHARES_SITE, node - SITE_NODE) :
                 bqt_shares_rate(SHARES_SERVICE, node - SERVICE_NODE);
    $display("[%0d] shaped_nested: %s peak %.3f Gb/s, fluid %.3f%s", cycle, node_name(node), to_gbps(peak),
             to_gbps(fluid), nested_binds[node] ? ", binds" : ", held by its site");
    if ((fluid >= 0.999 * peak) != nested_binds[node]) begin
      tb_error($sformatf("shaped_nested setup: %s has fluid %.3f Gb/s against its peak %.3f", node_name(node),
                         to_gbps(fluid), to_gbps(peak)));
    end
  end
endtask

// A node's frame can be held behind its port's descriptor FIFOs twice. While
// fewer than K = 3 descriptors and L = 5 cells wait, a decision can add one
// maximum frame M, and the port is then not ready until that frame starts,
// that is after the frame in progress (up to M) and at most two frames of four
// cells ahead of it. Once the node is picked, its descriptor waits behind the
// frame just started (up to M). The node sends r times that wait later than
// the bound counts, in either direction across a window edge.
function automatic real nested_fifo_wait(input int node, input int port);
  real largest = real'(MAX_FRAME + overhead_of[port]);
  real ahead   = 2.0 * largest + real'(4 * 64 + 2 * overhead_of[port]);
  return register_rate(shape_pir[node]) * ahead / bytes_per_cycle(mac_mbps[port]);
endfunction

function automatic int nested_port_of(input int node);
  if (node < SERVICE_NODE) return site_port[node - SITE_NODE];
  return site_port[service_site[node - SERVICE_NODE]];
endfunction

// Every 100 us window of one shaped node, and its rate over the span. A node
// held below its peak by its site is checked for overshoot only.
task automatic nested_windows(input int node);
  int  port      = nested_port_of(node);
  int  stride    = WINDOW_CYCLES / NESTED_STEP;
  int  last      = nested_sample_cycle.size() - 1;
  real rate      = register_rate(shape_pir[node]);
  real largest   = real'(MAX_FRAME + overhead_of[port]);
  real fifo      = nested_fifo_wait(node, port);
  int  windows   = 0;
  int  misses    = 0;
  int  beyond    = 0;
  real shortest  = 0;
  real over      = 0;
  real allowance = 0;
  real required  = 0;
  real span_rate;
  real span_error;
  real span_limit;

  for (int k = 0; k + stride <= last; k++) begin
    longint cycles   = nested_sample_cycle[k+stride] - nested_sample_cycle[k];
    real    expected = rate * real'(cycles);
    real    seen     = real'(nested_samples[node][k+stride] - nested_samples[node][k]);
    real    error    = seen - expected;
    real    miss;
    required  = 0.01 * expected > largest ? 0.01 * expected : largest;
    allowance = required + fifo;
    windows++;
    if (error < shortest) shortest = error;
    if (error > over) over = error;
    miss = nested_binds[node] ? (error < 0 ? -error : error) : error;
    if (miss > required) beyond++;
    if (miss > allowance) begin
      misses++;
      if (misses <= 5) begin
        tb_error($sformatf("shaped_nested: %s sent %0.0f bytes in the window from cycle %0d, expected %0.0f, allowed %0.0f",
                           node_name(node), seen, nested_sample_cycle[k], expected, allowance));
      end
    end
  end
  if (windows == 0) tb_error($sformatf("shaped_nested: no complete window for %s", node_name(node)));

  span_rate  = real'(nested_samples[node][last] - nested_samples[node][0]) /
               real'(nested_sample_cycle[last] - nested_sample_cycle[0]);
  span_error = (span_rate - rate) / rate;

  // The span is held to 1% or one maximum frame, as a window is
  span_limit = largest / (rate * real'(nested_sample_cycle[last] - nested_sample_cycle[0]));
  if (span_limit < 0.01) span_limit = 0.01;
  $display("[%0d] shaped_nested: %s at %.3f Gb/s%s: span %.3f Gb/s (%s%.2f%% of %.2f%% allowed), %0d windows, worst %0.0f B short and %0.0f B over, allowed %0.0f (%0.0f plus %0.0f of FIFO wait), %0d misses, %0d beyond %0.0f",
           cycle, node_name(node), to_gbps(rate), nested_binds[node] ? "" : " (overshoot only)",
           to_gbps(span_rate), span_error < 0 ? "-" : "+", 100.0 * (span_error < 0 ? -span_error : span_error),
           100.0 * span_limit, windows, -shortest, over, allowance, required, fifo, misses, beyond, required);
  if (nested_binds[node] && (span_error > span_limit || span_error < -span_limit)) begin
    tb_error($sformatf("shaped_nested: %s at %.3f Gb/s over the span, peak %.3f", node_name(node),
                       to_gbps(span_rate), to_gbps(rate)));
  end
  if (!nested_binds[node] && span_error > span_limit) begin
    tb_error($sformatf("shaped_nested: %s at %.3f Gb/s over the span, above its peak %.3f", node_name(node),
                       to_gbps(span_rate), to_gbps(rate)));
  end
endtask

// ==========================================================================
// Test
// ==========================================================================

task automatic test_shaped_nested();
  int     span   = 144_000;
  int     settle = 15_000;
  int     ports[$] = {1, 2};
  int     sites[$];
  longint wire_start[PORTS];
  longint t_begin;

  void'($value$plusargs("NESTED_SPAN=%d", span));
  void'($value$plusargs("NESTED_SETTLE=%d", settle));
  void'($value$plusargs("NESTED_LENGTHS=%s", nested_lengths));
  if (nested_lengths != "imix" && nested_lengths != "uniform") begin
    tb_error($sformatf("shaped_nested: unknown lengths %s", nested_lengths));
    return;
  end
  $display("shaped_nested: %s lengths, span %0d cycles from %0d after the offer starts", nested_lengths, span,
           settle);
  max_cycles = max_cycles > span + settle + 400_000 ? max_cycles : span + settle + 400_000;
  topology_defaults();
  shape_defaults();
  feed_reset();
  for (int p = 0; p < PORTS; p++) begin
    reg_write(ADM_PORT_MAX + 4 * p, MAX_FRAME);
    reg_write(SHP_OVERHEAD + 4 * p, overhead_of[p]);
  end
  enable_port(1, 25000);
  enable_port(2, 10000);
  foreach (ports[i]) credit_delay_most[ports[i]] = 4;

  // Port 2: site 32 and its one service at 3.0 Gb/s, two unshaped sites
  port_sites(2, 32, 34);
  nested_site(32, 128, 128, 3.0);
  nested_service(128, 3.0);
  nested_site(33, 132, 133, 0.0);
  nested_service(132, 0.0);
  nested_service(133, 0.0);
  nested_site(34, 136, 136, 0.0);
  nested_service(136, 0.0);

  // Port 1: site 16 at 2.0 Gb/s over two services at 1.5, site 17 and its
  // one service at 5.0, two unshaped sites
  port_sites(1, 16, 19);
  nested_site(16, 64, 65, 2.0);
  nested_service(64, 1.5);
  nested_service(65, 1.5);
  nested_site(17, 68, 68, 5.0);
  nested_service(68, 5.0);
  nested_site(18, 72, 72, 0.0);
  nested_service(72, 0.0);
  nested_site(19, 76, 76, 0.0);
  nested_service(76, 0.0);

  // Services 64 and 65 get 1.0 Gb/s each from their site's DWRR
  foreach (nested_shaped[i]) begin
    int node = nested_shaped[i];
    nested_binds[node] = node != SERVICE_NODE + 64 && node != SERVICE_NODE + 65;
  end
  sites = {16, 17, 18, 19, 32, 33, 34};
  nested_tracked = nested_shaped;
  foreach (ports[i]) nested_tracked.push_back(ports[i]);
  foreach (sites[i]) if (shape_pir[SITE_NODE + sites[i]] == 64'hFFFF_FFFF) nested_tracked.push_back(SITE_NODE + sites[i]);

  // Offer
  track_on        = 1;
  nested_counting = 1;
  nested_offering = 1;
  fork
    nested_offer();
  join_none
  repeat (settle) @(posedge clk);

  // Span
  foreach (ports[i]) wire_start[ports[i]] = wire_bytes[ports[i]];
  t_begin            = cycle;
  nested_next_sample = cycle;
  nested_sampling    = 1;
  while (nested_sample_cycle.size() <= span / NESTED_STEP) @(posedge clk);
  nested_sampling = 0;

  // Ports at line rate
  foreach (ports[i]) begin
    int  p     = ports[i];
    real ratio = real'(wire_bytes[p] - wire_start[p]) / (real'(cycle - t_begin) * bytes_per_cycle(mac_mbps[p]));
    $display("[%0d] shaped_nested: port %0d at %.3f%% of %0d Mb/s on the wire", cycle, p, 100.0 * ratio, mac_mbps[p]);
    if (ratio < 0.995) tb_error($sformatf("shaped_nested: port %0d at %.3f%% of its line rate", p, 100.0 * ratio));
  end

  // Unshaped sites, for the record
  begin
    int last = nested_sample_cycle.size() - 1;
    foreach (nested_tracked[i]) begin
      int node = nested_tracked[i];
      if (node < SITE_NODE || shape_pir[node] != 64'hFFFF_FFFF) continue;
      $display("[%0d] shaped_nested: %s unshaped, %.3f Gb/s, not checked", cycle, node_name(node),
               to_gbps(real'(nested_samples[node][last] - nested_samples[node][0]) /
                       real'(nested_sample_cycle[last] - nested_sample_cycle[0])));
    end
  end
  $display("[%0d] shaped_nested: %0d frames dropped so far, at most %0d frames waiting upstream", cycle,
           drops_total(), nested_upstream_most);

  nested_fluid();
  foreach (nested_shaped[i]) nested_windows(nested_shaped[i]);

  nested_offering = 0;
  @(posedge clk);
  fast_drain();
  nested_counting = 0;
  drain_and_check();
endtask
