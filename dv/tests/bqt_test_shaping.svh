// ============================================================================
// bqt_test_shaping.svh
// Shaper accuracy and DWRR shares against the fluid model
// ============================================================================

import "DPI-C" function void bqt_shares_clear();
import "DPI-C" function void bqt_shares_port(input int port, input real capacity, input int overhead);
import "DPI-C" function void bqt_shares_site(input int site, input int port, input real cir,
                                             input real pir, input int quantum);
import "DPI-C" function void bqt_shares_service(input int service, input int site, input real cir,
                                                input real pir, input int quantum);
import "DPI-C" function void bqt_shares_queue(input int queue_index, input int quantum, input real length,
                                              input real demand);
import "DPI-C" function void bqt_shares_solve();
import "DPI-C" function real bqt_shares_rate(input int level, input int index);

// ==========================================================================
// Shaper mirror
// ==========================================================================

localparam int  SHARES_PORT    = 0;
localparam int  SHARES_SITE    = 1;
localparam int  SHARES_SERVICE = 2;
localparam int  SHARES_QUEUE   = 3;
localparam int  WINDOW_CYCLES  = 36_000;
localparam int  SAMPLE_STEP    = 360;
localparam int  MAX_FRAME      = 1518;
localparam real RATE_UNIT      = 67108864.0;

longint unsigned shape_cir[NODES];
longint unsigned shape_pir[NODES];
int              shape_site_quantum[SITES];
int              shape_service_quantum[SERVICES];
int              shape_queue_quantum[int];
int              shape_lengths[int];
real             shape_express[PORTS];

bit              shape_sampling;
int              shape_tracked[$];
longint          shape_sample_cycle[$];
longint          shape_samples[int][$];

// Every shaped node's rate history for the window check
real             shape_rate_before[int];
real             shape_rate_after[int];
longint          shape_change_at[int];
longint          shape_change_start[int];
int              shape_largest[int];

function automatic longint unsigned rate_register(input real gbps);
  return longint'(gbps * 1.0e9 / 8.0 / (CYCLES_PER_US * 1.0e6) * RATE_UNIT + 0.5);
endfunction

function automatic real register_rate(input longint unsigned value);
  return real'(value) / RATE_UNIT;
endfunction

function automatic real to_gbps(input real bytes_per_cycle);
  return bytes_per_cycle * 8.0 * CYCLES_PER_US / 1000.0;
endfunction

function automatic string node_name(input int node);
  if (node < SITE_NODE) return $sformatf("port %0d", node);
  if (node < SERVICE_NODE) return $sformatf("site %0d", node - SITE_NODE);
  return $sformatf("service %0d", node - SERVICE_NODE);
endfunction

function automatic int node_period(input int node);
  if (node < SITE_NODE) return 16;
  if (node < SERVICE_NODE) return 32;
  return 64;
endfunction

task automatic shape_defaults();
  for (int n = 0; n < NODES; n++) begin
    shape_cir[n] = 0;
    shape_pir[n] = 64'hFFFF_FFFF;
  end
  for (int s = 0; s < SITES; s++) shape_site_quantum[s] = 9216;
  for (int v = 0; v < SERVICES; v++) shape_service_quantum[v] = 9216;
  shape_queue_quantum.delete();
  shape_lengths.delete();
endtask

task automatic shape_write(input int node, input bit committed, input real gbps, input int burst,
                           output longint start, output longint done);
  longint unsigned value = rate_register(gbps);
  while (apb_busy || !presetn) @(posedge pclk);
  start = cycle;
  reg_write(SHP_NODE + 16 * node + (committed ? 'h0 : 'h8), int'(value));
  done = cycle;
  if (burst >= 0) reg_write(SHP_NODE + 16 * node + (committed ? 'h4 : 'hC), burst);
  if (committed) shape_cir[node] = value;
  else shape_pir[node] = value;
endtask

// Peak rate rewritten under traffic, kept for the window check
task automatic shape_rewrite(input int node, input real gbps);
  longint start;
  longint done;
  shape_write(node, 1'b0, gbps, -1, start, done);
  shape_change_start[node] = start;
  shape_change_at[node]    = done;
  shape_rate_after[node]   = register_rate(shape_pir[node]);
endtask

task automatic shape_set(input int node, input bit committed, input real gbps, input int burst);
  longint start;
  longint done;
  shape_write(node, committed, gbps, burst, start, done);
endtask

task automatic site_quantum(input int site, input int quantum);
  reg_write(SCH_SITE_QUANT + 4 * site, quantum);
  shape_site_quantum[site] = quantum;
endtask

task automatic service_quantum(input int service, input int quantum);
  reg_write(SCH_SVC_QUANT + 4 * service, quantum);
  shape_service_quantum[service] = quantum;
endtask

task automatic queue_quantum(input int queue, input int quantum);
  reg_write(SCH_QUEUE_QUANT + 4 * queue, quantum);
  shape_queue_quantum[queue] = quantum;
endtask

// Backlogged queue with a fixed frame length
task automatic shape_backlog(input int queue, input int length, input int depth);
  feed_depth[queue]    = depth;
  feed_length[queue]   = length;
  shape_lengths[queue] = length;
endtask

// ==========================================================================
// Fluid shares and measurement
// ==========================================================================

task automatic shape_solve();
  bqt_shares_clear();
  for (int p = 0; p < PORTS; p++) begin
    real capacity = port_enabled[p] ? bytes_per_cycle(mac_mbps[p]) : 0.0;
    real peak     = register_rate(shape_pir[p]);
    if (peak < capacity) capacity = peak;
    bqt_shares_port(p, capacity - shape_express[p], overhead_of[p]);
  end
  for (int s = 0; s < SITES; s++) begin
    int node = SITE_NODE + s;
    bqt_shares_site(s, site_port[s], register_rate(shape_cir[node]), register_rate(shape_pir[node]),
                    shape_site_quantum[s]);
  end
  for (int v = 0; v < SERVICES; v++) begin
    int node = SERVICE_NODE + v;
    bqt_shares_service(v, service_site[v], register_rate(shape_cir[node]),
                       register_rate(shape_pir[node]), shape_service_quantum[v]);
  end
  foreach (shape_lengths[queue]) begin
    int quantum = shape_queue_quantum.exists(queue) ? shape_queue_quantum[queue] : 9216;
    bqt_shares_queue(queue, quantum, real'(shape_lengths[queue]), -1.0);
  end
  bqt_shares_solve();
endtask

// Sampled on the falling edge, after the egress monitor has counted the beat
always @(negedge clk) begin
  if (shape_sampling && cycle % SAMPLE_STEP == 0) begin
    shape_sample_cycle.push_back(cycle);
    foreach (shape_tracked[i]) shape_samples[shape_tracked[i]].push_back(node_bytes[shape_tracked[i]]);
  end
end

// Bytes that a node should send in [from, to) with its rate changing at change
function automatic real shape_expected(input int node, input longint change, input longint from,
                                       input longint to);
  real earlier = shape_rate_before[node];
  real later   = shape_rate_after.exists(node) ? shape_rate_after[node] : earlier;
  if (change >= to) return earlier * real'(to - from);
  if (change <= from) return later * real'(to - from);
  return earlier * real'(change - from) + later * real'(to - change);
endfunction

// 1% of the expected bytes or one maximum frame, whichever is larger
function automatic real shape_limit(input real expected);
  real limit = 0.01 * expected;
  return limit > real'(MAX_FRAME + overhead_of[0]) ? limit : real'(MAX_FRAME + overhead_of[0]);
endfunction

// Every 100 us window from the first sample at or after from
task automatic check_windows(input int node, input longint from, input longint to);
  int     stride      = WINDOW_CYCLES / SAMPLE_STEP;
  int     windows     = 0;
  int     straddling  = 0;
  int     misses      = 0;
  int     spec_out    = 0;
  real    worst       = 0;
  real    worst_limit = 0;
  real    steady      = 0;
  real    rate        = shape_rate_before[node];
  real    later       = shape_rate_after.exists(node) ? shape_rate_after[node] : rate;
  real    fastest     = later > rate ? later : rate;
  bit     rewritten   = shape_change_at.exists(node);
  longint first       = rewritten ? shape_change_start[node] : to;
  longint last        = rewritten ? shape_change_at[node] + node_period(node) : to;

  for (int k = 0; k + stride < shape_sample_cycle.size(); k++) begin
    longint a = shape_sample_cycle[k];
    longint b = shape_sample_cycle[k+stride];
    bit     straddles;
    real    low;
    real    high;
    real    seen;
    real    error;
    real    limit;
    real    spec_limit;
    if (a < from || b > to) continue;
    if (b - a != WINDOW_CYCLES) continue;

    // The rewrite lands in its access and applies from the node's next
    // refresh, so every change point from the access start to one refresh
    // period after its completion is accepted
    straddles = rewritten && first < b && last > a;
    low       = shape_expected(node, first, a, b);
    high      = shape_expected(node, last, a, b);
    if (low > high) begin
      real swap = low;
      low  = high;
      high = swap;
    end
    seen = real'(shape_samples[node][k+stride] - shape_samples[node][k]);
    if (seen > high) begin
      error = seen - high;
      limit = shape_limit(high);
    end else if (seen < low) begin
      error = seen - low;
      limit = shape_limit(low);
    end else begin
      error = 0;
      limit = shape_limit(low);
    end
    spec_limit = real'(shape_largest[node] + overhead_of[0]) +
                 2.0 * (straddles ? fastest : high / real'(WINDOW_CYCLES)) * real'(node_period(node));
    windows++;
    if (straddles) straddling++;
    if ((error < 0 ? -error : error) > (worst < 0 ? -worst : worst)) begin
      worst       = error;
      worst_limit = limit;
    end
    if (!straddles && (error < 0 ? -error : error) > (steady < 0 ? -steady : steady)) steady = error;
    if ((error < 0 ? -error : error) > limit) begin
      misses++;
      if (misses <= 5) begin
        tb_error($sformatf("shaping: %s sent %0.0f bytes in the window from cycle %0d, expected %s (limit %0.0f)",
                           node_name(node), seen, a,
                           low == high ? $sformatf("%0.0f", low) : $sformatf("%0.0f to %0.0f", low, high),
                           limit));
      end
    end
    if ((error < 0 ? -error : error) > spec_limit) spec_out++;
  end
  $display("[%0d] shaping: %s at %.3f Gb/s%s: %0d windows (%0d across the rewrite), worst deviation %0.0f B of %0.0f allowed (%0.0f B away from the rewrite), %0d misses, %0d beyond its largest frame plus 2rP",
           cycle, node_name(node), to_gbps(rate),
           rewritten ? $sformatf(" then %.3f", to_gbps(later)) : "",
           windows, straddling, worst, worst_limit, steady, misses, spec_out);
  if (windows == 0) tb_error($sformatf("shaping: no complete window for %s", node_name(node)));
endtask

// Long-run share of one node or queue against the fluid computation
task automatic check_share(input string name, input real measured, input real fluid,
                           input real tolerance, input bit enforce);
  real error = fluid > 0 ? (measured - fluid) / fluid : measured;
  $display("[%0d] shaping: %s %.3f Gb/s, fluid %.3f (%s%.2f%%)%s", cycle, name,
           to_gbps(measured), to_gbps(fluid), error < 0 ? "-" : "+", 100.0 * (error < 0 ? -error : error),
           enforce ? "" : ", not checked");
  if (enforce && (error > tolerance || error < -tolerance)) begin
    tb_error($sformatf("shaping: %s at %.3f Gb/s, fluid share %.3f Gb/s", name, to_gbps(measured),
                       to_gbps(fluid)));
  end
endtask

int shape_share_sites[$];
int shape_info_sites[$];
int shape_coarse_checked;
int shape_strict[$];
int shape_starved[$];
int shape_share_services[$];
int shape_share_queues[$];

longint shape_node_start[NODES];
longint shape_queue_start[int];
longint shape_express_start[PORTS];
longint shape_interval_start;

task automatic shape_interval_begin();
  shape_interval_start = cycle;
  for (int n = 0; n < NODES; n++) shape_node_start[n] = node_bytes[n];
  foreach (shape_lengths[queue]) shape_queue_start[queue] = queue_bytes[queue];
  for (int p = 0; p < PORTS; p++) shape_express_start[p] = express_bytes[p];
endtask

function automatic real node_measured(input int node);
  return real'(node_bytes[node] - shape_node_start[node]) / real'(cycle - shape_interval_start);
endfunction

function automatic real queue_measured(input int queue);
  return real'(queue_bytes[queue] - shape_queue_start[queue]) / real'(cycle - shape_interval_start);
endfunction

// Shares of one interval: DWRR groups are enforced, shaped nodes must sit
// at their peak rate in the fluid solution or the setup is wrong
task automatic shape_interval_end(input string phase, input int shaped[$]);
  for (int p = 0; p < PORTS; p++) begin
    shape_express[p] = real'(express_bytes[p] - shape_express_start[p]) /
                       real'(cycle - shape_interval_start);
  end
  shape_solve();
  begin
    int vmiss;
    reg_peek(SCH_VMISS, vmiss);
    $display("[%0d] shaping: %s, %0d cycles, express on port 0 %.3f Gb/s, VMISS %0d", cycle, phase,
             cycle - shape_interval_start, to_gbps(shape_express[0]), vmiss);
  end

  // Shaped nodes over the whole interval, to 1% or one maximum frame
  foreach (shaped[i]) begin
    int  node  = shaped[i];
    real peak  = register_rate(shape_pir[node]);
    real limit = real'(MAX_FRAME + overhead_of[0]) / (peak * real'(cycle - shape_interval_start));
    real fluid = node < SITE_NODE ? bqt_shares_rate(SHARES_PORT, node) + shape_express[node] :
                 node < SERVICE_NODE ? bqt_shares_rate(SHARES_SITE, node - SITE_NODE) :
                 bqt_shares_rate(SHARES_SERVICE, node - SERVICE_NODE);
    if (fluid < 0.999 * peak) begin
      tb_error($sformatf("shaping setup: %s gets %.3f Gb/s in the fluid model, below its peak %.3f",
                         node_name(node), to_gbps(fluid), to_gbps(peak)));
    end
    check_share({node_name(node), " at its peak"}, node_measured(node), peak,
                limit > 0.01 ? limit : 0.01, 1'b1);
  end

  // Site level: quanta 1:2:3 on port 0, CIR site beside a plain one on port 2
  foreach (shape_share_sites[i]) begin
    int s = shape_share_sites[i];
    check_share($sformatf("site %0d", s), node_measured(SITE_NODE + s),
                bqt_shares_rate(SHARES_SITE, s), 0.02, 1'b1);
  end

  // A turn of site 16 can end up to one 1518-byte frame past its quantum,
  // which is about 4% of its bytes in a 72,000-cycle interval, so the split
  // with site 17 is checked only over the longer intervals of the full run
  foreach (shape_info_sites[i]) begin
    int s = shape_info_sites[i];
    check_share($sformatf("site %0d", s), node_measured(SITE_NODE + s),
                bqt_shares_rate(SHARES_SITE, s), 0.02, shape_coarse_checked != 0);
  end

  // A backlogged strict-priority queue takes all that its service's shapers
  // allow, so the service's DWRR queues send nothing
  foreach (shape_strict[i]) begin
    int q = shape_strict[i];
    check_share($sformatf("strict queue %0d", q), queue_measured(q), bqt_shares_rate(SHARES_QUEUE, q),
                0.02, 1'b1);
  end
  foreach (shape_starved[i]) begin
    int  q    = shape_starved[i];
    real sent = real'(queue_bytes[q] - shape_queue_start[q]);
    $display("[%0d] shaping: queue %0d below a strict queue sent %0.0f bytes, fluid %.3f Gb/s", cycle, q,
             sent, to_gbps(bqt_shares_rate(SHARES_QUEUE, q)));
    if (sent != 0.0 || bqt_shares_rate(SHARES_QUEUE, q) != 0.0) begin
      tb_error($sformatf("shaping: queue %0d sent %0.0f bytes beside a backlogged strict queue", q, sent));
    end
  end

  // Service level
  foreach (shape_share_services[i]) begin
    int v = shape_share_services[i];
    check_share($sformatf("service %0d", v), node_measured(SERVICE_NODE + v),
                bqt_shares_rate(SHARES_SERVICE, v), 0.02, 1'b1);
  end

  // Queue level
  foreach (shape_share_queues[i]) begin
    int q = shape_share_queues[i];
    check_share($sformatf("queue %0d", q), queue_measured(q), bqt_shares_rate(SHARES_QUEUE, q), 0.02,
                1'b1);
  end
endtask

// ==========================================================================
// Test
// ==========================================================================

bit shape_express_on;

task automatic express_pacer(input int port, input int length, input int gap);
  while (shape_express_on) begin
    track_send(make_frame(length), 15, EXPRESS_BASE + port, 7, 0);
    repeat (gap) @(posedge clk);
  end
endtask

task automatic test_shaping();
  longint span   = 144_000;
  int     settle = 20_000;
  int     shaped[$];
  longint t_begin;

  void'($value$plusargs("SHAPE_SPAN=%d", span));
  void'($value$plusargs("SHAPE_SETTLE=%d", settle));
  shape_coarse_checked = $test$plusargs("SHAPE_COARSE");
  max_cycles = max_cycles > 2 * span + 3 * settle + 200_000 ? max_cycles :
               2 * span + 3 * settle + 200_000;
  topology_defaults();
  shape_defaults();
  feed_reset();

  // The maximum frame is 1518 bytes on every ingress port
  for (int p = 0; p < PORTS; p++) reg_write(ADM_PORT_MAX + 4 * p, MAX_FRAME);
  enable_port(0, 25000);
  enable_port(1, 10000);
  enable_port(2, 10000);

  // Port 0: shaped port with express load, two shaped sites and quanta 1:2:3
  shape_set(0, 1'b0, 10.0, MAX_FRAME + 20);
  shape_set(SITE_NODE + 0, 1'b0, 1.0, MAX_FRAME + 20);
  shape_set(SITE_NODE + 1, 1'b0, 0.1, MAX_FRAME + 20);
  site_quantum(0, 3072);
  site_quantum(1, 128);
  site_quantum(2, 128);
  site_quantum(3, 256);
  site_quantum(4, 384);
  shape_backlog(8 * 0 + 2, 1518, 4);
  shape_backlog(8 * 4 + 2, 64, 8);
  shape_backlog(8 * 8 + 2, 64, 8);
  shape_backlog(8 * 12 + 2, 64, 8);
  shape_backlog(8 * 16 + 2, 64, 8);
  shape_share_sites = {2, 3, 4};

  // Port 1: shaped services, services at 1:3 and queues at 2:3:4:5:6:7
  site_quantum(16, 1536);
  site_quantum(17, 3072);
  shape_set(SERVICE_NODE + 64, 1'b0, 0.5, MAX_FRAME + 20);
  shape_set(SERVICE_NODE + 65, 1'b0, 0.2, MAX_FRAME + 20);
  service_quantum(64, 3072);
  service_quantum(65, 128);
  service_quantum(66, 128);
  service_quantum(67, 384);
  shape_backlog(8 * 64 + 2, 1518, 4);
  shape_backlog(8 * 65 + 2, 64, 8);
  shape_backlog(8 * 66 + 2, 64, 8);
  shape_backlog(8 * 67 + 2, 64, 8);
  for (int k = 2; k < 8; k++) begin
    queue_quantum(8 * 68 + k, 64 * k);
    shape_backlog(8 * 68 + k, 64, 12);
    shape_share_queues.push_back(8 * 68 + k);
  end
  shape_share_services = {66, 67};
  shape_info_sites     = {16, 17};

  // Port 2: site with CIR beside one without, and the same for services
  shape_set(SITE_NODE + 32, 1'b1, 3.0, MAX_FRAME + 20);
  site_quantum(32, 256);
  site_quantum(33, 256);
  shape_set(SERVICE_NODE + 132, 1'b1, 1.0, MAX_FRAME + 20);
  service_quantum(132, 128);
  service_quantum(133, 128);
  shape_backlog(8 * 128 + 2, 64, 8);
  shape_backlog(8 * 132 + 2, 64, 8);
  shape_backlog(8 * 133 + 2, 64, 8);
  shape_share_sites.push_back(32);
  shape_share_sites.push_back(33);
  shape_share_services.push_back(132);
  shape_share_services.push_back(133);

  // Port 2: a shaped service with a backlogged strict queue above its DWRR
  // queues
  shape_set(SERVICE_NODE + 134, 1'b0, 0.5, MAX_FRAME + 20);
  service_quantum(134, 128);
  shape_backlog(8 * 134, 64, 8);
  shape_strict.push_back(8 * 134);
  for (int k = 2; k < 8; k++) begin
    queue_quantum(8 * 134 + k, 128);
    shape_backlog(8 * 134 + k, 64, 4);
    shape_starved.push_back(8 * 134 + k);
  end

  // Shaped nodes and their rates before any rewrite
  shaped = {0, SITE_NODE + 0, SITE_NODE + 1, SERVICE_NODE + 64, SERVICE_NODE + 65, SERVICE_NODE + 134};
  foreach (shaped[i]) begin
    shape_tracked.push_back(shaped[i]);
    shape_rate_before[shaped[i]] = register_rate(shape_pir[shaped[i]]);
    shape_largest[shaped[i]]     = shaped[i] == SITE_NODE + 1 || shaped[i] == SERVICE_NODE + 65 ||
                                   shaped[i] == SERVICE_NODE + 134 ? 64 : 1518;
  end

  // Deficits down to the new quanta before the backlog builds
  begin
    int queues[$];
    foreach (shape_lengths[queue]) queues.push_back(queue);
    prime_queues(queues);
  end

  // Traffic, 1 Gb/s of 1518-byte express frames on port 0
  feed_start();
  shape_express_on = 1;
  fork
    express_pacer(0, 1518, 4430);
  join_none
  repeat (settle) @(posedge clk);
  shape_sampling = 1;
  t_begin = cycle;

  // First interval
  shape_interval_begin();
  repeat (span) @(posedge clk);
  shape_interval_end("before the rewrite", shaped);

  // Rates rewritten while every node is backlogged
  shape_rewrite(SITE_NODE + 0, 0.4);
  shape_rewrite(SERVICE_NODE + 64, 1.5);
  shape_rewrite(0, 8.0);
  shape_set(SITE_NODE + 32, 1'b1, 1.0, -1);

  // Second interval once the shares have settled
  repeat (settle / 2) @(posedge clk);
  shape_interval_begin();
  repeat (span) @(posedge clk);
  shape_interval_end("after the rewrite", shaped);
  shape_sampling = 0;

  // Every 100 us window of every shaped node
  foreach (shaped[i]) check_windows(shaped[i], t_begin, cycle);

  shape_express_on = 0;
  feed_stop();
  fast_drain();
  drain_and_check();
endtask
