// ============================================================================
// tb_elig.sv
// Scheduler work bitmap testbench with its own model
// ============================================================================

module tb_elig;
  import bqt_pkg::*;
  import bqt_sched_pkg::*;

  // ==========================================================================
  // Sizes and schedule
  // ==========================================================================

  localparam bqt_cfg_t CFG = BQT_CFG_FULL;
  localparam int PORTS = CFG.ports;
  localparam int SITES = CFG.sites;
  localparam int SERVICES = CFG.services;
  localparam int QUEUES = SERVICES * SVC_QUEUES;
  localparam int PRIOS = NUM_PRIOS;
  localparam int LANES = 16;
  localparam int WORDS = SERVICES / LANES;
  localparam int WORD_W = $clog2(WORDS);

  parameter int CYCLES = 60_000;
  localparam int PHASE = 5000;
  localparam int INIT_CYCLES = 20;
  localparam longint WATCHDOG = 64'd200_000;
  localparam int MAX_ERRORS = 20;

  // Traffic runs on a pool of services placed in a few sites, so that sites
  // go idle and their bits clear between frames
  localparam int ACTIVE = 96;
  localparam int BUSY_SITES = 24;
  localparam int FRAMES_TARGET = 60;
  localparam int MISS_PERCENT = 10;
  localparam int SIBLING_PERCENT = 50;

  // Owed turns change at random, and more often for the served service in
  // C2 and C3, where the sweep's exclusion of it is tested
  localparam int OWED_PERCENT = 50;
  localparam int OWED_FLIP_PERCENT = 50;
  localparam int OWED_C2_PERCENT = 25;
  localparam int OWED_C3_PERCENT = 50;
  localparam int VISIT_PERCENT = 30;

  // Some decisions take a service of the word that the sweep will read in
  // their C3, or one with a sibling owed work in the word read in Q, so that
  // the rewrite's clear meets sets of the same cycle.
  localparam int AIM_PERCENT = 20;

  // A bit that a sweep must set may wait one pass, or two when a decision of
  // its service falls on the read. Decisions of a service are kept three
  // wraps apart, so that no two passes in a row lose that service's read.
  localparam int PORT_GAP = 8;
  localparam int MAX_PASSES = 2;
  localparam int DECISION_WRAPS = 3;

  // Least counts of the cases a run must reach, near half of what seeds 1
  // and 2 reach
  localparam int MIN_ENQ_WORK_NEW = 2500;
  localparam int MIN_ENQ_FRAME_NEW = 2300;
  localparam int MIN_ENQ_UNSHAPED = 850;
  localparam int MIN_ENQ_IN_DECISION = 130;
  localparam int MIN_ENQ_SHAPED_SITE = 2500;
  localparam int MIN_SWEEP_NEW = 650;
  localparam int MIN_SWEEP_LEFT_OUT = 200;
  localparam int MIN_SITE_EMPTIED = 2400;
  localparam int MIN_WORK_CLEARED = 2800;
  localparam int MIN_MISSES = 1000;
  localparam int MIN_CORRECTION_CLEARS = 250;
  localparam int MIN_CORRECTION_KEPT = 250;
  localparam int MIN_HELD_CLEAR = 900;
  localparam int MIN_STALLS = 750;
  localparam int MIN_LOADED_MOVES = 140;
  localparam int MIN_LAG_CHECKS = 450;
  localparam int MIN_OWED_SWEEP_NEW = 2700;
  localparam int MIN_OWED_CLEARED = 2500;
  localparam int MIN_OWED_C3_HELD = 65;
  localparam int MIN_OWED_ENQ_HELD = 1600;
  localparam int MIN_OWED_SETS_KEPT = 90;
  localparam int MIN_REREADS = 1500;
  localparam int MIN_REREADS_OWED = 150;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic                                       clk = 1'b0;
  logic                                       rst_n;
  logic                                       init_done;
  logic          [    QUEUES-1:0]             nonempty;
  logic          [  SERVICES-1:0]             service_pir_ok;
  logic          [  SERVICES-1:0]             service_owed;
  logic          [     SITES-1:0]             site_pir_ok;
  logic          [SVC_QUEUES-1:0][PRIO_W-1:0] prio_map;
  logic          [     PORTS-1:0][SITE_W-1:0] port_first;
  logic          [     PORTS-1:0][SITE_W-1:0] port_last;
  bqt_enq_note_t                              enq_note;
  logic                                       parent_read;
  logic          [ SERVICE_W-1:0]             parent_read_addr;
  logic          [    SITE_W-1:0]             parent_rdata;
  logic          [    WORD_W-1:0]             sweep_addr;
  logic                                       sweep_stall;
  logic          [     LANES-1:0][SITE_W-1:0] sweep_rdata;
  logic                                       queue_stage_valid;
  logic          [ SERVICE_W-1:0]             queue_stage_service;
  logic                                       commit_stage_valid;
  logic          [ SERVICE_W-1:0]             commit_stage_service;
  logic                                       commit_stage_visit;
  site_rewrite_t                              site_rewrite;
  logic          [     SITES-1:0][ PRIOS-1:0] site_work;
  logic          [     SITES-1:0]             site_frames;
  logic          [     SITES-1:0][ PRIOS-1:0] site_owed_work;
  logic          [     PORTS-1:0][ PRIOS-1:0] port_others;
  logic          [     PORTS-1:0][ PRIOS-1:0] port_held_keep;
  logic          [     PORTS-1:0][ PRIOS-1:0] port_held_clear;
  logic                                       held_site_ok;
  logic                                       held_service_ok;

  always #5 clk = !clk;

  bqt_sched_elig #(
      .CFG       (CFG),
      .enq_note_t(bqt_enq_note_t)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .nonempty            (nonempty),
      .service_pir_ok      (service_pir_ok),
      .service_owed        (service_owed),
      .site_pir_ok         (site_pir_ok),
      .prio_map            (prio_map),
      .port_first          (port_first),
      .port_last           (port_last),
      .enq_note            (enq_note),
      .parent_read         (parent_read),
      .parent_read_addr    (parent_read_addr),
      .parent_rdata        (parent_rdata),
      .sweep_addr          (sweep_addr),
      .sweep_stall         (sweep_stall),
      .sweep_rdata         (sweep_rdata),
      .queue_stage_valid   (queue_stage_valid),
      .queue_stage_service (queue_stage_service),
      .commit_stage_valid  (commit_stage_valid),
      .commit_stage_service(commit_stage_service),
      .commit_stage_visit  (commit_stage_visit),
      .site_rewrite        (site_rewrite),
      .site_work           (site_work),
      .site_frames         (site_frames),
      .site_owed_work      (site_owed_work),
      .port_others         (port_others),
      .port_held_keep      (port_held_keep),
      .port_held_clear     (port_held_clear),
      .held_site_ok        (held_site_ok),
      .held_service_ok     (held_service_ok)
  );

  // ==========================================================================
  // Queue, shaper and parent state
  // ==========================================================================

  int                  frames_in            [    QUEUES];
  int                  clear_queue          [         $];
  longint              clear_when           [         $];
  logic   [QUEUES-1:0] shown_1;
  logic   [QUEUES-1:0] shown_2;
  int                  parent               [  SERVICES];
  int                  active               [    ACTIVE];
  int                  busy                 [BUSY_SITES];
  int                  service_wraps        [  SERVICES];
  longint              port_last_q          [     PORTS];
  longint              site_last_q          [     SITES];
  longint              last_q;
  int                  frames_total;
  bit                  init_plan;
  bit                  enq_valid_plan;
  int                  enq_queue_plan;
  bit                  stall_plan;
  bit                  parent_write;
  int                  parent_write_service;
  int                  parent_write_site;

  // Decision stages. A decision with found clear is a miss, which rewrites
  // its site without a served service.
  typedef struct {
    bit                    valid;
    int                    port;
    int                    site;
    bit                    found;
    int                    service;
    logic [SVC_QUEUES-1:0] vector;
    logic [PRIOS-1:0]      others_work;
    bit                    others_any;
    logic [PRIOS-1:0]      work;
    logic [PRIOS-1:0]      service_only;
    bit                    frames;
    logic [PRIOS-1:0]      sets_c1;
    logic [PRIOS-1:0]      clearable;
    bit                    drop_service;
    bit                    drop_site;
    bit                    visit;
  } decision_t;

  decision_t                        stage_q;
  decision_t                        stage_c1;
  decision_t                        stage_c2;
  decision_t                        stage_c3;
  decision_t                        stage_c4;

  // ==========================================================================
  // Model
  // ==========================================================================

  logic      [SITES-1:0][PRIOS-1:0] model_work;
  logic      [SITES-1:0]            model_frames;
  logic      [SITES-1:0][PRIOS-1:0] model_owed;
  logic      [PORTS-1:0][PRIOS-1:0] model_others;
  logic      [PORTS-1:0][PRIOS-1:0] model_keep;
  logic      [PORTS-1:0][PRIOS-1:0] model_clear;
  int                               model_word;
  string                            cause              [SITES];

  // Reads of the cycle before, landing in this one
  bit                               sweep_landing;
  int                               sweep_word_read;
  int                               lane_site          [LANES];
  bit                               lane_left_out      [LANES];
  logic      [PRIOS-1:0]            lane_work          [LANES];
  bit                               lane_frame         [LANES];
  bit                               lane_owed_left_out [LANES];
  logic      [PRIOS-1:0]            lane_owed          [LANES];
  bit                               enq_landing;
  int                               enq_service;
  int                               enq_prio;
  int                               enq_site;

  // Parent RAM outputs for the next cycle
  bit                               parent_answer;
  int                               parent_answer_site;
  bit                               sweep_answer;
  int                               sweep_answer_site  [LANES];

  // Work that no rule has set since each of the last wraps, oldest first
  typedef struct {
    logic [SITES-1:0][PRIOS-1:0] work;
    logic [SITES-1:0]            frames;
    logic [SITES-1:0][PRIOS-1:0] owed;
  } missing_t;

  missing_t                         missing            [$];
  logic      [SITES-1:0][PRIOS-1:0] truth_work;
  logic      [SITES-1:0]            truth_frames;
  logic      [SITES-1:0][PRIOS-1:0] truth_owed;
  bit                               wrapped;
  bit                               lag_due;

  longint                           cycle;
  int                               errors;
  int                               enq_work_new;
  int                               enq_frame_new;
  int                               enq_unshaped;
  int                               enq_in_decision;
  int                               enq_shaped_site;
  int                               sweep_new;
  int                               sweep_left_out;
  int                               site_emptied;
  int                               work_cleared;
  int                               misses;
  int                               rewrites;
  int                               correction_clears;
  int                               correction_kept;
  int                               held_clear_cases;
  int                               stalls;
  int                               parent_moves;
  int                               loaded_moves;
  int                               lag_checks;
  int                               passes;
  int                               owed_sweep_new;
  int                               owed_cleared;
  int                               owed_c3_reads;
  int                               owed_c3_mattered;
  int                               owed_enq_held;
  int                               owed_sets_kept;
  int                               rereads;
  int                               rereads_owed;

  task automatic fail(string text);
    errors++;
    $error("tb_elig cycle %0d: %s", cycle, text);
    if (errors >= MAX_ERRORS) $fatal(1, "tb_elig: %0d errors", errors);
  endtask

  // Priorities of the non-empty queues of a vector under a priority map
  function automatic logic [PRIOS-1:0] prios_of(logic [SVC_QUEUES-1:0] queues,
                                                logic [SVC_QUEUES-1:0][PRIO_W-1:0] map);
    logic [PRIOS-1:0] prios = '0;
    foreach (queues[k]) if (queues[k]) prios[int'(map[k])] = 1'b1;
    return prios;
  endfunction

  function automatic logic [SVC_QUEUES-1:0] queues_of(logic [QUEUES-1:0] shown, int service);
    return shown[service*SVC_QUEUES+:SVC_QUEUES];
  endfunction

  // Services whose decision is in Q, C1 or C2 this cycle
  function automatic bit in_decision(int service);
    return (stage_q.valid && stage_q.found && stage_q.service == service) ||
        (stage_c1.valid && stage_c1.found && stage_c1.service == service) ||
        (stage_c2.valid && stage_c2.found && stage_c2.service == service);
  endfunction

  // A visit's service word is read again in C4 in place of the sweep's word
  function automatic bit rereading();
    return stage_c4.valid && stage_c4.found && stage_c4.visit;
  endfunction

  function automatic int read_word();
    return rereading() ? stage_c4.service / LANES : model_word;
  endfunction

  function automatic bit in_flight(int service);
    return in_decision(service) ||
        (stage_c3.valid && stage_c3.found && stage_c3.service == service);
  endfunction

  function automatic bit service_in_pool(int service, int count);
    for (int i = 0; i < count; i++) if (active[i] == service) return 1'b1;
    return 1'b0;
  endfunction

  task automatic reached(string name, int count, int least);
    if (count < least) fail($sformatf("only %0d %s, at least %0d needed", count, name, least));
  endtask

  function automatic bit port_holds(int port, int site);
    return site >= int'(port_first[port]) && site <= int'(port_last[port]);
  endfunction

  // ==========================================================================
  // Configuration of a phase
  // ==========================================================================

  task automatic new_phase();
    int next;

    foreach (prio_map[k]) prio_map[k] = PRIO_W'($urandom_range(PRIOS - 1));

    // Ranges in site order, some ports left empty
    next = 0;
    for (int port = 0; port < PORTS; port++) begin
      int length;
      length = ($urandom_range(5) == 0) ? 0 : $urandom_range(2 * SITES / PORTS, 1);
      if (port == PORTS - 1) length = SITES - next;
      if (next + length > SITES) length = SITES - next;
      if (length == 0) begin
        port_first[port] = SITE_W'(1);
        port_last[port]  = SITE_W'(0);
      end else begin
        port_first[port] = SITE_W'(next);
        port_last[port]  = SITE_W'(next + length - 1);
      end
      next += length;
    end

    foreach (busy[i]) busy[i] = $urandom_range(SITES - 1);
  endtask

  // ==========================================================================
  // Stimulus of a cycle
  // ==========================================================================

  function automatic int pick_enqueue_service();
    int choice = $urandom_range(99);
    int pool[$];

    if (choice < 8) begin
      if (stage_q.valid && stage_q.found) pool.push_back(stage_q.service);
      if (stage_c1.valid && stage_c1.found) pool.push_back(stage_c1.service);
      if (stage_c2.valid && stage_c2.found) pool.push_back(stage_c2.service);
    end else if (choice < 50) begin
      foreach (active[i]) if (!model_frames[parent[active[i]]]) pool.push_back(active[i]);
    end
    if (pool.size() == 0) return active[$urandom_range(ACTIVE-1)];
    return pool[$urandom_range(pool.size()-1)];
  endfunction

  task automatic plan_enqueue();
    int service;
    bit sibling;
    int chance;

    // A sibling of the service in C1, in a priority that only that service
    // provided, so that the correction must keep the bit
    sibling = stage_c1.valid && stage_c1.found && stage_c1.service_only != '0 &&
        $urandom_range(99) < SIBLING_PERCENT;
    chance = sibling ? 100 : (frames_total < FRAMES_TARGET) ? 40 : 8;

    enq_valid_plan = init_done && $urandom_range(99) < chance;
    if (!enq_valid_plan) return;
    service = pick_enqueue_service();
    enq_queue_plan = service * SVC_QUEUES + $urandom_range(SVC_QUEUES - 1);

    if (sibling) begin
      int siblings[$];
      int queues  [$];
      foreach (active[i]) begin
        if (parent[active[i]] == stage_c1.site && active[i] != stage_c1.service) begin
          siblings.push_back(active[i]);
        end
      end
      foreach (prio_map[k]) if (stage_c1.service_only[prio_map[k]]) queues.push_back(k);
      if (siblings.size() != 0) begin
        service = siblings[$urandom_range(siblings.size()-1)];
        enq_queue_plan = service * SVC_QUEUES + queues[$urandom_range(queues.size()-1)];
      end
    end
    frames_in[enq_queue_plan]++;
    frames_total++;
    nonempty[enq_queue_plan] = 1'b1;
  endtask

  // Other services of the site in Q, and the site of a miss without any
  // served service
  task automatic take_others(inout decision_t decision);
    decision.others_work = '0;
    decision.others_any  = 1'b0;
    foreach (active[i]) begin
      int service = active[i];
      logic [SVC_QUEUES-1:0] queues;
      if (parent[service] != decision.site) continue;
      if (decision.found && service == decision.service) continue;
      queues = queues_of(nonempty, service);
      if (service_pir_ok[service]) decision.others_work |= prios_of(queues, prio_map);
      if (queues != '0) decision.others_any = 1'b1;
    end
  endtask

  // A service with frames in V1 whose last decision is far enough back
  function automatic bit decidable(int service);
    return queues_of(shown_2, service) != '0 &&
        passes - service_wraps[service] >= DECISION_WRAPS;
  endfunction

  function automatic int port_of(int site);
    for (int p = 0; p < PORTS; p++) if (port_holds(p, site)) return p;
    return -1;
  endfunction

  function automatic bit owes_work(int service);
    return service_owed[service] && service_pir_ok[service] && queues_of(nonempty, service) != '0;
  endfunction

  // A service that can be served now, and whose word the sweep reads in C3
  // or reads a sibling that owes work in Q, unless it stalls; -1 for none
  function automatic int aimed_service();
    int c3_word = (model_word + 3) % WORDS;
    int owing[$];
    int pool[$];

    foreach (active[i]) begin
      if (active[i] / LANES == model_word && owes_work(active[i])) owing.push_back(active[i]);
    end
    foreach (active[i]) begin
      int service = active[i];
      int site = parent[service];
      int port = port_of(site);
      bit sibling = 1'b0;
      foreach (owing[k]) if (owing[k] != service && parent[owing[k]] == site) sibling = 1'b1;
      if (port < 0 || !decidable(service) || !(sibling || service / LANES == c3_word)) continue;
      if (cycle - port_last_q[port] >= PORT_GAP && cycle - site_last_q[site] >= PORT_GAP)
        pool.push_back(service);
    end
    if (pool.size() == 0) return -1;
    return pool[$urandom_range(pool.size()-1)];
  endfunction

  task automatic plan_decision();
    int ports[$];
    int sites[$];
    int services[$];
    int port;
    int aimed;
    decision_t decision;

    stage_q = '{default: 0};
    if (!init_done || cycle - last_q < 2 || $urandom_range(99) >= 45) return;
    for (int p = 0; p < PORTS; p++) begin
      if (port_first[p] <= port_last[p] && cycle - port_last_q[p] >= PORT_GAP) ports.push_back(p);
    end
    if (ports.size() == 0) return;
    port  = ports[$urandom_range(ports.size()-1)];
    aimed = ($urandom_range(99) < AIM_PERCENT) ? aimed_service() : -1;
    if (aimed >= 0) port = port_of(parent[aimed]);

    // Mostly a site with a service that can be served, sometimes any site
    // of the range
    foreach (active[i]) begin
      int service = active[i];
      int site = parent[service];
      if (port_holds(port, site) && decidable(service) && cycle - site_last_q[site] >= PORT_GAP)
        sites.push_back(site);
    end
    decision = '{default: 0};
    decision.valid = 1'b1;
    decision.port = port;
    if (aimed >= 0) begin
      decision.site = parent[aimed];
    end else if ($urandom_range(99) >= MISS_PERCENT) begin
      if (sites.size() == 0) return;
      decision.site = sites[$urandom_range(sites.size()-1)];
    end else begin
      decision.site = $urandom_range(int'(port_last[port]), int'(port_first[port]));
    end
    if (cycle - site_last_q[decision.site] < PORT_GAP) return;

    foreach (active[i]) begin
      if (parent[active[i]] == decision.site && decidable(active[i])) services.push_back(active[i]);
    end
    if (services.size() != 0) begin
      decision.found = 1'b1;
      decision.service = (aimed >= 0) ? aimed : services[$urandom_range(services.size()-1)];
      decision.vector = queues_of(shown_2, decision.service);
      service_wraps[decision.service] = passes;
    end
    take_others(decision);
    decision.visit = decision.found && $urandom_range(99) < VISIT_PERCENT;
    last_q = cycle;
    port_last_q[port] = cycle;
    site_last_q[decision.site] = cycle;
    stage_q = decision;
  endtask

  // Pop, charge and site rewrite in C1
  task automatic commit_c1();
    logic [SVC_QUEUES-1:0] after;
    logic [PRIOS-1:0] served;
    int picks[$];
    int queue;

    if (!stage_c1.valid) return;
    if (!stage_c1.found) begin
      stage_c1.work         = stage_c1.others_work;
      stage_c1.service_only = '0;
      stage_c1.frames       = stage_c1.others_any;
      return;
    end

    after = stage_c1.vector;
    foreach (after[k]) if (after[k]) picks.push_back(k);
    if ($urandom_range(9) != 0) begin
      queue = stage_c1.service * SVC_QUEUES + picks[$urandom_range(picks.size()-1)];
      if (frames_in[queue] == 0) $fatal(1, "tb_elig: pop of the empty queue %0d", queue);
      if (frames_in[queue] == 1) begin
        after[queue%SVC_QUEUES] = 1'b0;
        clear_queue.push_back(queue);
        clear_when.push_back(cycle + 2);
      end
      frames_in[queue]--;
      frames_total--;
      stage_c1.drop_service = $urandom_range(9) < 4;
      stage_c1.drop_site    = $urandom_range(9) < 3;
    end

    served                = prios_of(after, prio_map);
    stage_c1.work         = stage_c1.others_work | (service_pir_ok[stage_c1.service] ? served : '0);
    stage_c1.service_only = served & ~stage_c1.others_work;
    stage_c1.frames       = stage_c1.others_any || after != '0;
  endtask

  task automatic step_state();
    shown_2  = shown_1;
    shown_1  = nonempty;

    stage_c4 = stage_c3;
    stage_c3 = stage_c2;
    stage_c2 = stage_c1;
    stage_c1 = stage_q;

    // Pops that emptied a queue, shown two cycles later
    for (int i = clear_queue.size() - 1; i >= 0; i--) begin
      if (clear_when[i] == cycle) begin
        if (frames_in[clear_queue[i]] == 0) nonempty[clear_queue[i]] = 1'b0;
        clear_queue.delete(i);
        clear_when.delete(i);
      end
    end

    // Charges of the decision in C3, and refreshes
    if (stage_c3.valid && stage_c3.found) begin
      if (stage_c3.drop_service) service_pir_ok[stage_c3.service] = 1'b0;
      if (stage_c3.drop_site) site_pir_ok[stage_c3.site] = 1'b0;
    end
    if ($urandom_range(3) == 0) service_pir_ok[active[$urandom_range(ACTIVE-1)]] = 1'b1;
    if ($urandom_range(3) == 0) site_pir_ok[busy[$urandom_range(BUSY_SITES-1)]] = 1'b1;

    // Owed turns
    if ($urandom_range(99) < OWED_FLIP_PERCENT) begin
      int service = ($urandom_range(9) == 0) ? $urandom_range(SERVICES - 1) :
          active[$urandom_range(ACTIVE-1)];
      service_owed[service] = !service_owed[service];
    end
    if (stage_c2.valid && stage_c2.found && $urandom_range(99) < OWED_C2_PERCENT)
      service_owed[stage_c2.service] = $urandom_range(99) < OWED_PERCENT;
    if (stage_c3.valid && stage_c3.found && $urandom_range(99) < OWED_C3_PERCENT)
      service_owed[stage_c3.service] = $urandom_range(99) < OWED_PERCENT;

    if (init_done && cycle % PHASE == 0) new_phase();

    commit_c1();
    plan_decision();
    plan_enqueue();

    // Register accesses to the parent table
    stall_plan   = init_done && $urandom_range(39) == 0;
    parent_write = 1'b0;
    if (stall_plan && $urandom_range(1) == 0) begin
      int service = active[$urandom_range(ACTIVE-1)];
      if (!in_flight(service)) begin
        parent_write = 1'b1;
        parent_write_service = service;
        parent_write_site = ($urandom_range(3) == 0) ? $urandom_range(SITES - 1) :
            busy[$urandom_range(BUSY_SITES-1)];
      end
    end
  endtask

  task automatic drive();
    init_done      = init_plan;
    sweep_stall    = stall_plan;

    enq_note       = '0;
    enq_note.valid = enq_valid_plan;
    enq_note.queue = enq_valid_plan ? QUEUE_W'(enq_queue_plan) : QUEUE_W'($urandom);

    // Outputs of the parent RAM, unrelated values when nothing was read
    parent_rdata   = parent_answer ? SITE_W'(parent_answer_site) : SITE_W'($urandom);
    for (int i = 0; i < LANES; i++) begin
      sweep_rdata[i] = sweep_answer ? SITE_W'(sweep_answer_site[i]) : SITE_W'($urandom);
    end

    queue_stage_valid = stage_q.valid && stage_q.found;
    queue_stage_service = queue_stage_valid ? SERVICE_W'(stage_q.service) : SERVICE_W'($urandom);
    commit_stage_valid = stage_c1.valid && stage_c1.found;
    commit_stage_service = commit_stage_valid ? SERVICE_W'(stage_c1.service) : SERVICE_W'($urandom);
    commit_stage_visit = commit_stage_valid ? stage_c1.visit : 1'($urandom);
    site_rewrite = site_rewrite_t'({$urandom, $urandom});
    site_rewrite.valid = stage_c1.valid;
    if (stage_c1.valid) begin
      site_rewrite.site          = SITE_W'(stage_c1.site);
      site_rewrite.work          = stage_c1.work;
      site_rewrite.service_valid = stage_c1.found;
      site_rewrite.service       = SERVICE_W'(stage_c1.service);
      site_rewrite.service_only  = stage_c1.service_only;
      site_rewrite.frames        = stage_c1.frames;
    end
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic compare_sites(string name, logic [SITES-1:0][PRIOS-1:0] value,
                               logic [SITES-1:0][PRIOS-1:0] expected, inout int shown);
    int limit = shown + 4;

    if (value === expected) return;
    for (int s = 0; s < SITES && shown < limit; s++) begin
      if (value[s] !== expected[s]) begin
        fail($sformatf(
             "site %0d %s %b, expected %b (%s)", s, name, value[s], expected[s], cause[s]));
        shown++;
      end
    end
  endtask

  task automatic check_bitmaps();
    int shown = 0;

    compare_sites("work", site_work, model_work, shown);
    compare_sites("owed work", site_owed_work, model_owed, shown);
    if (site_frames !== model_frames) begin
      for (int s = 0; s < SITES && shown < 12; s++) begin
        if (site_frames[s] !== model_frames[s]) begin
          fail($sformatf(
               "site %0d frame bit %b, expected %b (%s)",
               s,
               site_frames[s],
               model_frames[s],
               cause[s]
               ));
          shown++;
        end
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (port_others[p] !== model_others[p] || port_held_keep[p] !== model_keep[p] ||
          port_held_clear[p] !== model_clear[p]) begin
        fail($sformatf(
             "port %0d others %b keep %b clear %b, expected %b %b %b",
             p,
             port_others[p],
             port_held_keep[p],
             port_held_clear[p],
             model_others[p],
             model_keep[p],
             model_clear[p]
             ));
      end
    end
  endtask

  // Work of the pool against the bitmaps, over whole sweep passes
  task automatic check_truth();
    missing_t now;

    truth_work   = '0;
    truth_frames = '0;
    truth_owed   = '0;
    foreach (active[i]) begin
      logic [SVC_QUEUES-1:0] queues = queues_of(nonempty, active[i]);
      int site = parent[active[i]];
      if (queues == '0) continue;
      truth_frames[site] = 1'b1;
      if (!service_pir_ok[active[i]]) continue;
      truth_work[site] |= prios_of(queues, prio_map);
      if (service_owed[active[i]]) truth_owed[site] |= prios_of(queues, prio_map);
    end
    now.work   = truth_work & ~site_work;
    now.frames = truth_frames & ~site_frames;
    now.owed   = truth_owed & ~site_owed_work;
    foreach (missing[k]) begin
      missing[k].work &= now.work;
      missing[k].frames &= now.frames;
      missing[k].owed &= now.owed;
    end

    // The last read of a pass shows one cycle after the wrap is seen
    if (lag_due && missing.size() > MAX_PASSES) begin
      lag_checks++;
      for (int s = 0; s < SITES; s++) begin
        if (missing[0].work[s] != '0) begin
          fail($sformatf("site %0d work %b missing for %0d passes", s, missing[0].work[s],
                         MAX_PASSES));
        end
        if (missing[0].frames[s]) begin
          fail($sformatf("site %0d frame bit missing for %0d passes", s, MAX_PASSES));
        end
        if (missing[0].owed[s] != '0) begin
          fail($sformatf("site %0d owed work %b missing for %0d passes", s, missing[0].owed[s],
                         MAX_PASSES));
        end
      end
      void'(missing.pop_front());
    end
    lag_due = wrapped;
    if (wrapped) missing.push_back(now);
  endtask

  task automatic check_outputs();
    bit site_ok;
    bit service_ok;

    if (parent_read !== (init_done && enq_note.valid)) begin
      fail($sformatf("parent read %b with enqueue note %b", parent_read, enq_note.valid));
    end
    if (enq_note.valid && int'(parent_read_addr) != enq_queue_plan / SVC_QUEUES) begin
      fail($sformatf("parent read of service %0d for queue %0d", parent_read_addr, enq_queue_plan));
    end
    if (int'(sweep_addr) != read_word()) begin
      fail($sformatf("sweep reads word %0d, expected %0d", sweep_addr, read_word()));
    end
    site_ok    = stage_c3.valid && site_pir_ok[stage_c3.site];
    service_ok = stage_c3.valid && stage_c3.found && service_pir_ok[stage_c3.service];
    if (held_site_ok !== site_ok || held_service_ok !== service_ok) begin
      fail($sformatf(
           "held conformance %b %b, expected %b %b",
           held_site_ok,
           held_service_ok,
           site_ok,
           service_ok
           ));
    end
  endtask

  // ==========================================================================
  // Model step
  // ==========================================================================

  task automatic model_step();
    logic [SITES-1:0][PRIOS-1:0] sets;
    logic [SITES-1:0]            frame_sets;
    logic [SITES-1:0][PRIOS-1:0] work_next;
    logic [SITES-1:0]            frames_next;
    logic [SITES-1:0][PRIOS-1:0] owed_sets;
    logic [SITES-1:0][PRIOS-1:0] owed_next;
    logic [PRIOS-1:0]            owed_c3;
    int                          owed_c3_site;
    logic [PRIOS-1:0]            work_c2;
    logic [PRIOS-1:0]            kept;

    sets       = '0;
    frame_sets = '0;
    owed_sets  = '0;
    owed_c3    = '0;
    for (int s = 0; s < SITES; s++) cause[s] = "held";

    // Sweep lanes read in the cycle before
    if (sweep_landing) begin
      for (int i = 0; i < LANES; i++) begin
        int site = lane_site[i];

        // Owed work of the service in C3, which only that exclusion holds back
        if (lane_owed_left_out[i] && !lane_left_out[i] && lane_owed[i] != '0) begin
          owed_c3_reads++;
          owed_c3      = lane_owed[i];
          owed_c3_site = site;
        end
        if (!lane_owed_left_out[i]) begin
          if ((lane_owed[i] & ~model_owed[site] & ~owed_sets[site]) != '0) owed_sweep_new++;
          owed_sets[site] |= lane_owed[i];
        end

        if (lane_left_out[i]) continue;
        if ((lane_work[i] & ~model_work[site] & ~sets[site]) != '0) sweep_new++;
        sets[site] |= lane_work[i];
        frame_sets[site] |= lane_frame[i];
        if (lane_work[i] != '0 || lane_frame[i]) begin
          cause[site] = $sformatf("sweep of word %0d", sweep_word_read);
        end
      end
    end

    // Enqueue noted in the cycle before, unless its service is in decision
    if (enq_landing) begin
      if (in_decision(enq_service)) begin
        enq_in_decision++;
      end else begin
        if (!model_frames[enq_site] && !frame_sets[enq_site]) enq_frame_new++;
        if (service_pir_ok[enq_service] && service_owed[enq_service] &&
            !model_owed[enq_site][enq_prio] && !owed_sets[enq_site][enq_prio])
          owed_enq_held++;
        if (!site_pir_ok[enq_site]) enq_shaped_site++;
        frame_sets[enq_site] = 1'b1;
        if (service_pir_ok[enq_service]) begin
          if (!model_work[enq_site][enq_prio] && !sets[enq_site][enq_prio]) enq_work_new++;
          sets[enq_site][enq_prio] = 1'b1;
        end else begin
          enq_unshaped++;
        end
        cause[enq_site] = $sformatf("enqueue to service %0d", enq_service);
      end
    end

    work_next   = model_work;
    frames_next = model_frames;
    owed_next   = model_owed;

    // Correction in C3
    if (stage_c3.valid && stage_c3.found) begin
      logic [PRIOS-1:0] lost;
      lost = service_pir_ok[stage_c3.service] ? '0 : stage_c3.clearable;
      if ((work_next[stage_c3.site] & lost) != '0) correction_clears++;
      work_next[stage_c3.site] &= ~lost;
      cause[stage_c3.site] = $sformatf("correction of service %0d", stage_c3.service);
    end

    // Rewrite in C1
    if (stage_c1.valid) begin
      rewrites++;
      if (!stage_c1.found) misses++;
      if (model_frames[stage_c1.site] && !stage_c1.frames) site_emptied++;
      if ((model_work[stage_c1.site] & ~stage_c1.work) != '0) work_cleared++;
      if (model_owed[stage_c1.site] != '0) owed_cleared++;
      if (owed_sets[stage_c1.site] != '0) owed_sets_kept++;
      owed_next[stage_c1.site] = '0;
      // The commit clears the site's owed work, so the wait of its bits
      // starts again
      foreach (missing[k]) missing[k].owed[stage_c1.site] = '0;
      stage_c1.sets_c1 = sets[stage_c1.site];
      work_next[stage_c1.site] = stage_c1.work;
      frames_next[stage_c1.site] = stage_c1.frames;
      cause[stage_c1.site] = $sformatf("rewrite by service %0d", stage_c1.service);
    end

    // Bits that the correction may clear, fixed in C2
    work_c2 = '0;
    if (stage_c2.valid) begin
      work_c2 = model_work[stage_c2.site] | sets[stage_c2.site];
      stage_c2.clearable = stage_c2.found ?
          stage_c2.service_only & ~(stage_c2.sets_c1 | sets[stage_c2.site]) : '0;
      kept = stage_c2.service_only & (stage_c2.sets_c1 | sets[stage_c2.site]);
      if (stage_c2.found && kept != '0) correction_kept++;
    end

    // Port vectors
    for (int p = 0; p < PORTS; p++) begin
      model_others[p] = '0;
      model_keep[p]   = '0;
      model_clear[p]  = '0;
      for (int s = int'(port_first[p]); s <= int'(port_last[p]) && s < SITES; s++) begin
        if (site_pir_ok[s] && !(stage_c2.valid && stage_c2.site == s))
          model_others[p] |= model_work[s];
      end
      if (stage_c2.valid && port_holds(p, stage_c2.site)) begin
        model_keep[p]  = work_c2 & ~stage_c2.clearable;
        model_clear[p] = work_c2 & stage_c2.clearable;
        if (model_clear[p] != '0) held_clear_cases++;
      end
    end

    model_work = work_next | sets;
    model_frames = frames_next | frame_sets;
    model_owed = owed_next | owed_sets;
    if ((owed_c3 & ~model_owed[owed_c3_site]) != '0) owed_c3_mattered++;

    // Sweep read of this cycle
    sweep_landing = init_done && !sweep_stall;
    wrapped = 1'b0;
    if (sweep_landing) begin
      sweep_word_read = read_word();
      for (int i = 0; i < LANES; i++) begin
        int service = sweep_word_read * LANES + i;
        logic [SVC_QUEUES-1:0] queues = queues_of(nonempty, service);
        lane_site[i]     = parent[service];
        lane_left_out[i] = in_decision(service);
        lane_work[i]     = service_pir_ok[service] ? prios_of(queues, prio_map) : '0;
        lane_frame[i]    = queues != '0;
        lane_owed[i]     = service_owed[service] ? lane_work[i] : '0;
        lane_owed_left_out[i] = in_flight(service);
        if (lane_left_out[i] && queues != '0) sweep_left_out++;
        if (rereading() && lane_owed[i] != '0 && service == stage_c4.service) rereads_owed++;
      end
      if (rereading()) begin
        rereads++;
      end else if (model_word == WORDS - 1) begin
        model_word = 0;
        wrapped    = 1'b1;
        passes++;
      end else begin
        model_word++;
      end
    end
    if (sweep_stall) stalls++;

    // Enqueue noted in this cycle
    enq_landing = enq_note.valid;
    if (enq_landing) begin
      enq_service = enq_queue_plan / SVC_QUEUES;
      enq_prio    = int'(prio_map[enq_queue_plan%SVC_QUEUES]);
      enq_site    = parent[enq_service];
    end

    // Parent RAM outputs, from the addresses that the unit presents
    parent_answer = parent_read;
    if (parent_read) parent_answer_site = parent[int'(parent_read_addr)];
    sweep_answer = init_done && !sweep_stall;
    for (int i = 0; i < LANES; i++) begin
      sweep_answer_site[i] = parent[int'(sweep_addr)*LANES+i];
    end

    if (parent_write) begin
      if (parent[parent_write_service] != parent_write_site &&
          queues_of(nonempty, parent_write_service) != '0)
        loaded_moves++;
      parent[parent_write_service] = parent_write_site;
      parent_moves++;
    end
  endtask

  // ==========================================================================
  // Cycle step
  // ==========================================================================

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "tb_elig: watchdog expired at cycle %0d", cycle);
    if (rst_n) begin
      check_bitmaps();
      if (init_done) check_truth();
    end
    if (rst_n) step_state();
    drive();
    #1;
    if (rst_n) begin
      check_outputs();
      model_step();
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    rst_n            = 1'b0;
    init_done        = 1'b0;
    init_plan        = 1'b0;
    nonempty         = '0;
    service_pir_ok   = '0;
    service_owed     = '0;
    site_pir_ok      = '0;
    prio_map         = '0;
    port_first       = '0;
    port_last        = '0;
    model_work       = '0;
    model_frames     = '0;
    model_owed       = '0;
    model_others     = '0;
    model_keep       = '0;
    model_clear      = '0;
    model_word       = 0;
    shown_1          = '0;
    shown_2          = '0;
    stage_q          = '{default: 0};
    stage_c1         = '{default: 0};
    stage_c2         = '{default: 0};
    stage_c3         = '{default: 0};
    stage_c4         = '{default: 0};
    last_q           = -100;
    lag_due          = 1'b0;
    missing.delete();
    foreach (frames_in[q]) frames_in[q] = 0;
    foreach (cause[s]) cause[s] = "reset";
    foreach (service_wraps[v]) service_wraps[v] = -DECISION_WRAPS;
    foreach (port_last_q[p]) port_last_q[p] = -PORT_GAP;
    foreach (site_last_q[s]) site_last_q[s] = -PORT_GAP;

    // Placement of the pool, conformance of every node
    new_phase();
    foreach (parent[v]) parent[v] = $urandom_range(SITES - 1);
    foreach (active[i]) begin
      int service;
      do service = $urandom_range(SERVICES - 1); while (service_in_pool(service, i));
      active[i] = service;
      parent[service] = busy[$urandom_range(BUSY_SITES-1)];
    end
    foreach (service_pir_ok[v]) service_pir_ok[v] = $urandom_range(3) != 0;
    foreach (site_pir_ok[s]) site_pir_ok[s] = $urandom_range(3) != 0;
    foreach (service_owed[v]) service_owed[v] = $urandom_range(99) < OWED_PERCENT;

    repeat (5) tick();
    rst_n = 1'b1;
    repeat (INIT_CYCLES) tick();
    init_plan = 1'b1;
    repeat (CYCLES) tick();

    // The run must have reached its cases
    reached("enqueues that set a clear work bit", enq_work_new, MIN_ENQ_WORK_NEW);
    reached("enqueues that set a clear frame bit", enq_frame_new, MIN_ENQ_FRAME_NEW);
    reached("enqueues of services that do not conform", enq_unshaped, MIN_ENQ_UNSHAPED);
    reached("enqueues to services in decision", enq_in_decision, MIN_ENQ_IN_DECISION);
    reached("enqueues to shaped-out sites", enq_shaped_site, MIN_ENQ_SHAPED_SITE);
    reached("sweep lanes that set a clear bit", sweep_new, MIN_SWEEP_NEW);
    reached("sweep lanes with work left out", sweep_left_out, MIN_SWEEP_LEFT_OUT);
    reached("commits that emptied a site", site_emptied, MIN_SITE_EMPTIED);
    reached("rewrites that cleared work", work_cleared, MIN_WORK_CLEARED);
    reached("misses", misses, MIN_MISSES);
    reached("corrections that cleared work", correction_clears, MIN_CORRECTION_CLEARS);
    reached("correction bits kept by a set", correction_kept, MIN_CORRECTION_KEPT);
    reached("held vectors with bits to clear", held_clear_cases, MIN_HELD_CLEAR);
    reached("stalled sweep cycles", stalls, MIN_STALLS);
    reached("parent moves of services with frames", loaded_moves, MIN_LOADED_MOVES);
    reached("lag checks over whole passes", lag_checks, MIN_LAG_CHECKS);
    reached("sweep lanes that set a clear owed-work bit", owed_sweep_new, MIN_OWED_SWEEP_NEW);
    reached("rewrites that cleared owed work", owed_cleared, MIN_OWED_CLEARED);
    reached("owed work held back in C3", owed_c3_mattered, MIN_OWED_C3_HELD);
    reached("enqueues that set no owed work", owed_enq_held, MIN_OWED_ENQ_HELD);
    reached("owed-work sets added to a rewrite", owed_sets_kept, MIN_OWED_SETS_KEPT);
    reached("re-reads of a visited service's word", rereads, MIN_REREADS);
    reached("re-reads that set the visited service's owed work", rereads_owed, MIN_REREADS_OWED);

    $display("tb_elig: %0d cycles, %0d sweep passes, %0d lag checks, %0d rewrites, %0d misses",
             cycle, passes, lag_checks, rewrites, misses);
    $display("tb_elig: %0d parent moves, %0d of services with frames", parent_moves, loaded_moves);
    $display("tb_elig: enqueues setting %0d work and %0d frame bits, %0d not conforming,",
             enq_work_new, enq_frame_new, enq_unshaped);
    $display("tb_elig: %0d in decision, %0d to shaped-out sites", enq_in_decision, enq_shaped_site);
    $display("tb_elig: sweep setting %0d bits, %0d lanes left out, %0d stalled cycles", sweep_new,
             sweep_left_out, stalls);
    $display("tb_elig: %0d sites emptied, %0d rewrites clearing work", site_emptied, work_cleared);
    $display("tb_elig: %0d corrections clearing work, %0d bits kept by a set, %0d held clears",
             correction_clears, correction_kept, held_clear_cases);
    $display("tb_elig: owed work set by %0d sweep lanes, cleared by %0d rewrites,", owed_sweep_new,
             owed_cleared);
    $display("tb_elig: held back in C3 in %0d of %0d reads, %0d sets added to a rewrite,",
             owed_c3_mattered, owed_c3_reads, owed_sets_kept);
    $display("tb_elig: %0d enqueues that would have set it", owed_enq_held);
    $display("tb_elig: %0d re-reads after visits, %0d setting the visited service's owed work",
             rereads, rereads_owed);
    $display("tb_elig: %0d errors", errors);
    if (errors != 0) $fatal(1, "tb_elig: %0d errors", errors);
    $display("tb_elig: PASSED");
    $finish;
  end

endmodule
