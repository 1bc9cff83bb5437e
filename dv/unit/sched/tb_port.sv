// ============================================================================
// tb_port.sv
// Scheduler port pick testbench with its own model
// ============================================================================

module tb;
  import bqt_pkg::*;
  import bqt_sched_pkg::*;

  // ==========================================================================
  // Sizes and schedule
  // ==========================================================================

  localparam bqt_cfg_t CFG = BQT_CFG_FULL;
  localparam int PORTS = CFG.ports;
  localparam int PRIOS = NUM_PRIOS;

  // Readiness limits, urgency horizon, rate window, cell size and the most
  // frame starts of a port in a window
  localparam int K = 3;
  localparam int L = 5;
  localparam int H = 16;
  localparam int W = 256;
  localparam int CELL_BYTES = 64;
  localparam int STARTS_MAX = W / 4;

  // Frame starts of all ports fill at most this many cycles of a window
  localparam int TRAFFIC_ROOM = W - 16;

  // A phase changes the port state with every port disabled, then waits three
  // windows so that the latest complete window holds the new credit pattern.
  localparam int SETTLE = 3 * W;
  localparam int ACTIVE = 1200;
  localparam int DONE_FIRST = 1;
  localparam int DONE_LAST = 5;
  localparam longint WATCHDOG = 64'd400_000;

  // Least counts of the cases a run must reach
  localparam int MIN_URGENT_PICKS = 500;
  localparam int MIN_READY_PICKS = 500;
  localparam int MIN_BOUNDARY_SLOTS = 200;
  localparam int MIN_IDLE_RATE_SLOTS = 200;
  localparam int MIN_RANK_PICKS = 300;
  localparam int MIN_TIE_PICKS = 300;
  localparam int MIN_NEAR_PICKS = 100;
  localparam int MIN_CHANGE_PICKS = 40;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic                                  clk = 1'b0;
  logic                                  rst_n;
  logic                                  init_done;
  logic          [ PORTS-1:0]            port_enable;
  logic          [ PORTS-1:0]            port_cir_ok;
  logic          [ PORTS-1:0]            port_pir_ok;
  logic          [ PORTS-1:0][PRIOS-1:0] pfc_pause;
  logic          [ PORTS-1:0]            credit_return;
  bqt_desc_pop_t                         desc_pop;
  logic          [ PORTS-1:0][PRIOS-1:0] port_others;
  logic          [ PORTS-1:0][PRIOS-1:0] port_held_keep;
  logic          [ PORTS-1:0][PRIOS-1:0] port_held_clear;
  logic                                  held_site_ok;
  logic                                  held_service_ok;
  logic                                  issue_valid;
  logic          [PORT_W-1:0]            issue_port;
  logic          [PRIO_W-1:0]            issue_prio;
  logic          [ LEN_W-1:0]            issue_length;
  logic                                  done_valid;
  logic          [PORT_W-1:0]            done_port;
  port_dec_t                             port_dec;

  always #1 clk = !clk;

  bqt_sched_port #(
      .CFG       (CFG),
      .desc_pop_t(bqt_desc_pop_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .port_enable    (port_enable),
      .port_cir_ok    (port_cir_ok),
      .port_pir_ok    (port_pir_ok),
      .pfc_pause      (pfc_pause),
      .credit_return  (credit_return),
      .desc_pop       (desc_pop),
      .port_others    (port_others),
      .port_held_keep (port_held_keep),
      .port_held_clear(port_held_clear),
      .held_site_ok   (held_site_ok),
      .held_service_ok(held_service_ok),
      .issue_valid    (issue_valid),
      .issue_port     (issue_port),
      .issue_prio     (issue_prio),
      .issue_length   (issue_length),
      .done_valid     (done_valid),
      .done_port      (done_port),
      .port_dec       (port_dec)
  );

  // ==========================================================================
  // Port state of the phase
  // ==========================================================================

  logic   [PORTS-1:0] enable_plan;
  int                 rate_plan         [PORTS];
  bit                 pulse_at          [PORTS]   [    W];
  int                 waiting_length    [PORTS]   [PRIOS];

  // Frame starts run on one paused priority of each port, so they move the
  // frame rates without touching the waiting counts of the readiness test
  bit                 traffic_on;
  bit                 traffic_changes;
  bit                 traffic_wires;
  int                 traffic_prio      [PORTS];
  int                 traffic_plan      [PORTS];
  int                 traffic_at        [    W];
  bit                 pop_pending;
  int                 pop_port;
  int                 pop_prio;
  int                 pop_length;

  // ==========================================================================
  // Model
  // ==========================================================================

  longint             cycle;
  int                 errors;
  bit                 flight            [PORTS];
  int                 done_at           [longint];
  bit                 slot_known;
  longint             slot_parity;
  int                 unpicked_run;
  bit                 urgent_started;
  bit                 ready_started;
  int                 urgent_pointer;
  int                 ready_pointer;

  // Frame starts by window, the last four windows kept
  longint             init_cycle;
  longint             count_window;
  longint             ring_window       [    4];
  int                 ring_starts       [    4]   [PORTS];

  int                 picks;
  int                 urgent_picks;
  int                 ready_picks;
  int                 boundary_slots;
  int                 idle_rate_slots;
  int                 rank_urgent_picks;
  int                 rank_ready_picks;
  int                 tie_picks;
  int                 near_picks;
  int                 change_picks;

  task automatic fail(string text);
    errors++;
    $error("tb_port cycle %0d: %s", cycle, text);
  endtask

  function automatic int cells_of(int length);
    return length <= CELL_BYTES ? 1 : (length + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  // Waiting descriptors and cells of a port in its priorities that are not paused
  function automatic int waiting_descs(int port);
    int count = 0;
    for (int prio = 0; prio < PRIOS; prio++) begin
      if (waiting_length[port][prio] != 0 && !pfc_pause[port][prio]) count++;
    end
    return count;
  endfunction

  function automatic int waiting_cells(int port);
    int count = 0;
    for (int prio = 0; prio < PRIOS; prio++) begin
      if (waiting_length[port][prio] != 0 && !pfc_pause[port][prio]) begin
        count += cells_of(waiting_length[port][prio]);
      end
    end
    return count;
  endfunction

  // Work of the other sites, and of the held site under its conformance
  function automatic bit has_work(int port);
    logic [PRIOS-1:0] open;
    open = ~pfc_pause[port];
    return (port_others[port] & open) != '0 ||
        (held_site_ok && ((port_held_keep[port] & open) != '0 ||
                          (held_service_ok && (port_held_clear[port] & open) != '0)));
  endfunction

  function automatic bit port_ready(int port);
    return init_done && port_enable[port] && port_pir_ok[port] && !flight[port] && has_work(port) &&
        waiting_descs(port) < K && waiting_cells(port) < L;
  endfunction

  // Urgent when the waiting cells c give c x W / H < r, kept in integers
  function automatic bit port_urgent(int port);
    return port_ready(port) && waiting_cells(port) * W < rate_plan[port] * H;
  endfunction

  function automatic int next_from(logic [PORTS-1:0] request, int pointer);
    for (int step = 0; step < PORTS; step++) begin
      if (request[(pointer+step)%PORTS]) return (pointer + step) % PORTS;
    end
    return -1;
  endfunction

  // Frame starts of a port in a complete window, none before the first
  function automatic int window_rate(longint window, int port);
    if (window < 0) return 0;
    if (ring_window[window%4] != window) begin
      $fatal(1, "tb_port: window %0d is no longer kept", window);
    end
    return ring_starts[window%4][port];
  endfunction

  // A port outranks another when its frame rate is above the other's rate
  // plus a quarter of it, rounded down
  function automatic bit outranks(longint window, int port, int other);
    int rate = window_rate(window, port);
    int below = window_rate(window, other);
    return rate > below + below / 4;
  endfunction

  // Ports of a group that no other port of the group outranks
  function automatic logic [PORTS-1:0] top_ranked(logic [PORTS-1:0] group, longint window);
    logic [PORTS-1:0] best;
    for (int port = 0; port < PORTS; port++) begin
      best[port] = group[port];
      for (int other = 0; other < PORTS; other++) begin
        if (group[other] && outranks(window, other, port)) best[port] = 0;
      end
    end
    return best;
  endfunction

  // Ports in the set with frame rates that differ
  function automatic bit rates_differ(logic [PORTS-1:0] ports, longint window);
    int first = -1;
    for (int port = 0; port < PORTS; port++) begin
      if (ports[port] && first < 0) first = port;
      else if (ports[port] && window_rate(window, port) != window_rate(window, first)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Count the frame start on the wires in the window of the cycle after it
  task automatic count_start();
    longint window;
    if (!init_done) return;
    window = (cycle - init_cycle) / W;
    if (window != count_window) begin
      count_window = window;
      ring_window[window%4] = window;
      for (int port = 0; port < PORTS; port++) ring_starts[window%4][port] = 0;
    end
    if (desc_pop.valid) ring_starts[window%4][desc_pop.port]++;
  endtask

  // The inputs on the wires are those of the cycle before, which made the
  // decision now shown on port_dec
  task automatic check_pick();
    logic   [PORTS-1:0] ready;
    logic   [PORTS-1:0] urgent;
    logic   [PORTS-1:0] group;
    logic   [PORTS-1:0] best;
    bit                 slot;
    int                 expected;
    bit                 from_urgent;
    bit                 started;
    int                 pointer;
    longint             pick_cycle;
    longint             window;

    for (int port = 0; port < PORTS; port++) begin
      ready[port]  = port_ready(port);
      urgent[port] = port_urgent(port);
      if (ready[port] && waiting_cells(port) * W == rate_plan[port] * H) boundary_slots++;
      if (ready[port] && rate_plan[port] == 0) idle_rate_slots++;
    end

    // One pick in every other cycle, learned from the first
    if (!slot_known) begin
      if (port_dec.valid) begin
        slot_known  = 1'b1;
        slot_parity = (cycle - 1) % 2;
      end else if (ready != '0) begin
        unpicked_run++;
        if (unpicked_run >= 2) fail("ready port left without a pick for a whole slot");
      end else begin
        unpicked_run = 0;
      end
    end
    slot = slot_known && (cycle - 1) % 2 == slot_parity;
    if (slot_known && !slot && port_dec.valid) begin
      fail($sformatf("decision for port %0d outside a pick slot", port_dec.port));
      return;
    end
    if (slot_known && slot && ready != '0 && !port_dec.valid) begin
      fail($sformatf("no pick with ports %b ready", ready));
      return;
    end
    if (port_dec.valid && ready == '0) begin
      fail($sformatf("port %0d picked with no port ready", port_dec.port));
      return;
    end
    if (!port_dec.valid) return;

    // Urgent ports first. In the group, the ports that no other outranks by
    // the frame rates of the latest complete window, in round robin from the
    // group's own pointer. The pick in the first cycle of a window already
    // uses the window before.
    pick_cycle = cycle - 1;
    window = pick_cycle < init_cycle ? -1 : (pick_cycle - init_cycle) / W - 1;
    from_urgent = urgent != '0;
    group = from_urgent ? urgent : ready;
    best = top_ranked(group, window);
    started = from_urgent ? urgent_started : ready_started;
    pointer = from_urgent ? urgent_pointer : ready_pointer;
    expected = started || !best[port_dec.port] ? next_from(best, pointer) : int'(port_dec.port);
    picks++;
    if (int'(port_dec.port) != expected) begin
      fail($sformatf(
           "picked port %0d, model %0d (%s group, ready %b, urgent %b, best %b, window %0d)",
           port_dec.port,
           expected,
           from_urgent ? "urgent" : "ready",
           ready,
           urgent,
           best,
           window
           ));
    end

    // Cases reached: the rank overrides the round robin, equal and close
    // rates share it, and a new window changes the pick
    if (started && next_from(group, pointer) != expected) begin
      if (from_urgent) rank_urgent_picks++;
      else rank_ready_picks++;
    end
    if ($countones(best) > 1 && window_rate(window, expected) > 0) tie_picks++;
    if (rates_differ(best, window)) near_picks++;
    if (started && window >= 0 && (pick_cycle - init_cycle) % W < 2 && next_from(
            top_ranked(group, window - 1), pointer
        ) != expected) begin
      change_picks++;
    end
    if (port_dec.committed !== port_cir_ok[port_dec.port]) begin
      fail($sformatf(
           "port %0d committed flag %b, CIR conformance %b",
           port_dec.port,
           port_dec.committed,
           port_cir_ok[port_dec.port]
           ));
    end
    if (port_dec.pause !== pfc_pause[port_dec.port]) begin
      fail($sformatf(
           "port %0d pause %b, model %b", port_dec.port, port_dec.pause, pfc_pause[port_dec.port]));
    end

    // Pointers follow the model's pick, so one error does not cascade
    if (from_urgent) begin
      urgent_picks++;
      urgent_started = 1'b1;
      urgent_pointer = (expected + 1) % PORTS;
    end else begin
      ready_picks++;
      ready_started = 1'b1;
      ready_pointer = (expected + 1) % PORTS;
    end
  endtask

  // ==========================================================================
  // Frame starts
  // ==========================================================================

  // Per window, the planned frames of every port at random cycles. A port
  // keeps its plan through the settling windows and may change it at each
  // window end once its decisions run.
  function automatic int pick_plan();
    int choices[12] = '{0, 0, 1, 2, 2, 9, 10, 10, 26, 27, 32, STARTS_MAX};
    return choices[$urandom_range(11)];
  endfunction

  task automatic plan_window();
    int used;
    int position;

    used = 0;
    for (int port = 0; port < PORTS; port++) begin
      if (traffic_changes && $urandom_range(1) == 0) traffic_plan[port] = pick_plan();
      if (traffic_prio[port] < 0 || used + traffic_plan[port] > TRAFFIC_ROOM) begin
        traffic_plan[port] = 0;
      end
      used += traffic_plan[port];
    end
    for (int i = 0; i < W; i++) traffic_at[i] = -1;
    for (int port = 0; port < PORTS; port++) begin
      for (int frame = 0; frame < traffic_plan[port]; frame++) begin
        do position = $urandom_range(W - 1); while (traffic_at[position] >= 0);
        traffic_at[position] = port;
      end
    end
  endtask

  // Each frame is issued to its port's paused priority and returned in the
  // next cycle. The return counts in the window that holds the cycle after
  // it, two cycles after the issue.
  task automatic drive_traffic();
    int position;
    int port;

    issue_valid = 1'b0;
    desc_pop    = '0;
    if (pop_pending) begin
      desc_pop.valid  = 1'b1;
      desc_pop.port   = PORT_W'(pop_port);
      desc_pop.prio   = PRIO_W'(pop_prio);
      desc_pop.length = LEN_W'(pop_length);
      pop_pending     = 1'b0;
    end
    if (traffic_on) begin
      position = int'((cycle + 2 - init_cycle) % W);
      if (position == 0) plan_window();
      port = traffic_at[position];
      if (port >= 0) begin
        pop_pending  = 1'b1;
        pop_port     = port;
        pop_prio     = traffic_prio[port];
        pop_length   = pick_length();
        issue_valid  = 1'b1;
        issue_port   = PORT_W'(pop_port);
        issue_prio   = PRIO_W'(pop_prio);
        issue_length = LEN_W'(pop_length);
      end
    end
    traffic_wires = traffic_on || pop_pending || desc_pop.valid;
  endtask

  // ==========================================================================
  // Cycle step
  // ==========================================================================

  task automatic tick();
    longint when;

    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "tb_port: watchdog expired at cycle %0d", cycle);
    count_start();
    if (rst_n) check_pick();

    // In-flight ports for this cycle
    if (done_valid) flight[done_port] = 1'b0;
    if (port_dec.valid) begin
      flight[port_dec.port] = 1'b1;
      when = cycle + longint'($urandom_range(DONE_LAST, DONE_FIRST));
      while (done_at.exists(when)) when++;
      done_at[when] = int'(port_dec.port);
    end

    // Decision ends and credit returns of this cycle
    done_valid = 1'b0;
    done_port  = '0;
    if (done_at.exists(cycle)) begin
      done_valid = 1'b1;
      done_port  = PORT_W'(done_at[cycle]);
      done_at.delete(cycle);
    end
    for (int port = 0; port < PORTS; port++) begin
      credit_return[port] = init_done && pulse_at[port][int'(cycle%longint'(W))];
    end

    if (traffic_wires) drive_traffic();
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  // Rates sit at, just below and just above the urgency bound of each count.
  // Slow phases keep most ports out of the urgent group, so that the ready
  // group gets picks of its own.
  function automatic int pick_rate(bit slow);
    int choices[17] = '{0, 0, 1, 15, 16, 17, 31, 32, 33, 47, 48, 49, 63, 64, 65, 100, 256};
    return choices[$urandom_range(slow?4 : 16)];
  endfunction

  function automatic int pick_length();
    int choices[7] = '{60, 64, 65, 100, 128, 129, 190};
    return choices[$urandom_range(6)];
  endfunction

  function automatic logic [PRIOS-1:0] sparse_vector(int percent);
    logic [PRIOS-1:0] vector;
    for (int prio = 0; prio < PRIOS; prio++) vector[prio] = $urandom_range(99) < percent;
    return vector;
  endfunction

  task automatic run_phase();
    int positions[W];
    int length;
    bit slow;

    // Quiet the ports and the frame starts, and let the last decisions finish
    port_enable     = '0;
    traffic_on      = 1'b0;
    traffic_changes = 1'b0;
    repeat (DONE_LAST + 8) tick();
    if (done_at.size() != 0) fail("decision ends still pending in a quiet phase");

    // Return the waiting descriptors
    for (int port = 0; port < PORTS; port++) begin
      for (int prio = 0; prio < PRIOS; prio++) begin
        if (waiting_length[port][prio] != 0) begin
          desc_pop.valid = 1'b1;
          desc_pop.port = PORT_W'(port);
          desc_pop.prio = PRIO_W'(prio);
          desc_pop.length = LEN_W'(waiting_length[port][prio]);
          waiting_length[port][prio] = 0;
          tick();
        end
      end
    end
    desc_pop = '0;
    repeat (2) tick();

    // New waiting descriptors, at most one per priority
    for (int port = 0; port < PORTS; port++) begin
      for (int prio = 0; prio < PRIOS; prio++) begin
        if ($urandom_range(99) < 12) begin
          length                     = pick_length();
          issue_valid                = 1'b1;
          issue_port                 = PORT_W'(port);
          issue_prio                 = PRIO_W'(prio);
          issue_length               = LEN_W'(length);
          waiting_length[port][prio] = length;
          tick();
        end
      end
    end
    issue_valid     = 1'b0;

    // Conformance, pause, work and credit patterns
    slow            = $urandom_range(2) == 0;
    held_site_ok    = $urandom_range(99) < 70;
    held_service_ok = $urandom_range(99) < 70;
    for (int port = 0; port < PORTS; port++) begin
      enable_plan[port]     = $urandom_range(99) < 90;
      port_pir_ok[port]     = $urandom_range(99) < 85;
      port_cir_ok[port]     = $urandom_range(1) == 1;
      pfc_pause[port]       = sparse_vector(15);
      port_others[port]     = sparse_vector($urandom_range(99) < 80 ? 30 : 0);
      port_held_keep[port]  = sparse_vector(10);
      port_held_clear[port] = sparse_vector(10);
      rate_plan[port]       = pick_rate(slow);
      for (int i = 0; i < W; i++) positions[i] = i;
      for (int i = W - 1; i > 0; i--) begin
        int other;
        int held;
        other            = $urandom_range(i);
        held             = positions[i];
        positions[i]     = positions[other];
        positions[other] = held;
      end
      for (int i = 0; i < W; i++) pulse_at[port][i] = 1'b0;
      for (int i = 0; i < rate_plan[port]; i++) pulse_at[port][positions[i]] = 1'b1;
    end

    // Frame starts on a priority of each port that holds nothing and stays
    // paused through the phase
    for (int port = 0; port < PORTS; port++) begin
      int free[$];
      for (int prio = 0; prio < PRIOS; prio++) begin
        if (waiting_length[port][prio] == 0) free.push_back(prio);
      end
      traffic_prio[port] = -1;
      traffic_plan[port] = 0;
      if (free.size() != 0) begin
        traffic_prio[port] = free[$urandom_range(free.size()-1)];
        traffic_plan[port] = pick_plan();
        pfc_pause[port][traffic_prio[port]] = 1'b1;
      end
    end
    plan_window();
    traffic_on    = 1'b1;
    traffic_wires = 1'b1;
    repeat (SETTLE) tick();

    // Traffic of decisions, with frame rates that change at window ends
    port_enable     = enable_plan;
    traffic_changes = 1'b1;
    repeat (ACTIVE) tick();
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int phases;

    if (!$value$plusargs("phases=%d", phases)) phases = 60;
    cycle             = 0;
    errors            = 0;
    slot_known        = 1'b0;
    unpicked_run      = 0;
    urgent_started    = 1'b0;
    ready_started     = 1'b0;
    urgent_pointer    = 0;
    ready_pointer     = 0;
    picks             = 0;
    urgent_picks      = 0;
    ready_picks       = 0;
    boundary_slots    = 0;
    idle_rate_slots   = 0;
    rank_urgent_picks = 0;
    rank_ready_picks  = 0;
    tie_picks         = 0;
    near_picks        = 0;
    change_picks      = 0;
    traffic_on        = 1'b0;
    traffic_changes   = 1'b0;
    traffic_wires     = 1'b0;
    pop_pending       = 1'b0;
    init_cycle        = 0;
    count_window      = -1;
    for (int i = 0; i < 4; i++) ring_window[i] = -1;
    for (int i = 0; i < W; i++) traffic_at[i] = -1;
    rst_n           = 1'b0;
    init_done       = 1'b0;
    port_enable     = '0;
    port_cir_ok     = '0;
    port_pir_ok     = '0;
    pfc_pause       = '0;
    credit_return   = '0;
    desc_pop        = '0;
    port_others     = '0;
    port_held_keep  = '0;
    port_held_clear = '0;
    held_site_ok    = 1'b0;
    held_service_ok = 1'b0;
    issue_valid     = 1'b0;
    issue_port      = '0;
    issue_prio      = '0;
    issue_length    = '0;
    done_valid      = 1'b0;
    done_port       = '0;
    for (int port = 0; port < PORTS; port++) begin
      flight[port]    = 1'b0;
      rate_plan[port] = 0;
      for (int i = 0; i < W; i++) pulse_at[port][i] = 1'b0;
      for (int prio = 0; prio < PRIOS; prio++) waiting_length[port][prio] = 0;
      traffic_prio[port] = -1;
      traffic_plan[port] = 0;
    end

    repeat (5) tick();
    rst_n = 1'b1;
    repeat (5) tick();
    init_done  = 1'b1;
    init_cycle = cycle;

    for (int phase = 0; phase < phases; phase++) run_phase();
    port_enable = '0;
    traffic_on  = 1'b0;
    repeat (DONE_LAST + 8) tick();

    // The run must have reached its cases
    if (urgent_picks < MIN_URGENT_PICKS) fail($sformatf("only %0d urgent picks", urgent_picks));
    if (ready_picks < MIN_READY_PICKS) fail($sformatf("only %0d ready picks", ready_picks));
    if (boundary_slots < MIN_BOUNDARY_SLOTS) begin
      fail($sformatf("only %0d ready slots at the urgency bound", boundary_slots));
    end
    if (idle_rate_slots < MIN_IDLE_RATE_SLOTS) begin
      fail($sformatf("only %0d ready slots without credits", idle_rate_slots));
    end
    if (rank_urgent_picks < MIN_RANK_PICKS || rank_ready_picks < MIN_RANK_PICKS) begin
      fail(
          $sformatf(
          "only %0d urgent and %0d ready picks decided by rank", rank_urgent_picks, rank_ready_picks
          ));
    end
    if (tie_picks < MIN_TIE_PICKS) begin
      fail($sformatf("only %0d picks among ports of equal frame rate", tie_picks));
    end
    if (near_picks < MIN_NEAR_PICKS) begin
      fail($sformatf("only %0d picks among ports of close but unequal frame rates", near_picks));
    end
    if (change_picks < MIN_CHANGE_PICKS) begin
      fail($sformatf("only %0d picks changed by a new window", change_picks));
    end

    $display("tb_port: %0d cycles, %0d phases, %0d picks (%0d urgent, %0d ready)", cycle, phases,
             picks, urgent_picks, ready_picks);
    $display("tb_port: %0d ready slots at the urgency bound, %0d without credits", boundary_slots,
             idle_rate_slots);
    $display("tb_port: %0d urgent and %0d ready picks by rank, %0d at a new window",
             rank_urgent_picks, rank_ready_picks, change_picks);
    $display("tb_port: %0d picks among equal frame rates, %0d among close ones", tie_picks,
             near_picks);
    $display("tb_port: %0d errors", errors);
    if (errors != 0) $fatal(1, "tb_port: %0d errors", errors);
    $finish;
  end

endmodule
