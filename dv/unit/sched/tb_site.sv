// ============================================================================
// tb_site.sv
// Scheduler site stage testbench with its own model
// ============================================================================

module tb_site;
  import bqt_pkg::*;
  import bqt_sched_pkg::*;

  // ==========================================================================
  // Sizes and schedule
  // ==========================================================================

  localparam bqt_cfg_t CFG = BQT_CFG_FULL;
  localparam int PORTS = CFG.ports;
  localparam int SITES = CFG.sites;
  localparam int PRIOS = NUM_PRIOS;

  // Cycles from S1 to V1, to C2 and to the port's next S1
  localparam int DEC_LAG = 2;
  localparam int COMMIT_LAG = 6;
  localparam int PORT_GAP = 8;

  localparam int OWED_MAX = 2;

  parameter int PHASES = 100;
  parameter int PHASE_CYCLES = 5000;
  localparam int QUIET = 12;
  localparam longint WATCHDOG = 64'd1_000_000;
  localparam int SHOWN_CASES = 6;

  // Least counts of the cases a run must reach
  localparam int MIN_WAITING_PICKS = 20000;
  localparam int MIN_OUT_OF_TURN = 3000;
  localparam int MIN_PROMPT_PICKS = 150;
  localparam int MIN_SPARE = 6000;
  localparam int MIN_DROPS = 1000;
  localparam int MIN_REWRITE_MARKS = 1500;
  localparam int MIN_FIRST_DECISIONS = 700;
  localparam int MIN_FIRST_MARKS = 100;
  localparam int MIN_COMMITTED_PICKS = 13500;
  localparam int MIN_EMPTY_CLEARS = 3200;
  localparam int MIN_PORT_FIRSTS = 33;
  localparam int MIN_PORT_FIRSTS_FOUND = 17;

  // Visit counts at about half the lowest seen at seeds 1 and 2
  localparam int MIN_VISITS = 900;
  localparam int MIN_CREDIT_REFUSALS = 290;
  localparam int MIN_PAUSE_REFUSALS = 110;
  localparam int MIN_SPENT_VISITS = 140;
  localparam int MIN_CREDIT_RESTORES = 2600;
  localparam int MIN_UNMARKED_VISITS = 70;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic                                   clk = 1'b0;
  logic                                   rst_n;
  port_dec_t                              port_dec;
  logic             [PORTS-1:0][SITE_W-1:0] port_first;
  logic             [PORTS-1:0][SITE_W-1:0] port_last;
  logic             [PORTS-1:0][ PRIOS-1:0] pfc_pause;
  logic             [SITES-1:0][ PRIOS-1:0] site_work;
  logic             [SITES-1:0]             site_frames;
  logic             [SITES-1:0][ PRIOS-1:0] site_owed_work;
  logic             [SITES-1:0]             site_cir_ok;
  logic             [SITES-1:0]             site_pir_ok;
  site_ptr_update_t                         ptr_update;
  logic                                     site_read;
  logic             [SITE_W-1:0]            site_read_index;
  site_dec_t                                site_dec;

  always #1 clk = !clk;

  bqt_sched_site #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_dec       (port_dec),
      .port_first     (port_first),
      .port_last      (port_last),
      .pfc_pause      (pfc_pause),
      .site_work      (site_work),
      .site_frames    (site_frames),
      .site_owed_work (site_owed_work),
      .site_cir_ok    (site_cir_ok),
      .site_pir_ok    (site_pir_ok),
      .ptr_update     (ptr_update),
      .site_read      (site_read),
      .site_read_index(site_read_index),
      .site_dec       (site_dec)
  );

  // ==========================================================================
  // Phase settings
  // ==========================================================================

  // Port field of the cycles without a decision
  typedef enum int {
    NAME_ANY,
    NAME_IDLE,
    NAME_BUSY,
    NAME_FIXED
  } naming_t;

  int      region_low      [PORTS];
  int      region_high     [PORTS];
  naming_t naming;
  int      fixed_port;
  int      decide_percent;
  int      rewrite_percent;
  int      busy_rewrite_percent;
  int      site_changes;
  int      frames_percent;
  int      pir_percent;
  int      cir_percent;
  int      work_percent;
  int      pause_percent;
  int      owed_work_percent;
  int      stray_owed_percent;
  int      small_quantum_percent;
  int      jumbo_percent;
  int      owed_pause_percent;
  bit      deciding;

  // Site deficits as the commits keep them
  int      deficit         [SITES];
  int      quantum         [SITES];

  // ==========================================================================
  // Model
  // ==========================================================================

  typedef struct {
    bit found;
    int site;
    bit committed;
    bit waiting_pick;
    bit out_of_turn;
    bit owed_visit;
  } pick_t;

  typedef struct {
    bit               valid;
    int               port;
    bit               port_committed;
    logic [PRIOS-1:0] pause;
    pick_t            choice;
    int               first;
    int               last;
    bit               first_of_port;
    logic [SITES-1:0] owed_sites;
    logic [SITES-1:0] credit;
    logic [SITES-1:0] visitors;
  } decision_t;

  // Turn of a commit, marked one cycle after C2
  typedef struct {
    bit valid;
    bit mark;
    int port;
    int from;
    int first;
    int last;
    int live_first;
    int live_last;
    int child;
    bit drop;
    bit empty;
    bit first_of_port;
  } turn_t;

  longint    cycle;
  int        errors;
  longint    slot_parity;
  int        committed_pointer [PORTS];
  int        excess_pointer    [PORTS];
  int        owed              [SITES];
  longint    owed_from         [SITES];
  bit        blocked           [SITES];
  bit        port_fresh        [PORTS];
  logic      [SITES-1:0]       credit;
  logic      [SITES-1:0]       visit_passed      [PORTS];
  longint    port_free         [PORTS];
  decision_t expected          [longint];
  site_dec_t commit_plan       [longint];
  turn_t     turn;

  int        decisions;
  int        found_decisions;
  int        committed_picks;
  int        waiting_picks;
  int        out_of_turn_picks;
  int        prompt_picks;
  int        marks;
  int        spare_marks;
  int        drops;
  int        empty_clears;
  int        rewrite_marks;
  int        first_decisions;
  int        first_marks;
  int        read_checks;
  int        visits;
  int        credit_refusals;
  int        pause_refusals;
  int        spent_visits;
  int        credit_restores;
  int        unmarked_visits;
  int        port_firsts       [PORTS];
  int        port_firsts_found [PORTS];

  // Decisions of each port since reset, and whether its first was checked
  bit        from_reset;
  int        phase_decisions   [PORTS];
  bit        first_checked     [PORTS];

  task automatic fail(string text);
    errors++;
    if (errors <= SHOWN_CASES) $error("tb_site cycle %0d: %s", cycle, text);
  endtask

  function automatic int wrap(int site);
    return site % SITES;
  endfunction

  // First candidate at or after the pointer, with wrap, or -1
  function automatic int next_from(logic [SITES-1:0] candidates, int pointer);
    for (int step = 0; step < SITES; step++) begin
      if (candidates[wrap(pointer + step)]) return wrap(pointer + step);
    end
    return -1;
  endfunction

  // Sites of the range that the pointer passes on its way from its old value
  // to the child served, taken in search order
  function automatic logic [SITES-1:0] passed_over(int from, int child, int first, int last);
    logic [SITES-1:0] passed;
    passed = '0;
    for (int site = from; site != child; site = wrap(site + 1)) begin
      if (site >= first && site <= last && blocked[site]) passed[site] = 1'b1;
    end
    return passed;
  endfunction

  function automatic string site_list(logic [SITES-1:0] sites);
    string text;
    text = "";
    for (int site = 0; site < SITES; site++) begin
      if (sites[site]) text = {text, $sformatf(" %0d", site)};
    end
    return text == "" ? " none" : text;
  endfunction

  // Committed first, then owed turns and visits in order from the excess
  // pointer, then the first eligible site
  function automatic pick_t pick(int port, logic [SITES-1:0] eligible,
                                 logic [SITES-1:0] committed, logic [SITES-1:0] waiting,
                                 logic [SITES-1:0] owed_sites);
    pick_t result;
    int    committed_site;
    int    waiting_site;
    int    excess_site;

    result         = '{default: 0};
    committed_site = next_from(committed, committed_pointer[port]);
    waiting_site   = next_from(waiting, excess_pointer[port]);
    excess_site    = next_from(eligible, excess_pointer[port]);
    result.found   = excess_site >= 0;
    if (committed_site >= 0) begin
      result.site      = committed_site;
      result.committed = 1'b1;
    end else if (waiting_site >= 0) begin
      result.site         = waiting_site;
      result.waiting_pick = 1'b1;
      result.out_of_turn  = waiting_site != excess_site;
      result.owed_visit   = result.out_of_turn && !owed_sites[waiting_site];
    end else if (result.found) begin
      result.site = excess_site;
    end
    return result;
  endfunction

  function automatic bit same_pick(pick_t one, pick_t other);
    return one.found == other.found && one.site == other.site &&
        one.committed == other.committed && one.out_of_turn == other.out_of_turn &&
        one.owed_visit == other.owed_visit;
  endfunction

  // S1 of the decision on the wires, from the model state of this cycle
  task automatic search();
    decision_t        dec;
    pick_t            chosen;
    pick_t            free_credit;
    pick_t            free_pause;
    pick_t            marked;
    logic [SITES-1:0] eligible;
    logic [SITES-1:0] committed;
    logic [SITES-1:0] waiting;
    logic [SITES-1:0] owed_sites;
    logic [SITES-1:0] visitors;
    logic [SITES-1:0] uncredited;
    logic [SITES-1:0] unpaused;
    logic [PRIOS-1:0] open;

    dec                = '{default: 0};
    dec.valid          = 1'b1;
    dec.port           = int'(port_dec.port);
    dec.port_committed = port_dec.committed;
    dec.pause          = port_dec.pause;
    dec.first          = int'(port_first[dec.port]);
    dec.last           = int'(port_last[dec.port]);
    dec.first_of_port  = port_fresh[dec.port];
    port_fresh[dec.port] = 1'b0;

    // Candidates
    open = ~(pfc_pause[dec.port] | port_dec.pause);
    for (int site = 0; site < SITES; site++) begin
      eligible[site] = site >= dec.first && site <= dec.last && site_pir_ok[site] &&
          (site_work[site] & open) != '0;
      committed[site]  = eligible[site] && site_cir_ok[site];
      owed_sites[site] = owed[site] > 0;
      visitors[site] = eligible[site] && !owed_sites[site] && credit[site] &&
          (site_owed_work[site] & open) != '0;
      uncredited[site] = eligible[site] && !owed_sites[site] &&
          (site_owed_work[site] & open) != '0;
      unpaused[site] = eligible[site] && !owed_sites[site] && credit[site] &&
          site_owed_work[site] != '0;
    end
    waiting = (eligible & owed_sites) | visitors;
    chosen  = pick(dec.port, eligible, committed, waiting, owed_sites);

    // The same search with the credit or the pause mask of the owed work left out
    free_credit = pick(dec.port, eligible, committed, (eligible & owed_sites) | uncredited,
                       owed_sites);
    free_pause = pick(dec.port, eligible, committed, (eligible & owed_sites) | unpaused,
                      owed_sites);

    // And with the marks that the port's last visit would have left
    marked = pick(dec.port, eligible, committed,
                  (eligible & (owed_sites | visit_passed[dec.port])) | visitors,
                  owed_sites | visit_passed[dec.port]);
    visit_passed[dec.port] = '0;

    dec.choice      = chosen;
    dec.owed_sites  = owed_sites;
    dec.credit      = credit;
    dec.visitors    = visitors;
    expected[cycle] = dec;

    decisions++;
    phase_decisions[dec.port]++;
    if (dec.first_of_port) first_decisions++;
    if (dec.choice.found) found_decisions++;
    if (dec.choice.committed) committed_picks++;
    if (dec.choice.owed_visit) visits++;
    if (!same_pick(chosen, free_credit)) credit_refusals++;
    if (!same_pick(chosen, free_pause)) pause_refusals++;
    if (!same_pick(chosen, marked)) unmarked_visits++;
    if (dec.choice.waiting_pick && owed_sites[dec.choice.site]) begin
      waiting_picks++;
      if (dec.choice.out_of_turn) out_of_turn_picks++;
      if (owed_from[dec.choice.site] == cycle) prompt_picks++;
    end
  endtask

  // Register updates at the end of the cycle
  task automatic clock_model();
    logic [SITES-1:0] passed;
    logic [SITES-1:0] passed_live;
    turn_t            next_turn;
    decision_t        dec;

    // Marks of the turn registered a cycle ago
    if (turn.valid) begin
      passed = turn.mark ? passed_over(turn.from, turn.child, turn.first, turn.last) : '0;
      passed_live = turn.mark ?
          passed_over(turn.from, turn.child, turn.live_first, turn.live_last) : '0;
      if (passed != '0) marks++;
      if (passed != passed_live) rewrite_marks++;
      if (passed != '0 && turn.first_of_port) first_marks++;
      for (int site = 0; site < SITES; site++) begin
        if (passed[site]) begin
          if (owed[site] == OWED_MAX - 1) spare_marks++;
          if (owed[site] < OWED_MAX) owed[site]++;
          owed_from[site] = cycle + 1;
        end
      end
      if (turn.empty) begin
        if (owed[turn.child] > 0) empty_clears++;
        owed[turn.child] = 0;
      end else if (turn.drop && owed[turn.child] > 0) begin
        drops++;
        owed[turn.child]--;
      end
    end

    // Pointers, and the turn of this cycle's commit with the old pointer
    next_turn = '{default: 0};
    if (ptr_update.valid) begin
      dec                      = expected[cycle-COMMIT_LAG];
      next_turn.valid          = 1'b1;
      next_turn.mark           = ptr_update.excess_we;
      next_turn.port           = int'(ptr_update.port);
      next_turn.from           = excess_pointer[next_turn.port];
      next_turn.first          = dec.first;
      next_turn.last           = dec.last;
      next_turn.live_first     = int'(port_first[next_turn.port]);
      next_turn.live_last      = int'(port_last[next_turn.port]);
      next_turn.child          = int'(ptr_update.site);
      next_turn.drop           = ptr_update.turn_end && ptr_update.out_of_turn;
      next_turn.empty          = ptr_update.empty;
      next_turn.first_of_port  = dec.first_of_port;
      if (ptr_update.committed_we) begin
        committed_pointer[next_turn.port] = int'(ptr_update.committed_ptr);
      end
      if (ptr_update.excess_we) excess_pointer[next_turn.port] = int'(ptr_update.excess_ptr);

      // Credit of the site, and the sites that a visit passed without marks
      if (dec.choice.owed_visit && !ptr_update.credit) spent_visits++;
      if (!credit[next_turn.child] && ptr_update.credit) credit_restores++;
      credit[next_turn.child] = ptr_update.credit;
      if (dec.choice.owed_visit) begin
        visit_passed[next_turn.port] = passed_over(next_turn.from, next_turn.child, dec.first,
                                                   dec.last);
      end
    end
    turn = next_turn;

    // Flags of the searched range as this cycle's search saw them
    if (port_dec.valid) begin
      dec = expected[cycle];
      for (int site = dec.first; site <= dec.last; site++) begin
        blocked[site] = site_frames[site] && !(site_pir_ok[site] && site_work[site] != '0);
      end
    end
  endtask

  task automatic reset_model();
    for (int port = 0; port < PORTS; port++) begin
      committed_pointer[port] = 0;
      excess_pointer[port]    = 0;
      port_fresh[port]        = 1'b1;
      port_free[port]         = 0;
    end
    for (int site = 0; site < SITES; site++) begin
      owed[site]      = 0;
      owed_from[site] = -1;
      blocked[site]   = 1'b0;
      deficit[site]   = int'(DEFICIT_RESET);
    end
    credit = '1;
    foreach (visit_passed[port]) visit_passed[port] = '0;
    expected.delete();
    commit_plan.delete();
    turn = '{default: 0};
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic logic [SITES-1:0] in_range(decision_t dec, logic [SITES-1:0] sites);
    logic [SITES-1:0] held;
    for (int site = 0; site < SITES; site++) begin
      held[site] = sites[site] && site >= dec.first && site <= dec.last;
    end
    return held;
  endfunction

  function automatic string case_text(decision_t dec);
    return $sformatf(
        "port %0d range %0d..%0d pointers %0d/%0d first %0b, model found %0b site %0d committed %0b out of turn %0b visit %0b, owed:%s, visit candidates:%s, without credit:%s",
        dec.port,
        dec.first,
        dec.last,
        committed_pointer[dec.port],
        excess_pointer[dec.port],
        dec.first_of_port,
        dec.choice.found,
        dec.choice.site,
        dec.choice.committed,
        dec.choice.out_of_turn,
        dec.choice.owed_visit,
        site_list(
        in_range(
        dec, dec.owed_sites
        )),
        site_list(
        dec.visitors
        ),
        site_list(
        in_range(
        dec, ~dec.credit
        )));
  endfunction

  task automatic check_outputs();
    decision_t dec;
    bit        read_expected;

    // Site table read in S2
    dec = '{default: 0};
    if (expected.exists(cycle - 1)) dec = expected[cycle-1];
    read_expected = dec.valid && dec.choice.found;
    if (site_read !== read_expected) begin
      fail($sformatf("site read %b, model %b (%s)", site_read, read_expected, case_text(dec)));
    end else if (read_expected) begin
      read_checks++;
      if (int'(site_read_index) != dec.choice.site) begin
        fail($sformatf("site read index %0d (%s)", site_read_index, case_text(dec)));
      end
    end

    // Site decision in V1
    dec = '{default: 0};
    if (expected.exists(cycle - DEC_LAG)) dec = expected[cycle-DEC_LAG];
    if (site_dec.valid !== dec.valid) begin
      fail($sformatf("site decision valid %b, model %b", site_dec.valid, dec.valid));
      return;
    end
    if (!dec.valid) return;
    if (dec.first_of_port) begin
      first_checked[dec.port] = 1'b1;
      port_firsts[dec.port]++;
      if (dec.choice.found) port_firsts_found[dec.port]++;
    end
    if (int'(site_dec.port) != dec.port || site_dec.port_committed !== dec.port_committed ||
        site_dec.pause !== dec.pause) begin
      fail($sformatf("port %0d committed %b pause %b passed on as port %0d committed %b pause %b",
                     dec.port, dec.port_committed, dec.pause, site_dec.port,
                     site_dec.port_committed, site_dec.pause));
    end
    if (site_dec.found !== dec.choice.found) begin
      fail($sformatf("found %b (%s)", site_dec.found, case_text(dec)));
    end else if (dec.choice.found && (int'(site_dec.site) != dec.choice.site ||
                                      site_dec.committed !== dec.choice.committed ||
                                      site_dec.out_of_turn !== dec.choice.out_of_turn ||
                                      site_dec.owed_visit !== dec.choice.owed_visit)) begin
      fail($sformatf("site %0d committed %b out of turn %b visit %b (%s)", site_dec.site,
                     site_dec.committed, site_dec.out_of_turn, site_dec.owed_visit,
                     case_text(dec)));
    end

    // A visit goes only to a site that held credit and was owed no turn in S1
    if (site_dec.found === 1'b1 && site_dec.owed_visit === 1'b1) begin
      if (!dec.credit[site_dec.site]) begin
        fail($sformatf("site %0d visited without credit (%s)", site_dec.site, case_text(dec)));
      end
      if (dec.owed_sites[site_dec.site]) begin
        fail($sformatf("site %0d owed a turn taken as a visit (%s)", site_dec.site,
                       case_text(dec)));
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic [PRIOS-1:0] sparse_vector(int percent);
    logic [PRIOS-1:0] vector;
    for (int prio = 0; prio < PRIOS; prio++) vector[prio] = $urandom_range(99) < percent;
    return vector;
  endfunction

  function automatic logic [PRIOS-1:0] some_prios();
    logic [PRIOS-1:0] vector;
    vector = '0;
    repeat ($urandom_range(3, 1)) vector[$urandom_range(PRIOS - 1)] = 1'b1;
    return vector;
  endfunction

  // Work only with frames, so a site with frames and no work is shaped out
  // by its services
  task automatic draw_site(int site);
    bit frames;
    frames            = $urandom_range(99) < frames_percent;
    site_frames[site] = frames;
    site_pir_ok[site] = $urandom_range(99) < pir_percent;
    site_cir_ok[site] = $urandom_range(99) < cir_percent;
    site_work[site]   = (frames && $urandom_range(99) < work_percent) ? some_prios() : '0;

    // Owed work mostly within the work, sometimes a stale bit outside it
    site_owed_work[site] = '0;
    if (frames && $urandom_range(99) < owed_work_percent) begin
      if ($urandom_range(99) < stray_owed_percent) site_owed_work[site] = some_prios();
      else site_owed_work[site] = site_work[site] & sparse_vector(60);
    end
  endtask

  // Quanta from one byte, so that some turn ends leave the deficit at zero or below
  task automatic draw_quantum(int site);
    quantum[site] = $urandom_range(99) < small_quantum_percent ?
        $urandom_range(1500, 1) : $urandom_range(4000, 1500);
  endtask

  function automatic int frame_length();
    return $urandom_range(99) < jumbo_percent ?
        $urandom_range(9216, 1519) : $urandom_range(1518, 64);
  endfunction

  function automatic bit busy(int port);
    return port_free[port] > cycle;
  endfunction

  // New range inside the port's region, often a small move of one end
  task automatic draw_range(int port);
    int low;
    int high;
    int first;
    int last;
    low  = region_low[port];
    high = region_high[port];
    if ($urandom_range(99) < 50) begin
      first = int'(port_first[port]);
      last  = int'(port_last[port]);
      if ($urandom_range(1) == 0) first += int'($urandom_range(6)) - 3;
      else last += int'($urandom_range(6)) - 3;
      if (first < low) first = low;
      if (first > high) first = high;
      if (last < low) last = low;
      if (last > high) last = high;
    end else begin
      first = $urandom_range(high, low);
      last  = $urandom_range(high, low);
      if (first > last && $urandom_range(99) < 90) begin
        int held;
        held  = first;
        first = last;
        last  = held;
      end
    end
    port_first[port] = SITE_W'(first);
    port_last[port]  = SITE_W'(last);
  endtask

  task automatic drive_ranges();
    int port;
    int candidates[$];
    if ($urandom_range(99) >= rewrite_percent) return;
    candidates = {};
    if ($urandom_range(99) < busy_rewrite_percent) begin
      for (int other = 0; other < PORTS; other++) if (busy(other)) candidates.push_back(other);
    end
    if (candidates.size() == 0) port = $urandom_range(PORTS - 1);
    else port = candidates[$urandom_range(candidates.size()-1)];
    draw_range(port);
  endtask

  function automatic int named_port();
    int candidates[$];
    if (naming == NAME_FIXED) return fixed_port;
    if (naming == NAME_ANY) return $urandom_range(PORTS - 1);
    for (int port = 0; port < PORTS; port++) begin
      if (busy(port) == (naming == NAME_BUSY)) candidates.push_back(port);
    end
    if (candidates.size() == 0) return $urandom_range(PORTS - 1);
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  task automatic drive_port_dec();
    int idle[$];
    int port;
    int first;
    int last;

    port_dec           = '0;
    port_dec.port      = PORT_W'(named_port());
    port_dec.committed = $urandom_range(1);
    port_dec.pause     = sparse_vector(pause_percent);
    if (!deciding || cycle % 2 != slot_parity || $urandom_range(99) >= decide_percent) return;
    for (int other = 0; other < PORTS; other++) if (!busy(other)) idle.push_back(other);
    if (idle.size() == 0) return;
    port = idle[$urandom_range(idle.size()-1)];

    // Often the port whose marks have just become visible
    for (int other = 0; other < PORTS; other++) begin
      if (port_free[other] == cycle && $urandom_range(99) < 60) port = other;
    end
    port_dec.valid = 1'b1;
    port_dec.port  = PORT_W'(port);
    port_free[port] = cycle + PORT_GAP + ($urandom_range(99) < 60 ? 0 : $urandom_range(10));

    // Sometimes the sample pauses just the owed work of one site of the range
    first = int'(port_first[port]);
    last  = int'(port_last[port]);
    if (first <= last && $urandom_range(99) < owed_pause_percent) begin
      port_dec.pause = site_owed_work[$urandom_range(last, first)];
    end
  endtask

  // The commit of a site decision, with a pop, a pass over a child whose
  // deficit is spent, or neither when the queue's priority is paused. The
  // credit follows the deficit written.
  task automatic drive_ptr_update();
    site_dec_t dec;
    int        site;
    bit        excess;
    bit        commit;
    bit        skip;
    bit        charge;
    bit        spent;
    bit        empty;
    bit        turn_end;

    ptr_update               = '0;
    ptr_update.port          = PORT_W'($urandom_range(PORTS - 1));
    ptr_update.site          = SITE_W'($urandom_range(SITES - 1));
    ptr_update.committed_ptr = SITE_W'($urandom_range(SITES - 1));
    ptr_update.excess_ptr    = SITE_W'($urandom_range(SITES - 1));
    ptr_update.credit        = $urandom_range(1);
    if (!commit_plan.exists(cycle)) return;
    dec = commit_plan[cycle];
    commit_plan.delete(cycle);
    if (!dec.found) return;

    site   = int'(dec.site);
    excess = !dec.committed;
    skip   = excess && deficit[site] <= 0;
    commit = !skip && $urandom_range(99) < 85;
    charge = commit && excess;
    empty  = commit && $urandom_range(99) < 15;
    if (charge) deficit[site] -= frame_length();
    spent    = charge && deficit[site] <= 0;
    turn_end = skip || (!dec.owed_visit && (spent || empty));

    // A visit adds no quantum, even when the site empties
    if (turn_end && empty) deficit[site] = (deficit[site] < 0 ? deficit[site] : 0) + quantum[site];
    else if (turn_end) deficit[site] += quantum[site];

    ptr_update.valid         = 1'b1;
    ptr_update.port          = dec.port;
    ptr_update.site          = dec.site;
    ptr_update.committed_we  = commit && dec.committed;
    ptr_update.committed_ptr = dec.site + 1'b1;
    ptr_update.excess_we     = (skip || charge) && !dec.out_of_turn;
    ptr_update.excess_ptr    = turn_end ? dec.site + 1'b1 : dec.site;
    ptr_update.turn_end      = turn_end;
    ptr_update.out_of_turn   = dec.out_of_turn;
    ptr_update.empty         = empty;
    ptr_update.credit        = deficit[site] > 0;
  endtask

  task automatic drive_sites();
    repeat (site_changes) draw_site($urandom_range(SITES - 1));
    if ($urandom_range(99) < 5) pfc_pause[$urandom_range(PORTS-1)] = sparse_vector(pause_percent);
  endtask

  // ==========================================================================
  // Cycle step
  // ==========================================================================

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "tb_site: watchdog expired at cycle %0d", cycle);
    if (!rst_n) return;
    check_outputs();

    // The later stages commit the decision now in V1 four cycles on
    if (site_dec.valid) commit_plan[cycle+COMMIT_LAG-DEC_LAG] = site_dec;

    drive_sites();
    drive_ranges();
    drive_port_dec();
    drive_ptr_update();

    if (port_dec.valid) search();
    clock_model();
    if (expected.exists(cycle - PORT_GAP)) expected.delete(cycle - PORT_GAP);
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  // Disjoint regions from random cuts, given to the ports in random order
  task automatic draw_regions();
    int cuts[$];
    int order[PORTS];
    bit taken[SITES];
    int cut;
    cuts = {};
    for (int site = 0; site < SITES; site++) taken[site] = 1'b0;
    while (cuts.size() < PORTS - 1) begin
      cut = $urandom_range(SITES - 1, 1);
      if (!taken[cut]) begin
        taken[cut] = 1'b1;
        cuts.push_back(cut);
      end
    end
    cuts.sort();
    cuts.push_front(0);
    cuts.push_back(SITES);
    for (int port = 0; port < PORTS; port++) order[port] = port;
    order.shuffle();
    for (int slot = 0; slot < PORTS; slot++) begin
      region_low[order[slot]]  = cuts[slot];
      region_high[order[slot]] = cuts[slot+1] - 1;
    end
    for (int port = 0; port < PORTS; port++) begin
      port_first[port] = SITE_W'(region_low[port]);
      port_last[port]  = SITE_W'(region_high[port]);
      draw_range(port);
    end
  endtask

  // Every port with decisions since reset must have had its first one checked
  task automatic check_firsts();
    if (!from_reset) return;
    for (int port = 0; port < PORTS; port++) begin
      if (phase_decisions[port] != 0 && !first_checked[port]) begin
        fail($sformatf("port %0d made %0d decisions after reset without a first decision",
                       port, phase_decisions[port]));
      end
    end
  endtask

  task automatic run_phase(int phase);
    // Let the decisions in flight commit
    deciding = 1'b0;
    repeat (QUIET) tick();
    if (commit_plan.size() != 0) fail("commits still planned in a quiet phase");
    check_firsts();

    // Most phases start from reset, so every port makes a first decision
    draw_regions();
    from_reset = phase == 0 || $urandom_range(99) < 70;
    if (from_reset) begin
      for (int port = 0; port < PORTS; port++) begin
        phase_decisions[port] = 0;
        first_checked[port]   = 1'b0;
      end
      rst_n = 1'b0;
      reset_model();
      repeat (2) tick();
      rst_n = 1'b1;
    end

    naming               = naming_t'($urandom_range(3));
    fixed_port           = $urandom_range(PORTS - 1);
    decide_percent       = $urandom_range(100, 50);
    rewrite_percent      = $urandom_range(40, 5);
    busy_rewrite_percent = $urandom_range(90, 30);
    site_changes         = $urandom_range(24, 2);
    frames_percent       = $urandom_range(90, 50);
    pir_percent          = $urandom_range(80, 30);
    cir_percent          = $urandom_range(30, 0);
    work_percent         = $urandom_range(90, 30);
    pause_percent        = $urandom_range(20, 0);
    owed_work_percent    = $urandom_range(60, 0);
    stray_owed_percent   = $urandom_range(15, 0);
    small_quantum_percent = $urandom_range(80, 0);
    jumbo_percent        = $urandom_range(90, 10);
    owed_pause_percent   = $urandom_range(30, 0);
    for (int site = 0; site < SITES; site++) draw_quantum(site);
    for (int port = 0; port < PORTS; port++) pfc_pause[port] = sparse_vector(pause_percent);
    for (int site = 0; site < SITES; site++) draw_site(site);

    deciding = 1'b1;
    repeat (PHASE_CYCLES) tick();
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  task automatic need(int count, int least, string what);
    if (count < least) fail($sformatf("only %0d %s, %0d needed", count, what, least));
  endtask

  initial begin
    cycle             = 0;
    errors            = 0;
    slot_parity       = $urandom_range(1);
    decisions         = 0;
    found_decisions   = 0;
    committed_picks   = 0;
    waiting_picks     = 0;
    out_of_turn_picks = 0;
    prompt_picks      = 0;
    marks             = 0;
    spare_marks       = 0;
    drops             = 0;
    empty_clears      = 0;
    rewrite_marks     = 0;
    first_decisions   = 0;
    first_marks       = 0;
    read_checks       = 0;
    visits            = 0;
    credit_refusals   = 0;
    pause_refusals    = 0;
    spent_visits      = 0;
    credit_restores   = 0;
    unmarked_visits   = 0;
    from_reset        = 1'b0;
    foreach (port_firsts[port]) begin
      port_firsts[port]       = 0;
      port_firsts_found[port] = 0;
      phase_decisions[port]   = 0;
      first_checked[port]     = 1'b0;
    end
    deciding          = 1'b0;
    naming            = NAME_ANY;
    port_dec          = '0;
    ptr_update        = '0;
    port_first        = '0;
    port_last         = '0;
    pfc_pause         = '0;
    site_work         = '0;
    site_frames       = '0;
    site_owed_work    = '0;
    site_cir_ok       = '0;
    site_pir_ok       = '0;
    rst_n             = 1'b0;
    reset_model();

    for (int phase = 0; phase < PHASES; phase++) run_phase(phase);
    deciding = 1'b0;
    repeat (QUIET) tick();
    check_firsts();

    // The run must have reached its cases
    need(waiting_picks, MIN_WAITING_PICKS, "picks of owed turns");
    need(out_of_turn_picks, MIN_OUT_OF_TURN, "picks out of turn");
    need(prompt_picks, MIN_PROMPT_PICKS, "owed picks in the first cycle of the count");
    need(spare_marks, MIN_SPARE, "second owed turns");
    need(drops, MIN_DROPS, "owed turns ended out of turn");
    need(rewrite_marks, MIN_REWRITE_MARKS, "marks changed by a range rewrite in flight");
    need(first_decisions, MIN_FIRST_DECISIONS, "first decisions of a port");
    need(first_marks, MIN_FIRST_MARKS, "first decisions of a port with marks");
    need(committed_picks, MIN_COMMITTED_PICKS, "committed picks");
    need(empty_clears, MIN_EMPTY_CLEARS, "owed counts cleared on empty");
    need(visits, MIN_VISITS, "visits for owed services");
    need(credit_refusals, MIN_CREDIT_REFUSALS, "decisions changed by a site without credit");
    need(pause_refusals, MIN_PAUSE_REFUSALS, "decisions changed by paused owed work");
    need(spent_visits, MIN_SPENT_VISITS, "visits that leave the site without credit");
    need(credit_restores, MIN_CREDIT_RESTORES, "commits that restore credit");
    need(unmarked_visits, MIN_UNMARKED_VISITS, "decisions that marks from a visit would change");
    for (int port = 0; port < PORTS; port++) begin
      need(port_firsts[port], MIN_PORT_FIRSTS, $sformatf("first decisions of port %0d", port));
      need(port_firsts_found[port], MIN_PORT_FIRSTS_FOUND,
           $sformatf("first decisions of port %0d that found a site", port));
    end

    $display("tb_site: %0d cycles, %0d decisions, %0d found, %0d committed, %0d reads checked",
             cycle, decisions, found_decisions, committed_picks, read_checks);
    $display("tb_site: %0d owed picks, %0d out of turn, %0d in the first cycle of the count",
             waiting_picks, out_of_turn_picks, prompt_picks);
    $display("tb_site: %0d marks, %0d second turns, %0d drops, %0d cleared by empty", marks,
             spare_marks, drops, empty_clears);
    $display("tb_site: %0d marks changed by a rewrite in flight, %0d first decisions, %0d with marks",
             rewrite_marks, first_decisions, first_marks);
    $display("tb_site: %0d visits, %0d spend the credit, %0d commits restore it", visits,
             spent_visits, credit_restores);
    $display("tb_site: decisions changed by credit %0d, by pause %0d, by marks of a visit %0d",
             credit_refusals, pause_refusals, unmarked_visits);
    $display("tb_site: first decisions per port %0d to %0d, found %0d to %0d",
             port_firsts.min() with (item)[0], port_firsts.max() with (item)[0],
             port_firsts_found.min() with (item)[0], port_firsts_found.max() with (item)[0]);
    if (errors != 0) $fatal(1, "tb_site: %0d errors", errors);
    $display("tb_site: PASSED");
    $finish;
  end

endmodule
