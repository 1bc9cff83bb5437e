// ============================================================================
// bqt_cls_test_policer_bounds.svh
// Green and yellow bytes of each policer against its rates
// ============================================================================

localparam int BOUND_WINDOW = 36_000;

typedef struct {
  int  port;
  int  service;
  int  class_profile;
  int  service_profile;
  real offered_mbps;
  int  shortest;
  int  longest;
} bound_flow_t;

typedef struct {
  real cir_mbps;
  real pir_mbps;
  int  cbs;
  int  pbs;
  int  adjust;
} bound_profile_t;

// Counted length of a frame at a level
function automatic longint counted_bytes(input int length, input int adjust);
  longint value = longint'(length) + longint'(adjust);
  if (value < 0) return 0;
  if (value > 16383) return 16383;
  return value;
endfunction

// Bytes per cycle of a profile rate as the design holds it
function automatic real rate_bytes(input real mbps);
  return real'(rate_of_mbps(mbps)) / real'(64'd1 << RATE_FRAC_W);
endfunction

// Worst window of one level: green bytes against CBS + CIR x T, and green
// plus yellow against PBS + PIR x T, for windows of every start
task automatic check_level_bounds(input string name, input bqt_cls_frame frames[$], input bound_profile_t p);
  real    green_cap = real'(p.cbs) + rate_bytes(p.cir_mbps) * BOUND_WINDOW;
  real    peak_cap  = real'(p.pbs) + rate_bytes(p.pir_mbps) * BOUND_WINDOW;
  longint green_sum = 0;
  longint peak_sum  = 0;
  longint green_worst = 0;
  longint peak_worst  = 0;
  int     last = 0;
  for (int first = 0; first < frames.size(); first++) begin
    while (last < frames.size() && frames[last].last_cycle - frames[first].last_cycle < BOUND_WINDOW) begin
      longint bytes = counted_bytes(frames[last].length(), p.adjust);
      if (frames[last].color == 0) green_sum += bytes;
      if (frames[last].color <= 1) peak_sum += bytes;
      last++;
    end
    if (green_sum > green_worst) green_worst = green_sum;
    if (peak_sum > peak_worst) peak_worst = peak_sum;
    begin
      longint bytes = counted_bytes(frames[first].length(), p.adjust);
      if (frames[first].color == 0) green_sum -= bytes;
      if (frames[first].color <= 1) peak_sum -= bytes;
    end
  end
  $display("[%0d] %s: worst 100 us window green %0d bytes (bound %.0f), green and yellow %0d (bound %.0f)",
           cycle, name, green_worst, green_cap, peak_worst, peak_cap);
  if (real'(green_worst) > green_cap) tb_error($sformatf("%s: green bytes above CBS + CIR x T", name));
  if (real'(peak_worst) > peak_cap) tb_error($sformatf("%s: green and yellow bytes above PBS + PIR x T", name));
endtask

// Green at CIR and green plus yellow at PIR, within 1% over consecutive
// windows after the first
task automatic check_level_rates(input string name, input bqt_cls_frame frames[$], input bound_profile_t p,
                                 input longint start, input longint stop, input int window);
  real cir = rate_bytes(p.cir_mbps) * window;
  real pir = rate_bytes(p.pir_mbps) * window;
  int  index = 0;
  for (longint from = start + window; from + window <= stop; from += window) begin
    longint green = 0;
    longint peak  = 0;
    while (index < frames.size() && frames[index].last_cycle < from) index++;
    for (int i = index; i < frames.size() && frames[i].last_cycle < from + window; i++) begin
      longint bytes = counted_bytes(frames[i].length(), p.adjust);
      if (frames[i].color == 0) green += bytes;
      if (frames[i].color <= 1) peak += bytes;
    end
    $display("[%0d] %s: window at %0d green %.4f of CIR, green and yellow %.4f of PIR", cycle, name, from,
             real'(green) / cir, real'(peak) / pir);
    if (real'(green) < 0.99 * cir || real'(green) > 1.01 * cir) tb_error($sformatf("%s: green not within 1%% of CIR", name));
    if (real'(peak) < 0.99 * pir || real'(peak) > 1.01 * pir) tb_error($sformatf("%s: green and yellow not within 1%% of PIR", name));
  end
endtask

task automatic test_policer_bounds();
  bound_profile_t profiles[6] = '{
      '{0.0, 0.0, 0, 0, 0},
      '{10000.0, 20000.0, 20000, 40000, 0},
      '{1000.0, 3000.0, 5000, 10000, 20},
      '{5000.0, 8000.0, 12000, 30000, -4},
      '{100.0, 200.0, 1600, 3200, 0},
      '{20000.0, 30000.0, 50000, 100000, -4}
  };
  // The first two flows and the last are offered above their PIR with one
  // level open, for the rate check
  bound_flow_t flows[6] = '{
      '{0, 700, 1, 0, 30000.0, 64, 256},
      '{1, 701, 2, 0, 5000.0, 64, 128},
      '{2, 702, 3, 2, 12000.0, 64, 1518},
      '{3, 703, 4, 4, 1000.0, 64, 512},
      '{4, 704, 0, 5, 40000.0, 64, 1518},
      '{5, 705, 3, 3, 2000.0, 64, 1518}
  };
  longint span        = 150_000;
  int     rate_window = BOUND_WINDOW;
  real    next_time[6];
  longint start;
  bqt_cls_frame per_class[6][$];

  void'($value$plusargs("BOUND_CYCLES=%d", span));
  void'($value$plusargs("BOUND_RATE_WINDOW=%d", rate_window));
  for (int n = 1; n < 6; n++) begin
    set_profile_mbps(n, profiles[n].cir_mbps, profiles[n].pir_mbps, profiles[n].cbs, profiles[n].pbs,
                     profiles[n].adjust);
  end
  foreach (flows[i]) begin
    set_service(flows[i].service, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, i);
    set_cpolicer(CLASSES * flows[i].service + i, flows[i].class_profile);
    set_spolicer(flows[i].service, flows[i].service_profile);
    set_port(flows[i].port, KEY_PORT, 1'b0, 1'b0, 0, flows[i].service);
    next_time[i] = 0.0;
  end

  // Each flow at its own offered rate, frames pushed when their time comes
  measure_start();
  egress_logging = 1;
  start = cycle;
  while (cycle < start + span) begin
    foreach (flows[i]) begin
      while (next_time[i] <= real'(cycle - start)) begin
        bqt_cls_frame f = sized_frame("ipv4_udp", $urandom_range(flows[i].shortest, flows[i].longest));
        next_time[i] += real'(f.length() + WIRE_GAP) * real'(BYTE_UNITS) / flows[i].offered_mbps;
        send(f, flows[i].port);
      end
    end
    @(posedge clk);
  end
  wait_drain();
  egress_logging = 0;

  foreach (egress_log[i]) begin
    for (int k = 0; k < 6; k++) begin
      if (egress_log[i].qid == CLASSES * flows[k].service + k) per_class[k].push_back(egress_log[i]);
    end
  end
  foreach (flows[k]) begin
    if (flows[k].class_profile != 0) begin
      check_level_bounds($sformatf("class policer of flow %0d", k), per_class[k], profiles[flows[k].class_profile]);
    end
    if (flows[k].service_profile != 0) begin
      check_level_bounds($sformatf("service policer of flow %0d", k), per_class[k], profiles[flows[k].service_profile]);
    end
  end
  check_level_rates("class policer of flow 0", per_class[0], profiles[1], start, start + span, rate_window);
  check_level_rates("service policer of flow 4", per_class[4], profiles[5], start, start + span, rate_window);
  if (rate_window >= 10 * BOUND_WINDOW) begin
    check_level_rates("class policer of flow 1", per_class[1], profiles[2], start, start + span, rate_window);
  end
  check_counters();
endtask
