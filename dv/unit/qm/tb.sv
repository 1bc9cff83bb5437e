// ============================================================================
// tb.sv
// Queue manager unit testbench
// ============================================================================

module tb;
  import bqt_pkg::*;

  parameter bit FULL = 1'b0;

  localparam bqt_cfg_t SMALL_CFG = '{
      ports: 2,
      sites: 4,
      services: 8,
      banks: 2,
      bank_cells: 32,
      max_frame_cells: 144,
      express_depth: 16,
      desc_depth: 2,
      wred_profiles: 16,
      lossless_classes: 2
  };

  localparam bqt_cfg_t CFG = FULL ? BQT_CFG_FULL : SMALL_CFG;
  localparam int QUEUES = int'(cfg_queues(CFG));
  localparam int CELLS = int'(cfg_cells(CFG));
  localparam int SERVICES = int'(CFG.services);
  localparam int DESC_LATENCY = 8;
  localparam int NOTE_LATENCY = 8;
  localparam int HISTORY = 16;
  localparam int HOT_QUEUES = 8;
  localparam int MAX_ERRORS = 20;
  localparam longint WATCHDOG = 4_000_000;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic                          clk;
  logic                          rst_n;
  logic                          init_done;
  bqt_link_wr_t                  link_wr;
  bqt_link_rd_req_t              link_rd_req;
  bqt_link_rd_rsp_t              link_rd_rsp;
  bqt_enq_req_t                  enq_req;
  logic                          enq_ready;
  bqt_enq_note_t                 enq_note;
  logic             [QUEUES-1:0] nonempty;
  bqt_head_req_t                 head_req;
  bqt_head_rsp_t                 head_rsp;
  bqt_pop_req_t                  pop_req;
  bqt_desc_t                     desc;

  bqt_qm #(
      .CFG(CFG)
  ) u_qm (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (init_done),
      .link_wr    (link_wr),
      .link_rd_req(link_rd_req),
      .link_rd_rsp(link_rd_rsp),
      .enq_req    (enq_req),
      .enq_ready  (enq_ready),
      .enq_note   (enq_note),
      .nonempty   (nonempty),
      .head_req   (head_req),
      .head_rsp   (head_rsp),
      .pop_req    (pop_req),
      .desc       (desc)
  );

  bqt_qm_check #(
      .CFG(CFG)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .enq_req    (enq_req),
      .enq_ready  (enq_ready),
      .nonempty   (nonempty),
      .head_req   (head_req),
      .head_rsp   (head_rsp),
      .pop_req    (pop_req),
      .desc       (desc),
      .link_wr    (link_wr),
      .link_rd_req(link_rd_req),
      .link_rd_rsp(link_rd_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // A generator of our own gives the same stimulus in every simulator
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int below(int limit);
    int unsigned range;
    range = limit;
    return int'(rand32() % range);
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef struct {
    int        packet;
    int        length;
    bqt_attr_t attr;
  } frame_t;

  // One enqueue or pop of a queue and the state it left
  typedef struct {
    longint cycle;
    bit     pop;
    int     count;
    int     length;
  } event_t;

  typedef struct {
    longint    cycle;
    int        queue;
    int        port;
    int        prio;
    int        packet;
    bqt_attr_t attr;
  } expect_desc_t;

  typedef struct {
    longint cycle;
    int     queue;
  } expect_note_t;

  typedef struct {
    longint cycle;
    int     cell_id;
    int     next;
  } expect_link_t;

  frame_t                    fifo            [int]        [$];
  event_t                    history         [int]        [$];
  int                        base_count      [int];
  int                        base_length     [int];
  longint                    last_pop_cycle  [int];
  logic         [QUEUES-1:0] model_nonempty;
  logic         [QUEUES-1:0] recent;
  int                        busy_list       [         $];
  int                        busy_position   [int];
  int                        free_cells      [         $];
  expect_desc_t              desc_expect     [         $];
  expect_note_t              note_expect     [         $];
  expect_link_t              link_expect     [         $];
  int                        link_model      [int];
  int                        hot             [HOT_QUEUES];

  longint                    cycle;
  longint                    last_pop;
  int                        errors;
  int                        enqueues;
  int                        pops;
  int                        head_checks;
  int                        link_checks;
  int                        nonempty_checks;

  // Head request of the previous cycle and the view it was made against
  bit                        head_pending;
  int                        head_service;
  logic         [QUEUES-1:0] nonempty_seen;

  // Pending enqueue, held until taken
  bit                        enq_pending;
  bqt_enq_req_t              enq_hold;

  function automatic void fail(string message);
    errors++;
    $error("tb: cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "tb: too many errors");
    end
  endfunction

  function automatic int queue_count(int queue);
    return fifo.exists(queue) ? fifo[queue].size() : 0;
  endfunction

  function automatic int head_length(int queue);
    return queue_count(queue) > 0 ? fifo[queue][0].length : 0;
  endfunction

  // Called before the model changes the queue
  function automatic void open_history(int queue);
    if (!history.exists(queue)) begin
      base_count[queue]  = queue_count(queue);
      base_length[queue] = head_length(queue);
    end
  endfunction

  function automatic void note_event(int queue, bit pop);
    event_t record;
    record.cycle  = cycle;
    record.pop    = pop;
    record.count  = queue_count(queue);
    record.length = head_length(queue);
    history[queue].push_back(record);
    recent[queue]         = 1'b1;
    model_nonempty[queue] = queue_count(queue) != 0;
  endfunction

  function automatic void busy_add(int queue);
    busy_position[queue] = busy_list.size();
    busy_list.push_back(queue);
  endfunction

  function automatic void busy_remove(int queue);
    int position;
    int last;
    position = busy_position[queue];
    last = busy_list[busy_list.size()-1];
    busy_list[position] = last;
    busy_position[last] = position;
    void'(busy_list.pop_back());
    busy_position.delete(queue);
  endfunction

  // Pops are applied before an enqueue of the same cycle
  function automatic void model_pop(int queue, int port, int prio);
    frame_t       frame;
    expect_desc_t item;
    open_history(queue);
    frame = fifo[queue].pop_front();
    if (fifo[queue].size() == 0) busy_remove(queue);
    item.cycle  = cycle;
    item.queue  = queue;
    item.port   = port;
    item.prio   = prio;
    item.packet = frame.packet;
    item.attr   = frame.attr;
    desc_expect.push_back(item);
    last_pop_cycle[queue] = cycle;
    note_event(queue, 1'b1);
    pops++;
  endfunction

  function automatic void model_enqueue(bqt_enq_req_t request);
    frame_t       frame;
    expect_note_t note;
    int           queue;
    queue        = int'(request.queue);
    frame.packet = int'(request.packet);
    frame.length = int'(request.length);
    frame.attr   = request.attr;
    open_history(queue);
    if (queue_count(queue) == 0) busy_add(queue);
    fifo[queue].push_back(frame);
    note.cycle = cycle;
    note.queue = queue;
    note_expect.push_back(note);
    note_event(queue, 1'b0);
    enqueues++;
  endfunction

  function automatic void model_reset();
    fifo.delete();
    history.delete();
    base_count.delete();
    base_length.delete();
    last_pop_cycle.delete();
    busy_list.delete();
    busy_position.delete();
    desc_expect.delete();
    note_expect.delete();
    link_expect.delete();
    free_cells.delete();
    model_nonempty = '0;
    recent         = '0;
    head_pending   = 1'b0;
    enq_pending    = 1'b0;
    last_pop       = -100;
    for (int cell_id = 0; cell_id < CELLS; cell_id++) free_cells.push_back(cell_id);
  endfunction

  // ==========================================================================
  // Contract views
  // ==========================================================================

  // Count and head length after event index (-1 is the state before them)
  function automatic int count_at(int queue, int index);
    return index < 0 ? base_count[queue] : history[queue][index].count;
  endfunction

  function automatic int length_at(int queue, int index);
    return index < 0 ? base_length[queue] : history[queue][index].length;
  endfunction

  // Last event that the output must reflect, given how old pops and enqueues
  // must be
  function automatic int required_index(int queue, longint pop_by, longint enq_by);
    int index;
    index = -1;
    for (int i = 0; i < history[queue].size(); i++) begin
      if (history[queue][i].pop ? history[queue][i].cycle <= pop_by :
          history[queue][i].cycle <= enq_by) begin
        index = i;
      end
    end
    return index;
  endfunction

  function automatic void check_nonempty();
    logic [QUEUES-1:0] stable_diff;
    stable_diff = (nonempty ^ model_nonempty) & ~recent;
    if (stable_diff != '0) begin
      for (int queue = 0; queue < QUEUES; queue++) begin
        if (stable_diff[queue]) begin
          int frames;
          frames = queue_count(queue);
          fail($sformatf("nonempty[%0d] is %0b, %0d frames", queue, nonempty[queue], frames));
          break;
        end
      end
    end
    foreach (history[queue]) begin
      int low;
      bit found;
      low   = required_index(queue, cycle - 2, cycle - 3);
      found = 1'b0;
      for (int i = low; i < history[queue].size(); i++) begin
        if ((count_at(queue, i) != 0) == nonempty[queue]) found = 1'b1;
      end
      nonempty_checks++;
      if (!found) begin
        fail($sformatf("nonempty[%0d] is %0b in no allowed order", queue, nonempty[queue]));
      end
    end
  endfunction

  // Response to the head request of the previous cycle
  function automatic void check_head();
    longint request;
    request = cycle - 1;
    for (int slot = 0; slot < SVC_QUEUES; slot++) begin
      int queue;
      int low;
      int high;
      bit found;
      int length;
      bit more;
      queue  = head_service * SVC_QUEUES + slot;
      length = int'(head_rsp.length[slot]);
      more   = head_rsp.more[slot];
      if (!history.exists(queue) || history[queue].size() == 0) begin
        if (queue_count(queue) == 0) begin
          found = !more;
        end else begin
          found = (more == (queue_count(queue) > 1)) && (length == head_length(queue));
        end
      end else begin
        low  = required_index(queue, request - 4, request - 3);
        high = history[queue].size() - 1;
        while (nonempty_seen[queue] && low < high && count_at(queue, low) == 0) low++;
        found = 1'b0;
        for (int i = low; i <= high; i++) begin
          if (count_at(queue, i) == 0) begin
            if (!more) found = 1'b1;
          end else if (more == (count_at(queue, i) > 1) && length == length_at(queue, i)) begin
            found = 1'b1;
          end
        end
      end
      head_checks++;
      if (!found) begin
        int frames;
        int expected;
        frames   = queue_count(queue);
        expected = head_length(queue);
        fail($sformatf(
             "head of queue %0d is %0d/%0b against %0d frames, head %0d",
             queue,
             length,
             more,
             frames,
             expected
             ));
      end
    end
  endfunction

  function automatic void check_desc();
    if (desc.valid) begin
      expect_desc_t item;
      if (desc_expect.size() == 0) begin
        fail("descriptor without a pop");
        return;
      end
      item = desc_expect.pop_front();
      if (int'(desc.queue) != item.queue || int'(desc.packet) != item.packet ||
          int'(desc.port) != item.port || int'(desc.prio) != item.prio || desc.attr != item.attr)
      begin
        fail($sformatf(
             "descriptor %0d/%0d/%0d/%0d/%h, expected %0d/%0d/%0d/%0d/%h",
             desc.queue,
             desc.packet,
             desc.port,
             desc.prio,
             desc.attr,
             item.queue,
             item.packet,
             item.port,
             item.prio,
             item.attr
             ));
      end
      free_cells.push_back(item.packet);
    end
    if (desc_expect.size() > 0 && cycle - desc_expect[0].cycle > DESC_LATENCY) begin
      fail($sformatf("no descriptor for queue %0d", desc_expect[0].queue));
      void'(desc_expect.pop_front());
    end
  endfunction

  function automatic bit popped_since(int queue, longint since);
    return last_pop_cycle.exists(queue) && last_pop_cycle[queue] >= since;
  endfunction

  function automatic void check_note();
    if (enq_note.valid) begin
      expect_note_t note;
      int           queue;
      if (note_expect.size() == 0) begin
        fail("enqueue notice without an enqueue");
        return;
      end
      note  = note_expect.pop_front();
      queue = int'(enq_note.queue);
      if (queue != note.queue) begin
        fail($sformatf("enqueue notice for queue %0d, expected %0d", queue, note.queue));
      end else if (!nonempty[queue] && !popped_since(queue, note.cycle)) begin
        fail($sformatf("enqueue notice for queue %0d before nonempty shows it", queue));
      end
    end
    if (note_expect.size() > 0 && cycle - note_expect[0].cycle > NOTE_LATENCY) begin
      fail($sformatf("no enqueue notice for queue %0d", note_expect[0].queue));
      void'(note_expect.pop_front());
    end
  endfunction

  function automatic void check_link();
    if (link_expect.size() > 0 && link_expect[0].cycle == cycle - 2) begin
      expect_link_t item;
      item = link_expect.pop_front();
      link_checks++;
      if (!link_rd_rsp.valid || int'(link_rd_rsp.next) != item.next) begin
        fail($sformatf(
             "link of cell %0d is %0d/%0b, expected %0d",
             item.cell_id,
             link_rd_rsp.next,
             link_rd_rsp.valid,
             item.next
             ));
      end
    end else if (link_rd_rsp.valid) begin
      fail("link response without a read");
    end
  endfunction

  // Forget events old enough that no check can need them
  function automatic void prune_history();
    int queues[$];
    foreach (history[queue]) queues.push_back(queue);
    foreach (queues[i]) begin
      int queue;
      queue = queues[i];
      while (history[queue].size() > 0 && history[queue][0].cycle < cycle - HISTORY) begin
        base_count[queue]  = history[queue][0].count;
        base_length[queue] = history[queue][0].length;
        void'(history[queue].pop_front());
      end
      if (history[queue].size() == 0) begin
        history.delete(queue);
        recent[queue] = 1'b0;
      end
    end
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  task automatic next_cycle();
    @(posedge clk);
    #1;
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "tb: watchdog expired");
    if (rst_n && init_done) begin
      check_desc();
      check_note();
      check_link();
      check_nonempty();
      if (head_pending) check_head();
    end
    prune_history();
    nonempty_seen = nonempty;
    idle_inputs();
  endtask

  function automatic void idle_inputs();
    pop_req      = '0;
    head_req     = '0;
    link_wr      = '0;
    link_rd_req  = '0;
    enq_req      = enq_pending ? enq_hold : '0;
    head_pending = 1'b0;
  endfunction

  function automatic bqt_enq_req_t new_request(int queue);
    bqt_enq_req_t        request;
    int                  pick;
    logic         [31:0] bits;
    bits             = rand32();
    pick             = below(free_cells.size());
    request          = '0;
    request.valid    = 1'b1;
    request.queue    = QUEUE_W'(queue);
    request.packet   = CELL_W'(free_cells[pick]);
    request.length   = LEN_W'(chance(50) ? 60 + below(100) : 60 + below(9157));
    request.attr     = bits[ATTR_W-1:0];
    free_cells[pick] = free_cells[free_cells.size()-1];
    void'(free_cells.pop_back());
    return request;
  endfunction

  // Drive this cycle's enqueue if one is held, and record it when taken
  function automatic bit drive_enqueue();
    if (!enq_pending) return 1'b0;
    enq_req = enq_hold;
    if (enq_ready) begin
      model_enqueue(enq_hold);
      enq_pending = 1'b0;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void drive_pop(int queue);
    pop_req       = '0;
    pop_req.valid = 1'b1;
    pop_req.queue = QUEUE_W'(queue);
    pop_req.port  = PORT_W'(below(16));
    pop_req.prio  = PRIO_W'(below(8));
    model_pop(queue, int'(pop_req.port), int'(pop_req.prio));
    last_pop = cycle;
  endfunction

  function automatic void drive_head(int service);
    head_req         = '0;
    head_req.valid   = 1'b1;
    head_req.service = SERVICE_W'(service);
    head_pending     = 1'b1;
    head_service     = service;
  endfunction

  function automatic void drive_links();
    int cell_id;
    if (chance(30)) begin
      cell_id             = below(CELLS);
      link_wr.valid       = 1'b1;
      link_wr.cell_id     = CELL_W'(cell_id);
      link_wr.next        = CELL_W'(below(CELLS));
      link_model[cell_id] = int'(link_wr.next);
    end
    if (chance(30) && link_model.size() > 0) begin
      expect_link_t item;
      if (link_wr.valid && chance(30)) begin
        cell_id = int'(link_wr.cell_id);
      end else begin
        cell_id = below(CELLS);
        if (!link_model.exists(cell_id)) return;
      end
      link_rd_req.valid   = 1'b1;
      link_rd_req.cell_id = CELL_W'(cell_id);
      item.cycle          = cycle;
      item.cell_id        = cell_id;
      item.next           = link_model[cell_id];
      link_expect.push_back(item);
    end
  endfunction

  // ==========================================================================
  // Reset and sweep
  // ==========================================================================

  task automatic reset_unit(int cycles);
    rst_n = 1'b0;
    model_reset();
    idle_inputs();
    repeat (cycles) next_cycle();
    #2 rst_n = 1'b1;
    for (int wait_cycles = 0; !init_done; wait_cycles++) begin
      if (enq_ready) fail("enq_ready before init_done");
      if (wait_cycles > QUEUES + 16) $fatal(1, "tb: init_done never rose");
      next_cycle();
    end
    if (nonempty != '0) fail("nonempty bits set after the sweep");
    repeat (2) next_cycle();
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  function automatic int pick_queue();
    if (chance(70)) return hot[below(HOT_QUEUES)];
    return below(QUEUES);
  endfunction

  task automatic random_traffic(int cycles);
    int enq_percent;
    int pop_percent;
    for (int step = 0; step < cycles; step++) begin
      if (step % 400 == 0) begin
        case (below(
            3
        ))
          0: begin
            enq_percent = 70;
            pop_percent = 30;
          end
          1: begin
            enq_percent = 50;
            pop_percent = 50;
          end
          default: begin
            enq_percent = 30;
            pop_percent = 80;
          end
        endcase
      end

      // Pop first, then the enqueue of the same cycle
      if (cycle - last_pop >= 2 && busy_list.size() > 0 && chance(pop_percent)) begin
        int queue;
        queue = hot[below(HOT_QUEUES)];
        if (queue_count(queue) == 0 || chance(30)) queue = busy_list[below(busy_list.size())];
        drive_pop(queue);
      end
      if (!enq_pending && free_cells.size() > 0 && chance(enq_percent)) begin
        enq_hold    = new_request(pick_queue());
        enq_pending = 1'b1;
      end
      void'(drive_enqueue());

      if (chance(60))
        drive_head(chance(70) ? hot[below(HOT_QUEUES)] / SVC_QUEUES : below(SERVICES));
      drive_links();
      next_cycle();
    end
  endtask

  task automatic drain();
    while (busy_list.size() > 0 || enq_pending) begin
      if (cycle - last_pop >= 2 && busy_list.size() > 0) begin
        int queue;
        queue = busy_list[below(busy_list.size())];
        drive_pop(queue);
        drive_head(queue / SVC_QUEUES);
      end
      void'(drive_enqueue());
      next_cycle();
    end
    repeat (DESC_LATENCY + HISTORY + 2) next_cycle();
    if (desc_expect.size() != 0) fail("descriptors missing after the drain");
    if (nonempty != '0) fail("nonempty bits left after the drain");
    if (free_cells.size() != CELLS) begin
      fail($sformatf("%0d packets returned of %0d", free_cells.size(), CELLS));
    end
  endtask

  // ==========================================================================
  // Directed offsets
  // ==========================================================================

  // One queue goes through every order of three operations (E enqueue, P pop)
  // at offsets 0 to 8 cycles, from 0, 1 and 2 frames, with a head request of
  // its service every cycle.
  task automatic directed_offsets(int queue, int other);
    int runs;
    runs = 0;
    for (int start = 0; start <= 2; start++) begin
      for (int pattern = 0; pattern < 12; pattern++) begin
        int ops;
        int kinds;
        ops   = pattern < 8 ? 3 : 2;
        kinds = pattern < 8 ? pattern : pattern - 8;
        for (int first = 0; first <= 8; first++) begin
          for (int second = 0; second <= (ops == 3 ? 8 : 0); second++) begin
            if (legal_sequence(start, ops, kinds, first, second)) begin
              run_sequence(queue, other, start, ops, kinds, first, second);
              runs++;
            end
          end
        end
      end
    end
    $display("tb: %0d directed sequences", runs);
  endtask

  // Bit i of kinds set means operation i is a pop
  function automatic bit legal_sequence(int start, int ops, int kinds, int first, int second);
    int count;
    int at           [3];
    int previous_pop;
    int previous_enq;
    at[0] = 0;
    at[1] = first;
    at[2] = first + second;
    count = start;
    previous_pop = -100;
    previous_enq = -100;
    // Same-cycle pairs are applied pop first
    for (int i = 0; i < ops; i++) begin
      if (i + 1 < ops && at[i+1] == at[i] && !kinds[i] && kinds[i+1]) return 1'b0;
      if (kinds[i]) begin
        if (at[i] - previous_pop < 2) return 1'b0;
        previous_pop = at[i];
        count--;
        if (count < 0) return 1'b0;
      end else begin
        if (at[i] - previous_enq < 2) return 1'b0;
        previous_enq = at[i];
        count++;
      end
    end
    return 1'b1;
  endfunction

  task automatic run_sequence(int queue, int other, int start, int ops, int kinds, int first,
                              int second);
    int offset;
    int done;
    int at     [3];
    at[0] = 0;
    at[1] = first;
    at[2] = first + second;

    for (int i = 0; i < start; i++) begin
      enq_hold    = new_request(queue);
      enq_pending = 1'b1;
      while (!drive_enqueue()) next_cycle();
      next_cycle();
    end
    if (queue_count(other) == 0) begin
      enq_hold    = new_request(other);
      enq_pending = 1'b1;
      while (!drive_enqueue()) next_cycle();
    end
    repeat (10) next_cycle();

    // Operations of one cycle go pop first, as the model orders them
    done = 0;
    for (offset = 0; done < ops; offset++) begin
      for (int i = 0; i < ops; i++) begin
        if (at[i] == offset && kinds[i]) drive_pop(queue);
      end
      for (int i = 0; i < ops; i++) begin
        if (at[i] == offset && !kinds[i]) begin
          enq_hold    = new_request(queue);
          enq_pending = 1'b1;
        end
      end
      for (int i = 0; i < ops; i++) begin
        if (at[i] <= offset) done = i + 1;
      end
      void'(drive_enqueue());
      drive_head(queue / SVC_QUEUES);
      next_cycle();
    end
    for (int i = 0; i < 12; i++) begin
      void'(drive_enqueue());
      drive_head(queue / SVC_QUEUES);
      next_cycle();
    end

    while (enq_pending || queue_count(
        queue
    ) > 0) begin
      if (queue_count(queue) > 0 && cycle - last_pop >= 2) drive_pop(queue);
      void'(drive_enqueue());
      drive_head(queue / SVC_QUEUES);
      next_cycle();
    end
    repeat (10) next_cycle();
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    longint unsigned seed;
    int              random_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = longint'($urandom);
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 20000;
    rng_state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
    if (rng_state == 0) rng_state = 1;
    $display("tb: seed %0d, %0d queues, %0d cells", seed, QUEUES, CELLS);
    if ($test$plusargs("trace")) begin
      $dumpfile("tb.vcd");
      $dumpvars(0, tb);
    end

    cycle           = 0;
    errors          = 0;
    enqueues        = 0;
    pops            = 0;
    head_checks     = 0;
    link_checks     = 0;
    nonempty_checks = 0;

    // Hot queues share two services
    for (int i = 0; i < HOT_QUEUES; i++) begin
      hot[i] = ((i < HOT_QUEUES / 2) ? 1 : SERVICES - 1) * SVC_QUEUES + 2 * (i % 4);
    end

    reset_unit(5);
    directed_offsets(SVC_QUEUES + 3, SVC_QUEUES + 4);
    drain();

    random_traffic(random_cycles / 2);

    // Reset in mid-traffic, then traffic again from the swept state
    reset_unit(3);
    random_traffic(random_cycles / 2);
    drain();

    $display("tb: %0d enqueues, %0d pops, %0d head checks, %0d nonempty checks, %0d link checks",
             enqueues, pops, head_checks, nonempty_checks, link_checks);
    if (errors == 0) begin
      $display("tb: PASS");
    end else begin
      $fatal(1, "tb: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
