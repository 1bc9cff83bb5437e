// ============================================================================
// bqt_test_shaped_sites.svh
// Peak-shaped sites beside unshaped sibling sites at full quanta
// ============================================================================

// ==========================================================================
// Settings and state
// ==========================================================================

localparam int  SITES_GROUPS    = 2;
localparam int  SITES_MOST      = 4;
localparam int  SITES_STEP      = 1_800;
localparam int  SITES_QUANTUM   = 9_216;
localparam int  SITES_ALPHA     = 3;
localparam int  SITES_OVERHEAD  = 20;
localparam int  SITES_RETURN    = 4;
localparam real SITES_LINE      = 0.005;

// Descriptors and cells that may wait in a ready port, K - 1 and L - 1 of
// the specification
localparam int  SITES_WAITING   = 2;
localparam int  SITES_CELLS     = 4;

int     sites_port[SITES_GROUPS];
int     sites_mbps[SITES_GROUPS];
int     sites_count[SITES_GROUPS];
int     sites_first[SITES_GROUPS];
int     sites_services[SITES_GROUPS][SITES_MOST];
real    sites_peak[SITES_GROUPS][SITES_MOST];

bit     sites_uniform;
bit     sites_offering;
bit     sites_counting;
int     sites_frame_site[int];
int     sites_frame_bytes[int];
bit     sites_open[PORTS];
longint sites_sent[SITES];
longint sites_offered;
longint sites_counted;
longint sites_samples[int][$];
longint sites_wire[SITES_GROUPS][$];
longint sites_start;

// ==========================================================================
// Bytes at frame start
// ==========================================================================

always @(posedge clk) begin
  if (sites_counting && rst_n && m_axis_tvalid === 1'b1 && m_axis_tready && int'(m_axis_tdest) < PORTS) begin
    automatic int port = int'(m_axis_tdest);
    if (!sites_open[port]) begin
      automatic int tag = beat_tag(m_axis_tdata);
      if (sites_frame_site.exists(tag)) begin
        sites_sent[sites_frame_site[tag]] += longint'(sites_frame_bytes[tag]);
        sites_frame_site.delete(tag);
        sites_frame_bytes.delete(tag);
        sites_counted++;
      end
    end
    sites_open[port] = m_axis_tlast !== 1'b1;
  end
end

// ==========================================================================
// Offered load
// ==========================================================================

// The library holds no 594-byte frame, so every length is cut from a
// 1,518-byte frame, and the stamp rewrites the tag and FCS for it
function automatic bqt_frame sites_frame(input int length);
  int       choices[$];
  bqt_frame f;
  if (sized_frames.size() == 0) index_library();
  choices     = sized_frames[MAX_FRAME];
  f           = frame_library.make(choices[$urandom_range(choices.size() - 1)]);
  f.length    = length;
  f.beat_data = new[(length + 63) / 64](f.beat_data);
  f.stamp(next_tag++);
  return f;
endfunction

// IMIX at 64, 594 and 1,518 bytes in 7:4:1, or uniform from 64 to 1,518
function automatic int sites_length();
  int draw;
  if (sites_uniform) return $urandom_range(MAX_FRAME, 64);
  draw = $urandom_range(11);
  return draw < 7 ? 64 : draw < 11 ? 594 : MAX_FRAME;
endfunction

// One queue offered its port's line rate, preamble and gap included
task automatic sites_offer(input int queue, input int site, input int mbps);
  longint budget = -longint'($urandom_range(MAX_FRAME)) * BYTE_UNITS;
  while (sites_offering) begin
    budget += longint'(mbps);
    if (budget >= 0) begin
      int       length = sites_length();
      bqt_frame f      = sites_frame(length);
      sites_frame_site[f.tag]  = site;
      sites_frame_bytes[f.tag] = length + SITES_OVERHEAD;
      sites_offered++;
      send(f, $urandom_range(PORTS - 1), queue, 0, 0);
      budget -= longint'(length + WIRE_GAP) * BYTE_UNITS;
    end
    @(posedge clk);
  end
endtask

// ==========================================================================
// Topology
// ==========================================================================

function automatic real sites_draw_rate(input int group);
  real share = real'(sites_mbps[group]) / 1000.0 / real'(sites_count[group]);
  return real'(int'(share * (0.15 + 0.80 * real'($urandom_range(1000)) / 1000.0) * 1000.0)) / 1000.0;
endfunction

// Group 0 is a 10 Gb/s port of three sites, group 1 a 25 Gb/s port of four.
// A random case draws the ports, the sites, the doubled service and the
// shaped sites, at 15% to 95% of the equal share.
task automatic sites_choose(input bit random_case);
  sites_port     = '{2, 1};
  sites_mbps     = '{10_000, 25_000};
  sites_count    = '{3, 4};
  sites_first    = '{32, 16};
  sites_services = '{'{2, 1, 1, 0}, '{1, 1, 2, 1}};
  sites_peak     = '{'{3.0, 0.0, 0.0, 0.0}, '{2.0, 0.0, 7.2, 0.0}};
  if (!random_case) return;

  sites_port[0] = $urandom_range(PORTS - 1);
  do sites_port[1] = $urandom_range(PORTS - 1); while (sites_port[1] == sites_port[0]);
  for (int g = 0; g < SITES_GROUPS; g++) begin
    int doubled = $urandom_range(sites_count[g]);
    int shaped[$];
    sites_first[g] = 16 * sites_port[g] + $urandom_range(16 - sites_count[g]);
    for (int k = 0; k < SITES_MOST; k++) begin
      sites_services[g][k] = k >= sites_count[g] ? 0 : k == doubled ? 2 : 1;
      sites_peak[g][k]     = 0.0;
      if (k < sites_count[g]) shaped.push_back(k);
    end
    shaped.shuffle();
    for (int i = 0; i < g + 1; i++) sites_peak[g][shaped[i]] = sites_draw_rate(g);
  end
endtask

// The port owns exactly its sites, and each site the next one or two
// services of the sites' own block, with their parents to match
task automatic sites_topology(input int group);
  int port    = sites_port[group];
  int first   = sites_first[group];
  int service = 4 * first;

  credit_delay_most[port] = SITES_RETURN;
  enable_port(port, sites_mbps[group]);
  reg_write(SHP_OVERHEAD + 4 * port, SITES_OVERHEAD);
  overhead_of[port] = SITES_OVERHEAD;
  port_sites(port, first, first + sites_count[group] - 1);

  for (int k = 0; k < sites_count[group]; k++) begin
    int site = first + k;
    int last = service + sites_services[group][k] - 1;
    site_quantum(site, SITES_QUANTUM);
    site_services(site, service, last);
    for (int v = service; v <= last; v++) begin
      service_parent(v, site);
      service_quantum(v, SITES_QUANTUM);
      queue_quantum(8 * v + 2, SITES_QUANTUM);
      reg_write(ADM_QCFG + 4 * (8 * v + 2), 1 | (SITES_ALPHA << 1));
    end
    if (sites_peak[group][k] > 0.0) begin
      shape_set(SITE_NODE + site, 1'b0, sites_peak[group][k], MAX_FRAME + SITES_OVERHEAD);
    end
    service = last + 1;
  end
endtask

// ==========================================================================
// Allowance
// ==========================================================================

// Section 7.3 counts from the node's decisions, and a node that its port's
// descriptor FIFOs keep from being picked sends up to r times that wait
// later. Here bytes count at the first egress beat, so the wait runs from the
// site becoming eligible to its frame's start. A port is picked only while
// fewer than K descriptors holding fewer than L cells wait (section 6.3), so
// ahead of that start there can be the frame in progress, up to K - 1 frames
// of L - 1 cells in all that waited at the port's last pick, and the frame of
// that pick, which may hold L cells or more and keep the port from being
// ready, all sent at line rate.
function automatic real sites_wait(input int mbps);
  int frame = MAX_FRAME + SITES_OVERHEAD;
  return real'(2 * frame + 64 * SITES_CELLS + SITES_OVERHEAD * SITES_WAITING) / bytes_per_cycle(mbps);
endfunction

// The requirement: 1% or one maximum frame, whichever is larger
function automatic real sites_requirement(input real expected);
  return 0.01 * expected > real'(MAX_FRAME + SITES_OVERHEAD) ? 0.01 * expected :
         real'(MAX_FRAME + SITES_OVERHEAD);
endfunction

// ==========================================================================
// Checks
// ==========================================================================

task automatic sites_check_site(input int group, input int k, input int span);
  int     site     = sites_first[group] + k;
  int     node     = SITE_NODE + site;
  int     stride   = WINDOW_CYCLES / SITES_STEP;
  real    rate     = register_rate(shape_pir[node]);
  real    held     = sites_wait(sites_mbps[group]);
  real    expected = rate * real'(WINDOW_CYCLES);
  real    limit    = sites_requirement(expected) + rate * held;
  real    total    = real'(sites_samples[site][$] - sites_samples[site][0]);
  real    whole    = rate * real'(span);
  real    away     = total < whole ? whole - total : total - whole;
  real    bound    = sites_requirement(whole) + rate * held;
  real    short    = 0;
  real    over     = 0;
  int     windows  = 0;
  int     misses   = 0;
  int     bare     = 0;

  for (int w = 0; w + stride < sites_samples[site].size(); w++) begin
    real error = real'(sites_samples[site][w + stride] - sites_samples[site][w]) - expected;
    windows++;
    if (-error > short) short = -error;
    if (error > over) over = error;
    if ((error < 0 ? -error : error) > sites_requirement(expected)) bare++;
    if ((error < 0 ? -error : error) > limit) begin
      misses++;
      if (misses <= 5) begin
        tb_error($sformatf("shaped sites: site %0d of port %0d sent %0.0f bytes in the window from cycle %0d, expected %0.0f (limit %0.0f)",
                           site, sites_port[group], real'(sites_samples[site][w + stride] - sites_samples[site][w]),
                           sites_start + longint'(w * SITES_STEP), expected, limit));
      end
    end
  end

  $display("[%0d] shaped sites: site %0d of port %0d, %0d service%s, set %.3f Gb/s (register %.4f), %.4f over the span (%s%.2f%%, %0.0f B of %0.0f), %0d windows, worst %0.0f B short and %0.0f B over, allowance %0.0f B (%0.0f and %0.0f for %0.0f cycles of wait), %0d beyond it, %0d beyond the requirement alone",
           cycle, site, sites_port[group], sites_services[group][k], sites_services[group][k] > 1 ? "s" : "",
           sites_peak[group][k], to_gbps(rate), gbps_of(total, span), total < whole ? "-" : "+",
           100.0 * away / whole, away, bound, windows, short, over, limit,
           sites_requirement(expected), rate * held, held, misses, bare);
  if (windows == 0) tb_error($sformatf("shaped sites: no complete window for site %0d", site));

  // The span is a long window, so it takes the same frame floor and wait
  if (away > bound) begin
    tb_error($sformatf("shaped sites: site %0d of port %0d at %.4f Gb/s over the span, set %.4f, %0.0f B away (limit %0.0f)",
                       site, sites_port[group], gbps_of(total, span), to_gbps(rate), away, bound));
  end
endtask

task automatic sites_check_group(input int group, input int span);
  int  port     = sites_port[group];
  real carried  = real'(sites_wire[group][$] - sites_wire[group][0]);
  real expected = bytes_per_cycle(sites_mbps[group]) * real'(span);

  $display("[%0d] shaped sites: port %0d %.4f Gb/s on the wire of %.3f (ratio %.5f)", cycle, port,
           gbps_of(carried, span), real'(sites_mbps[group]) / 1000.0, carried / expected);
  if (carried < (1.0 - SITES_LINE) * expected || carried > (1.0 + SITES_LINE) * expected) begin
    tb_error($sformatf("shaped sites: port %0d at %.3f%% of its line rate", port, 100.0 * carried / expected));
  end

  for (int k = 0; k < sites_count[group]; k++) begin
    int site = sites_first[group] + k;
    if (sites_peak[group][k] > 0.0) begin
      sites_check_site(group, k, span);
    end else begin
      $display("[%0d] shaped sites: site %0d of port %0d, %0d service%s, unshaped, %.4f Gb/s over the span, not checked",
               cycle, site, port, sites_services[group][k], sites_services[group][k] > 1 ? "s" : "",
               gbps_of(real'(sites_samples[site][$] - sites_samples[site][0]), span));
    end
  end
endtask

// ==========================================================================
// Test
// ==========================================================================

task automatic test_shaped_sites();
  int    span        = 144_000;
  int    settle      = 15_000;
  string lengths     = "imix";
  bit    random_case = $test$plusargs("SITES_RANDOM");
  int    backlog     = 0;
  int    vmiss;

  void'($value$plusargs("SITES_SPAN=%d", span));
  void'($value$plusargs("SITES_SETTLE=%d", settle));
  void'($value$plusargs("SITES_LENGTHS=%s", lengths));
  if (lengths != "imix" && lengths != "uniform") begin
    tb_error($sformatf("shaped sites: unknown length mix %s", lengths));
    return;
  end
  if (span % SITES_STEP != 0 || span < WINDOW_CYCLES) begin
    tb_error($sformatf("shaped sites: span %0d is not a whole number of steps of one window or more", span));
    return;
  end
  sites_uniform = lengths == "uniform";
  max_cycles = max_cycles > span + settle + 400_000 ? max_cycles : span + settle + 400_000;

  // Configuration
  topology_defaults();
  shape_defaults();
  for (int p = 0; p < PORTS; p++) reg_write(ADM_PORT_MAX + 4 * p, MAX_FRAME);
  sites_choose(random_case);
  for (int g = 0; g < SITES_GROUPS; g++) begin
    string shape = "";
    sites_topology(g);
    for (int k = 0; k < sites_count[g]; k++) begin
      shape = {shape, $sformatf(" site %0d (%0d service%s, %s)", sites_first[g] + k, sites_services[g][k],
                                sites_services[g][k] > 1 ? "s" : "",
                                sites_peak[g][k] > 0.0 ? $sformatf("%.3f Gb/s", sites_peak[g][k]) : "unshaped")};
    end
    $display("[%0d] shaped sites: %s lengths, port %0d at %0d Mb/s:%s", cycle, lengths, sites_port[g],
             sites_mbps[g], shape);
  end

  // Traffic, every queue at its port's line rate
  sites_counting = 1;
  sites_offering = 1;
  for (int g = 0; g < SITES_GROUPS; g++) begin
    int service = 4 * sites_first[g];
    for (int k = 0; k < sites_count[g]; k++) begin
      for (int i = 0; i < sites_services[g][k]; i++) begin
        automatic int queue = 8 * (service + i) + 2;
        automatic int site  = sites_first[g] + k;
        automatic int mbps  = sites_mbps[g];
        fork
          sites_offer(queue, site, mbps);
        join_none
      end
      service += sites_services[g][k];
    end
  end
  repeat (settle) @(posedge clk);

  // Samples every step over the span
  @(negedge clk);
  sites_start = cycle;
  for (int step = 0; step <= span / SITES_STEP; step++) begin
    if (step > 0) repeat (SITES_STEP) @(negedge clk);
    for (int g = 0; g < SITES_GROUPS; g++) begin
      for (int k = 0; k < sites_count[g]; k++) begin
        sites_samples[sites_first[g] + k].push_back(sites_sent[sites_first[g] + k]);
      end
      sites_wire[g].push_back(wire_bytes[sites_port[g]]);
    end
    if (upstream_frames() > backlog) backlog = upstream_frames();
  end

  reg_peek(SCH_VMISS, vmiss);
  $display("[%0d] shaped sites: span of %0d cycles from cycle %0d, %0d frames offered, %0d dropped, at most %0d frames waiting upstream, VMISS %0d",
           cycle, span, sites_start, sites_offered, drops_total(), backlog, vmiss);
  for (int g = 0; g < SITES_GROUPS; g++) sites_check_group(g, span);

  // Shapers opened, so that the backlog leaves at line rate
  sites_offering = 0;
  @(posedge clk);
  for (int g = 0; g < SITES_GROUPS; g++) begin
    for (int k = 0; k < sites_count[g]; k++) begin
      if (sites_peak[g][k] > 0.0) reg_write(SHP_NODE + 16 * (SITE_NODE + sites_first[g] + k) + 'h8, 32'hFFFF_FFFF);
    end
  end
  fast_drain();
  drain_and_check();

  // Every frame offered left once or was dropped
  $display("[%0d] shaped sites: %0d frames offered, %0d counted at egress, %0d dropped", cycle, sites_offered,
           sites_counted, drops_total());
  if (sites_counted + drops_total() != sites_offered || sites_frame_site.size() != drops_total()) begin
    tb_error($sformatf("shaped sites: %0d frames offered, %0d counted at egress and %0d dropped, %0d never seen",
                       sites_offered, sites_counted, drops_total(), sites_frame_site.size()));
  end
  sites_counting = 0;
endtask
