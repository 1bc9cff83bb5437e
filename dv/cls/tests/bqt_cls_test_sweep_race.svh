// ============================================================================
// bqt_cls_test_sweep_race.svh
// Sweep fills meeting frames between their last beat and their policing
// ============================================================================

// The sweep fills class policer n mod policers and service policer n mod
// services in its slot n, every 32 cycles from a fixed phase after
// s_axis_tready first rises. Targets are placed from that rise, so the
// unknown phase (under 32 cycles) only shifts the offsets, which span 64
// values.
localparam int SWEEP_PERIOD = 32;
localparam int RACE_FIRST   = 64;
localparam int RACE_COUNT   = 64;
localparam int RACE_EARLY   = 8;

typedef struct {
  longint       start;
  bqt_cls_frame frame;
  longint       target;
} race_frame_t;

function automatic bqt_cls_frame race_frame(input int service);
  bqt_cls_frame f = keyed_frame(service, 0, 1);
  f.resize(64);
  return f;
endfunction

// Three frames on one service, the last one offset before the visit
function automatic void race_targets(input int service, input longint visit, input int offset,
                                     ref race_frame_t plan[$]);
  for (int k = 2; k >= 0; k--) begin
    race_frame_t item;
    item.start  = visit - offset - 20 * k;
    item.frame  = race_frame(service);
    item.target = k == 0 ? visit : -1;
    plan.push_back(item);
  end
endfunction

task automatic test_sweep_race();
  race_frame_t plan[$];
  int          offsets[int];
  int          skipped;
  longint      span = 40_000;

  void'($value$plusargs("SWEEP_CYCLES=%d", span));

  // A profile with tiny buckets and slow rates, so that any fill to the
  // bursts turns a red frame green
  set_profile_mbps(1, 0.064, 100.0, 64, 128);
  set_profile_mbps(2, 5000.0, 10000.0, 2000, 4000);
  set_service(0, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 0);
  set_port(0, KEY_OUTER, 1'b0, 1'b0, 0, 0);
  for (int j = RACE_FIRST; j < RACE_FIRST + RACE_COUNT; j++) begin
    bit [KEY_W-1:0] key = flow_key(KEY_OUTER, 0, j, 0);
    set_service(j, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, j % CLASSES);
    set_flow(WAYS * flow_set(CFG, key) + j % WAYS, 1'b1, key, j);
    set_spolicer(j, 1);
    set_cpolicer(CLASSES * j + j % CLASSES, 1);
  end

  // Class visits in the first round, service visits in the second
  for (int j = RACE_FIRST; j < RACE_FIRST + RACE_COUNT; j++) begin
    int     offset = j - RACE_FIRST - RACE_EARLY;
    longint class_visit = ready_cycle + SWEEP_PERIOD * (CLASSES * j + j % CLASSES);
    longint service_visit = ready_cycle + SWEEP_PERIOD * (CFG.services + j);
    if (class_visit - offset - 60 > cycle + 200) race_targets(j, class_visit, offset, plan);
    else skipped++;
    race_targets(j, service_visit, offset, plan);
  end
  plan.sort() with (item.start);
  measure_start();
  foreach (plan[i]) begin
    plan[i].frame.start_cycle = plan[i].start;
    send(plan[i].frame, 0);
  end
  wait_drain();
  foreach (plan[i]) begin
    if (plan[i].target >= 0 && plan[i].frame.last_cycle > 0) begin
      offsets[int'(plan[i].target - plan[i].frame.last_cycle)] = 1;
    end
  end
  $display("[%0d] sweep targets: %0d distinct offsets of the last beat before the visit, %0d class targets too early",
           cycle, offsets.num(), skipped);
  if (offsets.num() < RACE_COUNT / 2) tb_error("the frames missed their sweep targets");

  // Every frame on one class policer and one service policer at many gaps
  set_service(5, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 0);
  set_spolicer(5, 2);
  set_cpolicer(CLASSES * 5, 2);
  set_port(1, KEY_PORT, 1'b0, 1'b0, 0, 5);
  begin
    longint stop = cycle + span;
    while (cycle < stop) begin
      bqt_cls_frame f = sized_frame("ipv4_udp", $urandom_range(3) == 0 ? 64 + $urandom_range(1454) : 64);
      f.gap_before = $urandom_range(4) == 0 ? $urandom_range(120) : $urandom_range(12);
      send(f, 1);
      wait_upstream_below(2);
    end
  end
  wait_drain();
  if (kept_by_color[1] == 0 || kept_by_color[2] == 0) tb_error("no yellow or no red frame");
  check_counters();
endtask
