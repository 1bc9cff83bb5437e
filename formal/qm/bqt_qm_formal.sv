// ============================================================================
// bqt_qm_formal.sv
// Queue manager list proof harness
// ============================================================================

module bqt_qm_formal
  import bqt_pkg::*;
(
    input logic                 clk,
    input logic                 enq_valid,
    input logic [          1:0] enq_pick,
    input logic [   CELL_W-1:0] enq_packet,
    input logic [          1:0] enq_length_tag,
    input logic [          2:0] enq_attr_tag,
    input logic                 pop_valid,
    input logic [          1:0] pop_pick,
    input logic                 pop_port,
    input logic                 pop_prio,
    input logic                 head_valid,
    input logic [SERVICE_W-1:0] head_service,
    input logic                 link_write,
    input logic [   CELL_W-1:0] link_write_cell,
    input logic [   CELL_W-1:0] link_write_next,
    input logic                 link_read,
    input logic [   CELL_W-1:0] link_read_cell
);

  localparam bqt_cfg_t CFG = '{
      ports: 2,
      sites: 2,
      services: `BQT_QM_FORMAL_SERVICES,
      banks: 2,
      bank_cells: `BQT_QM_FORMAL_BANK_CELLS,
      max_frame_cells: 144,
      express_depth: 16,
      desc_depth: 2,
      wred_profiles: 16,
      lossless_classes: 2
  };

  localparam int unsigned QUEUES = cfg_queues(CFG);
  localparam int unsigned CELLS = cfg_cells(CFG);
  localparam int unsigned QIDX_W = $clog2(QUEUES);
  localparam int unsigned CIDX_W = $clog2(CELLS);
  localparam int unsigned CNT_W = $clog2(CELLS + 1);
  localparam int unsigned SLOT_W = $clog2(SVC_QUEUES);
  localparam int unsigned WINDOW = 5;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  // Narrow data keeps the search small and still tells packets apart. The
  // queues are four of the configuration, two pairs that share a head word.
  logic [QUEUE_W-1:0] enq_queue;
  logic [QUEUE_W-1:0] pop_queue;

  assign enq_queue = QUEUE_W'({enq_pick[1], {(QIDX_W - 2) {1'b0}}, enq_pick[0]});
  assign pop_queue = QUEUE_W'({pop_pick[1], {(QIDX_W - 2) {1'b0}}, pop_pick[0]});

  logic      [LEN_W-1:0] enq_length;
  bqt_attr_t             enq_attr;

  assign enq_length = LEN_W'({1'b1, enq_length_tag});
  assign enq_attr   = bqt_attr_t'(ATTR_W'(enq_attr_tag));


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

  initial rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  always_comb begin
    enq_req             = '0;
    enq_req.valid       = enq_valid;
    enq_req.queue       = enq_queue;
    enq_req.packet      = enq_packet;
    enq_req.length      = enq_length;
    enq_req.attr        = enq_attr;

    pop_req             = '0;
    pop_req.valid       = pop_valid;
    pop_req.queue       = pop_queue;
    pop_req.port        = PORT_W'(pop_port);
    pop_req.prio        = PRIO_W'(pop_prio);

    head_req            = '0;
    head_req.valid      = head_valid;
    head_req.service    = head_service;

    link_wr             = '0;
    link_wr.valid       = link_write;
    link_wr.cell_id     = link_write_cell;
    link_wr.next        = link_write_next;

    link_rd_req         = '0;
    link_rd_req.valid   = link_read;
    link_rd_req.cell_id = link_read_cell;
  end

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

  // ==========================================================================
  // Reference lists
  // ==========================================================================

  // A packet is present while it is queued and pending from its pop until
  // its descriptor. before_q[a][b] is set when a was queued ahead of b.
  logic      [CELLS-1:0]             present_q;
  logic      [CELLS-1:0]             pending_q;
  logic      [CELLS-1:0][QIDX_W-1:0] queue_of_q;
  logic      [CELLS-1:0][ CELLS-1:0] before_q;
  logic      [CELLS-1:0][ LEN_W-1:0] length_of_q;
  bqt_attr_t [CELLS-1:0]             attr_of_q;

  initial begin
    present_q = '0;
    pending_q = '0;
  end

  function automatic logic [CELLS-1:0] members(logic [QIDX_W-1:0] queue);
    logic [CELLS-1:0] result;
    for (int unsigned p = 0; p < CELLS; p++) begin
      result[p] = present_q[p] && queue_of_q[p] == queue;
    end
    return result;
  endfunction

  // Oldest member, one-hot
  function automatic logic [CELLS-1:0] oldest(logic [CELLS-1:0] set);
    logic [CELLS-1:0] result;
    for (int unsigned p = 0; p < CELLS; p++) begin
      result[p] = set[p];
      for (int unsigned x = 0; x < CELLS; x++) begin
        if (set[x] && before_q[x][p]) result[p] = 1'b0;
      end
    end
    return result;
  endfunction

  function automatic logic [CIDX_W-1:0] index_of(logic [CELLS-1:0] one_hot);
    logic [CIDX_W-1:0] result;
    result = '0;
    for (int unsigned p = 0; p < CELLS; p++) begin
      if (one_hot[p]) result = CIDX_W'(p);
    end
    return result;
  endfunction

  function automatic logic [CNT_W-1:0] population(logic [CELLS-1:0] set);
    logic [CNT_W-1:0] result;
    result = '0;
    for (int unsigned p = 0; p < CELLS; p++) begin
      result = result + CNT_W'(set[p]);
    end
    return result;
  endfunction

  // ==========================================================================
  // Stimulus rules
  // ==========================================================================

  logic                      pop_fire;
  logic                      enq_fire;
  logic         [CIDX_W-1:0] popped;
  logic         [QIDX_W-1:0] pop_index;
  logic         [QIDX_W-1:0] enq_index;
  logic         [CIDX_W-1:0] enq_cell;
  logic                      pop_last_q;
  logic                      enq_wait_q;
  bqt_enq_req_t              enq_wait_req_q;

  initial begin
    pop_last_q = 1'b0;
    enq_wait_q = 1'b0;
  end

  assign pop_index = pop_queue[QIDX_W-1:0];
  assign enq_index = enq_queue[QIDX_W-1:0];
  assign enq_cell  = enq_packet[CIDX_W-1:0];
  assign pop_fire  = pop_valid;
  assign enq_fire  = enq_valid && enq_ready;
  assign popped    = index_of(oldest(members(pop_index)));

  always_ff @(posedge clk) begin
    pop_last_q     <= pop_valid;
    enq_wait_q     <= enq_valid && !enq_ready;
    enq_wait_req_q <= enq_req;
  end

  // Pops are one a slot and only of queues holding a frame. A queued enqueue
  // is held until taken and names a free packet.
  always_comb begin
    assume (rst_n && init_done || !pop_valid && !enq_valid && !head_valid);
    assume (!pop_valid || (int'(pop_queue) < QUEUES && !pop_last_q && members(pop_index) != '0));
    assume (!enq_valid || (int'(enq_queue) < QUEUES && int'(enq_packet) < CELLS &&
                           !present_q[enq_cell] && !pending_q[enq_cell]));
    assume (!enq_wait_q || enq_req == enq_wait_req_q);
    assume (!head_valid || int'(head_service) < CFG.services);
    assume (rst_n || !link_write && !link_read);
    assume (!link_write || (int'(link_write_cell) < CELLS && int'(link_write_next) < CELLS));
    assume (!link_read || int'(link_read_cell) < CELLS);
  end

  // ==========================================================================
  // Reference update, pop before enqueue
  // ==========================================================================

  always_ff @(posedge clk) begin
    logic [CELLS-1:0] present_next;

    if (desc.valid) begin
      pending_q[desc.packet[CIDX_W-1:0]] <= 1'b0;
    end

    present_next = present_q;
    if (pop_fire) begin
      present_next[popped] = 1'b0;
      pending_q[popped] <= 1'b1;
    end
    if (enq_fire) begin
      present_next[enq_cell] = 1'b1;
      queue_of_q[enq_cell]  <= enq_index;
      length_of_q[enq_cell] <= enq_length;
      attr_of_q[enq_cell]   <= enq_attr;
      for (int unsigned x = 0; x < CELLS; x++) begin
        before_q[x][enq_cell] <= present_next[x];
        before_q[enq_cell][x] <= 1'b0;
      end
    end
    present_q <= present_next;
  end

  // ==========================================================================
  // Descriptors and notices
  // ==========================================================================

  // Pops by age: index k was taken in cycle t - 1 - k and sits in stage
  // k + 1 of the queue manager
  localparam int unsigned AGES = 4;

  logic [AGES-1:0]             pop_seen_q;
  logic [AGES-1:0][QIDX_W-1:0] pop_queue_q;
  logic [AGES-1:0][CIDX_W-1:0] pop_packet_q;
  logic [AGES-1:0][PORT_W-1:0] pop_port_q;
  logic [AGES-1:0][PRIO_W-1:0] pop_prio_q;

  // Enqueues by age, taken alone (direct) or beside a pop (held)
  localparam int unsigned NOTES = 5;

  logic [NOTES-1:0]             note_direct_q;
  logic [NOTES-1:0]             note_held_q;
  logic [NOTES-1:0][QIDX_W-1:0] note_index_q;

  initial begin
    pop_seen_q    = '0;
    note_direct_q = '0;
    note_held_q   = '0;
  end

  always_ff @(posedge clk) begin
    pop_seen_q    <= {pop_seen_q[AGES-2:0], pop_fire};
    pop_queue_q   <= {pop_queue_q[AGES-2:0], pop_index};
    pop_packet_q  <= {pop_packet_q[AGES-2:0], popped};
    pop_port_q    <= {pop_port_q[AGES-2:0], PORT_W'(pop_port)};
    pop_prio_q    <= {pop_prio_q[AGES-2:0], PRIO_W'(pop_prio)};
    note_direct_q <= {note_direct_q[NOTES-2:0], enq_fire && !pop_fire};
    note_held_q   <= {note_held_q[NOTES-2:0], enq_fire && pop_fire};
    note_index_q  <= {note_index_q[NOTES-2:0], enq_index};
  end

  // A descriptor comes exactly four cycles after its pop and a notice two
  // cycles after its enqueue issues
`ifdef BQT_QM_CHECK_ORDER
  always_comb begin
    assert (desc.valid == pop_seen_q[AGES-1]);
    if (desc.valid) begin
      assert (desc.queue == QUEUE_W'(pop_queue_q[AGES-1]));
      assert (desc.packet == CELL_W'(pop_packet_q[AGES-1]));
      assert (desc.port == pop_port_q[AGES-1]);
      assert (desc.prio == pop_prio_q[AGES-1]);
      assert (desc.attr == attr_of_q[pop_packet_q[AGES-1]]);
    end

    assert (enq_note.valid == (note_direct_q[1] || note_held_q[2]));
    if (note_direct_q[1]) assert (enq_note.queue == QUEUE_W'(note_index_q[1]));
    if (note_held_q[2]) assert (enq_note.queue == QUEUE_W'(note_index_q[2]));
    if (enq_note.valid) assert (nonempty[enq_note.queue[QIDX_W-1:0]]);
  end
`endif

  // ==========================================================================
  // One queue against the timing rules
  // ==========================================================================

  // The watched queue at the end of earlier cycles: index i holds cycle
  // t - 2 - i, and enq_seen_q[i] tells whether it was enqueued in t - 1 - i.
  // The reference registers themselves hold the end of t - 1.
  // A register that only holds itself starts at any value, which makes the
  // watched queue symbolic.
  logic [QIDX_W-1:0] watch;

  always_ff @(posedge clk) begin
    watch <= watch;
  end


  logic [WINDOW-1:0][CNT_W-1:0] end_count_q;
  logic [WINDOW-1:0][LEN_W-1:0] end_length_q;
  logic [WINDOW-1:0]            enq_seen_q;
  logic                         head_asked_q;
  logic                         shown_q;
  logic [ CNT_W-1:0]            watch_count;
  logic [ LEN_W-1:0]            watch_length;
  logic [SLOT_W-1:0]            watch_slot;

  initial begin
    end_count_q  = '0;
    end_length_q = '0;
    enq_seen_q   = '0;
    head_asked_q = 1'b0;
    shown_q      = 1'b0;
  end

  assign watch_count  = population(members(watch));
  assign watch_length = (watch_count == '0) ? '0 : length_of_q[index_of(oldest(members(watch)))];
  assign watch_slot   = watch[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    end_count_q  <= {end_count_q[WINDOW-2:0], watch_count};
    end_length_q <= {end_length_q[WINDOW-2:0], watch_length};
    enq_seen_q   <= {enq_seen_q[WINDOW-2:0], enq_fire && enq_index == watch};
    head_asked_q <= head_valid && head_service == SERVICE_W'(watch >> SLOT_W);
    shown_q      <= nonempty[watch];
  end

  // Steps in issue order: step 0 is the end of t - 6, and cycle t - k adds
  // its state after the pop (step 11 - 2k) and after the enqueue (12 - 2k).
  localparam int unsigned STEPS = 2 * WINDOW + 1;

  logic [STEPS-1:0][CNT_W-1:0] step_count;
  logic [STEPS-1:0][LEN_W-1:0] step_length;

  always_comb begin
    step_count[0]  = end_count_q[WINDOW-1];
    step_length[0] = end_length_q[WINDOW-1];
    for (int unsigned k = WINDOW; k >= 1; k--) begin
      logic [CNT_W-1:0] count;
      logic [LEN_W-1:0] length;
      count = (k == 1) ? watch_count : end_count_q[k-2];
      length = (k == 1) ? watch_length : end_length_q[k-2];
      step_count[2*(WINDOW-k)+2] = count;
      step_length[2*(WINDOW-k)+2] = length;
      step_count[2*(WINDOW-k)+1] = count - CNT_W'(enq_seen_q[k-1]);
      step_length[2*(WINDOW-k)+1] = (count - CNT_W'(enq_seen_q[k-1]) == '0) ? '0 : length;
    end
  end

  // nonempty in cycle t reflects pops of t - 2 and enqueues of t - 3, and may
  // already show later ones (steps 7 to 10).
  logic nonempty_ok;

  always_comb begin
    nonempty_ok = 1'b0;
    for (int unsigned k = STEPS - 4; k < STEPS; k++) begin
      if ((step_count[k] != '0) == nonempty[watch]) nonempty_ok = 1'b1;
    end
`ifdef BQT_QM_CHECK_VIEW
    if (rst_n) begin
      assert (nonempty_ok);
    end
`endif
  end

  // head_rsp in cycle t answers the request of t - 1. It reflects pops of
  // t - 5 and enqueues of t - 4 (step 2, or step 4 after an enqueue in t - 4)
  // and every enqueue that nonempty showed at the request.
  logic head_ok;

  always_comb begin
    logic skipping;
    head_ok  = 1'b0;
    skipping = shown_q;
    for (int unsigned k = 2; k < STEPS; k++) begin
      if (k < 4 && enq_seen_q[3]) begin
        skipping = skipping;
      end else if (skipping && step_count[k] == '0) begin
        skipping = 1'b1;
      end else begin
        skipping = 1'b0;
        if (step_count[k] == '0) begin
          if (!head_rsp.more[watch_slot]) head_ok = 1'b1;
        end else if (head_rsp.more[watch_slot] == (step_count[k] > CNT_W'(1)) &&
                     head_rsp.length[watch_slot] == step_length[k]) begin
          head_ok = 1'b1;
        end
      end
    end
`ifdef BQT_QM_CHECK_VIEW
    if (head_asked_q) begin
      assert (head_ok);
    end
`endif
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // Overlaps that the proof must be able to reach
  logic              enq_last_q;
  logic [QIDX_W-1:0] enq_last_index_q;
  logic [ CNT_W-1:0] enq_last_count_q;

  initial enq_last_q = 1'b0;

  always_ff @(posedge clk) begin
    enq_last_q       <= enq_fire;
    enq_last_index_q <= enq_index;
    enq_last_count_q <= population(members(enq_index));
  end

`ifdef BQT_QM_COVER
  always_comb begin
    cover (pop_fire && enq_fire && pop_index == enq_index && population(members(pop_index)) == 1);
    cover (pop_fire && enq_last_q && pop_index == enq_last_index_q && enq_last_count_q == '0);
    cover (pop_fire && enq_last_q && pop_index == enq_last_index_q && enq_last_count_q == 1);
    cover (enq_fire && pop_last_q && population(members(enq_index)) == 1);
    cover (desc.valid && watch_count == 2 && pop_seen_q[1]);
    cover (head_asked_q && head_rsp.more[watch_slot] && step_count[STEPS-1] == 2);
  end
`endif

  // ==========================================================================
  // Cell links
  // ==========================================================================

  logic [CIDX_W-1:0] link_cell;

  always_ff @(posedge clk) begin
    link_cell <= link_cell;
  end


  logic              link_known_q;
  logic [CIDX_W-1:0] link_value_q;
  logic [       1:0] link_asked_q;
  logic [       1:0] link_check_q;
  logic [CIDX_W-1:0] link_expect_q[2];

  initial begin
    link_known_q = 1'b0;
    link_asked_q = '0;
    link_check_q = '0;
  end

  // Link of the watched cell including a write in this cycle
  logic              link_known;
  logic [CIDX_W-1:0] link_value;
  logic              link_match;

  always_comb begin
    link_known = link_known_q;
    link_value = link_value_q;
    if (link_write && link_write_cell[CIDX_W-1:0] == link_cell) begin
      link_known = 1'b1;
      link_value = link_write_next[CIDX_W-1:0];
    end
    link_match = link_read && link_read_cell[CIDX_W-1:0] == link_cell && link_known;
  end

  always_ff @(posedge clk) begin
    link_known_q     <= link_known;
    link_value_q     <= link_value;
    link_asked_q     <= {link_asked_q[0], link_read};
    link_check_q     <= {link_check_q[0], link_match};
    link_expect_q[0] <= link_value;
    link_expect_q[1] <= link_expect_q[0];
  end

`ifdef BQT_QM_CHECK_LINKS
  always_comb begin
    if (rst_n) begin
      assert (link_rd_rsp.valid == link_asked_q[1]);
    end
    if (link_check_q[1]) begin
      assert (link_rd_rsp.next == CELL_W'(link_expect_q[1]));
    end
  end
`endif

  // ==========================================================================
  // Invariants for induction
  // ==========================================================================

  // These tie the design's tables and pipeline to the reference lists, so
  // that the checks above hold in any state the invariants allow, however
  // long after reset. They are properties of the design like the others.
`ifdef BQT_QM_INDUCT
  typedef struct packed {
    logic [CIDX_W-1:0] head;
    logic [LEN_W-1:0]  head_length;
    logic [CIDX_W-1:0] tail;
    logic [CNT_W-1:0]  count;
  } state_t;

  typedef struct packed {
    logic [CIDX_W-1:0] next;
    logic [LEN_W-1:0]  length;
  } entry_t;

  localparam int unsigned PICKS = 4;

  function automatic logic [QIDX_W-1:0] pick_queue(int unsigned pick);
    return QIDX_W'({pick[1], {(QIDX_W - 2) {1'b0}}, pick[0]});
  endfunction

  // Stages 1 to 4 of the design and its held enqueue
  logic      [4:1]             stage_valid;
  logic      [4:1]             stage_pop;
  logic      [4:1][QIDX_W-1:0] stage_queue;
  logic      [4:1][CIDX_W-1:0] stage_packet;
  logic      [4:1][ LEN_W-1:0] stage_length;
  bqt_attr_t [4:1]             stage_attr;
  logic      [4:1][PORT_W-1:0] stage_port;
  logic      [4:1][PRIO_W-1:0] stage_prio;
  state_t    [4:2]             stage_state;
  logic                        held_valid;
  logic      [QIDX_W-1:0]      held_queue;
  logic      [CIDX_W-1:0]      held_packet;

  always_comb begin
    stage_valid[1]  = u_qm.s1_q.valid;
    stage_pop[1]    = u_qm.s1_q.kind;
    stage_queue[1]  = u_qm.s1_q.queue_index;
    stage_packet[1] = u_qm.s1_q.packet;
    stage_length[1] = u_qm.s1_q.length;
    stage_attr[1]   = u_qm.s1_q.attr;
    stage_port[1]   = u_qm.s1_q.port;
    stage_prio[1]   = u_qm.s1_q.prio;
    stage_valid[2]  = u_qm.s2_q.valid;
    stage_pop[2]    = u_qm.s2_q.kind;
    stage_queue[2]  = u_qm.s2_q.queue_index;
    stage_packet[2] = u_qm.s2_q.packet;
    stage_length[2] = u_qm.s2_q.length;
    stage_attr[2]   = u_qm.s2_q.attr;
    stage_port[2]   = u_qm.s2_q.port;
    stage_prio[2]   = u_qm.s2_q.prio;
    stage_state[2]  = state_t'(u_qm.s2_state);
    stage_valid[3]  = u_qm.s3_q.valid;
    stage_pop[3]    = u_qm.s3_q.kind;
    stage_queue[3]  = u_qm.s3_q.queue_index;
    stage_packet[3] = u_qm.s3_q.packet;
    stage_length[3] = u_qm.s3_q.length;
    stage_attr[3]   = u_qm.s3_q.attr;
    stage_port[3]   = u_qm.s3_q.port;
    stage_prio[3]   = u_qm.s3_q.prio;
    stage_state[3]  = state_t'(u_qm.s3_state);
    stage_valid[4]  = u_qm.s4_q.valid;
    stage_pop[4]    = u_qm.s4_q.kind;
    stage_queue[4]  = u_qm.s4_q.queue_index;
    stage_packet[4] = u_qm.s4_q.packet;
    stage_length[4] = u_qm.s4_q.length;
    stage_attr[4]   = u_qm.s4_q.attr;
    stage_port[4]   = u_qm.s4_q.port;
    stage_prio[4]   = u_qm.s4_q.prio;
    stage_state[4]  = state_t'(u_qm.s4_q.state);
    held_valid      = u_qm.enq_held_q;
    held_queue      = u_qm.enq_held_req_q.queue[QIDX_W-1:0];
    held_packet     = u_qm.enq_held_req_q.packet[CIDX_W-1:0];
  end

  // The operation that left stage 4 in the last cycle
  logic              stage5_valid_q;
  logic [QIDX_W-1:0] stage5_queue_q;

  initial stage5_valid_q = 1'b0;

  always_ff @(posedge clk) begin
    stage5_valid_q <= rst_n && stage_valid[4];
    stage5_queue_q <= stage_queue[4];
  end

  // Contents of a queue after the operation in stage k: the reference with
  // the younger operations in flight taken back
  function automatic logic [CELLS-1:0] after_stage(logic [QIDX_W-1:0] queue, int unsigned k);
    logic [CELLS-1:0] result;
    result = members(queue);
    for (int unsigned j = 1; j < k; j++) begin
      if (stage_valid[j] && stage_pop[j] && stage_queue[j] == queue) begin
        result[pop_packet_q[j-1]] = 1'b1;
      end
    end
    for (int unsigned j = 1; j < k; j++) begin
      if (stage_valid[j] && !stage_pop[j] && stage_queue[j] == queue) begin
        result[stage_packet[j]] = 1'b0;
      end
    end
    if (held_valid && held_queue == queue) result[held_packet] = 1'b0;
    return result;
  endfunction

  function automatic logic [CELLS-1:0] youngest(logic [CELLS-1:0] set);
    logic [CELLS-1:0] result;
    for (int unsigned p = 0; p < CELLS; p++) begin
      result[p] = set[p];
      for (int unsigned x = 0; x < CELLS; x++) begin
        if (set[x] && x != p && before_q[p][x]) result[p] = 1'b0;
      end
    end
    return result;
  endfunction

  // A queue state word against a set of packets
  function automatic logic state_matches(state_t state, logic [CELLS-1:0] set);
    if (set == '0) return state == '0;
    return state.count == population(set) && state.head == index_of(oldest(set)) &&
        state.head_length == length_of_q[index_of(oldest(set))] &&
        state.tail == index_of(youngest(set));
  endfunction

  // Packets of a queue that are queued or popped and not yet described
  function automatic logic [CELLS-1:0] group(logic [QIDX_W-1:0] queue);
    logic [CELLS-1:0] result;
    for (int unsigned p = 0; p < CELLS; p++) begin
      result[p] = (present_q[p] || pending_q[p]) && queue_of_q[p] == queue;
    end
    return result;
  endfunction

  // Enqueues whose link and attributes are not written yet
  logic [CELLS-1:0] unwritten;
  logic [CELLS-1:0] pending_expected;

  always_comb begin
    unwritten = '0;
    for (int unsigned j = 1; j <= 2; j++) begin
      if (stage_valid[j] && !stage_pop[j]) unwritten[stage_packet[j]] = 1'b1;
    end
    if (held_valid) unwritten[held_packet] = 1'b1;

    pending_expected = '0;
    for (int unsigned k = 0; k < AGES; k++) begin
      if (pop_seen_q[k]) pending_expected[pop_packet_q[k]] = 1'b1;
    end
  end

  always_comb begin
    // Reset and sweep
    if (!rst_n || !init_done) begin
      assert (present_q == '0 && pending_q == '0 && pop_seen_q == '0);
      assert (note_direct_q == '0 && note_held_q == '0);
      assert (stage_valid == '0 && !held_valid && !stage5_valid_q);
    end
    if (rst_n && u_qm.init_done_q) assert (!u_qm.sweeping_q && !u_qm.u_head.sweeping_q);
    if (rst_n) assert (pop_last_q == pop_seen_q[0]);

    // Reference lists
    assert ((present_q & pending_q) == '0);
    assert (pending_q == pending_expected);
    for (int unsigned x = 0; x < CELLS; x++) begin
      if (present_q[x] || pending_q[x]) begin
        assert (queue_of_q[x] == pick_queue({queue_of_q[x][QIDX_W-1], queue_of_q[x][0]}));
        assert (length_of_q[x][LEN_W-1:2] == 1);
        assert (attr_of_q[x] == bqt_attr_t'(ATTR_W'(attr_of_q[x][2:0])));
        assert (!before_q[x][x]);
      end
    end
    // A popped packet is unordered against packets queued after its pop,
    // so the order is total only within what each stage sees
    for (int unsigned pick = 0; pick < PICKS; pick++) begin
      logic [CELLS-1:0] set;
      set = group(pick_queue(pick));
      for (int unsigned x = 0; x < CELLS; x++) begin
        for (int unsigned y = 0; y < CELLS; y++) begin
          if (x != y && set[x] && set[y]) begin
            assert (!(before_q[x][y] && before_q[y][x]));
            for (int unsigned z = 0; z < CELLS; z++) begin
              if (set[z]) assert (!(before_q[x][y] && before_q[y][z] && before_q[z][x]));
            end
          end
        end
      end
      for (int unsigned k = 1; k <= 6; k++) begin
        set = (k == 6) ? members(pick_queue(pick)) : after_stage(pick_queue(pick), k);
        for (int unsigned x = 0; x < CELLS; x++) begin
          for (int unsigned y = 0; y < CELLS; y++) begin
            if (x != y && set[x] && set[y]) assert (before_q[x][y] || before_q[y][x]);
          end
        end
      end
    end

    // Pops in flight
    for (int unsigned k = 0; k < AGES; k++) begin
      if (rst_n) assert (pop_seen_q[k] == (stage_valid[k+1] && stage_pop[k+1]));
      if (pop_seen_q[k]) begin
        assert (stage_queue[k+1] == pop_queue_q[k]);
        assert (stage_port[k+1] == pop_port_q[k]);
        assert (stage_prio[k+1] == pop_prio_q[k]);
        assert (queue_of_q[pop_packet_q[k]] == pop_queue_q[k]);
        if (k > 0) assert (stage_packet[k+1] == pop_packet_q[k]);
        assert (oldest(after_stage(pop_queue_q[k], k + 2)) == CELLS'(1) << pop_packet_q[k]);
        if (k + 1 < AGES) assert (!pop_seen_q[k+1]);
        for (int unsigned j = k + 1; j < AGES; j++) begin
          if (pop_seen_q[j]) assert (pop_packet_q[j] != pop_packet_q[k]);
        end
      end
    end

    // Enqueues in flight, which are the youngest packets of their queue in
    // issue order
    if (rst_n) begin
      assert (held_valid == note_held_q[0]);
      assert (u_qm.enq_taken_q == (note_direct_q[0] || note_held_q[0]));
      for (int unsigned k = 1; k <= 4; k++) begin
        assert ((stage_valid[k] && !stage_pop[k]) == (note_direct_q[k-1] || note_held_q[k]));
        if (note_direct_q[k-1]) assert (stage_queue[k] == note_index_q[k-1]);
        if (note_held_q[k]) assert (stage_queue[k] == note_index_q[k]);
      end
      assert (u_qm.enq_note_q.valid == (stage_valid[2] && !stage_pop[2]));
    end
    if (held_valid) assert (u_qm.enq_held_req_q.valid && held_queue == note_index_q[0]);
    for (int unsigned k = 0; k < AGES; k++) begin
      if (note_held_q[k]) assert (pop_seen_q[k] && !note_direct_q[k]);
    end
    if (u_qm.enq_note_q.valid) begin
      assert (u_qm.enq_note_q.queue == QUEUE_W'(stage_queue[2]));
    end
    for (int unsigned k = 1; k <= 5; k++) begin
      logic              valid;
      logic [QIDX_W-1:0] queue;
      logic [CIDX_W-1:0] packet;
      logic [ LEN_W-1:0] length;
      bqt_attr_t         attr;
      if (k <= 4) begin
        valid  = stage_valid[k] && !stage_pop[k];
        queue  = stage_queue[k];
        packet = stage_packet[k];
        length = stage_length[k];
        attr   = stage_attr[k];
      end else begin
        valid  = held_valid;
        queue  = held_queue;
        packet = held_packet;
        length = u_qm.enq_held_req_q.length;
        attr   = u_qm.enq_held_req_q.attr;
      end
      if (valid) begin
        logic popped_later;
        popped_later = 1'b0;
        for (int unsigned j = 1; j < k && j <= 4; j++) begin
          if (stage_valid[j] && stage_pop[j] && pop_packet_q[j-1] == packet) popped_later = 1'b1;
        end
        assert (present_q[packet] || popped_later);
        assert (queue_of_q[packet] == queue);
        assert (length == length_of_q[packet]);
        assert (attr == attr_of_q[packet]);
        begin
          logic [CELLS-1:0] earlier;
          logic [CELLS-1:0] others;
          logic [CELLS-1:0] later;
          earlier = after_stage(queue, (k <= 4) ? k + 1 : 1);
          others  = group(queue);
          later   = '0;
          for (int unsigned j = 1; j < k && j <= 4; j++) begin
            if (stage_valid[j] && !stage_pop[j] && stage_queue[j] == queue) begin
              later[stage_packet[j]] = 1'b1;
            end
          end
          if (k <= 4 && held_valid && held_queue == queue) later[held_packet] = 1'b1;
          for (int unsigned x = 0; x < CELLS; x++) begin
            if (others[x] && x != int'(packet)) begin
              assert (before_q[x][packet] == earlier[x]);
              if (before_q[packet][x]) assert (later[x]);
            end
          end
        end
      end
    end

    // State table, with the operations in flight not yet written
    for (int unsigned index = 0; index < QUEUES; index++) begin
      logic [QIDX_W-1:0] queue;
      queue = QIDX_W'(index);
      if (rst_n && (!u_qm.sweeping_q || queue < u_qm.sweep_addr_q)) begin
        assert (state_matches(state_t'(u_qm.u_state.g_flops.mem[queue]), after_stage(queue, 5)));
      end
      if (rst_n) begin
        assert (u_qm.nonempty_q[queue] == (after_stage(queue, 2) != '0));
      end
    end
    if (stage5_valid_q) begin
      assert (state_t'(u_qm.s5_state_q) == state_t'(u_qm.u_state.g_flops.mem[stage5_queue_q]));
    end

    // Stage 1 read and forwarding
    if (rst_n) begin
      if (stage_valid[1]) begin
        for (int unsigned k = 2; k <= 4; k++) begin
          assert (u_qm.match_q[k] == (stage_valid[k] && stage_queue[k] == stage_queue[1]));
        end
        assert (u_qm.match_q[5] == (stage5_valid_q && stage5_queue_q == stage_queue[1]));
        if (!u_qm.match_q[5]) begin
          assert (u_qm.u_state.g_flops.rdata_q == u_qm.u_state.g_flops.mem[stage_queue[1]]);
        end
      end else begin
        assert (u_qm.match_q == '0);
      end
    end

    // Queue states carried by stages 2 to 4
    for (int unsigned k = 2; k <= 4; k++) begin
      if (stage_valid[k]) begin
        logic [CELLS-1:0] set;
        set = after_stage(stage_queue[k], k);
        if (k == 2 && stage_pop[k]) begin
          assert (stage_state[k].count == population(set));
          assert (stage_state[k].tail == ((set == '0) ? '0 : index_of(youngest(set))));
          assert (stage_state[k].head == '0 && stage_state[k].head_length == '0);
        end else begin
          assert (state_matches(stage_state[k], set));
        end
      end
    end

    // Stage 2 enqueue links behind the old tail, and one right behind a pop
    // of its queue waits for the new head
    if (stage_valid[2] && !stage_pop[2]) begin
      logic [CELLS-1:0] earlier;
      earlier = after_stage(stage_queue[2], 3);
      assert (u_qm.s2_q.link_en == (earlier != '0));
      if (earlier != '0) assert (u_qm.s2_q.link == index_of(youngest(earlier)));
      assert (u_qm.s2_q.head_wait == (earlier != '0 && stage_valid[3] && stage_pop[3] &&
                                      stage_queue[3] == stage_queue[2]));
    end
    if (stage_valid[2] && stage_pop[2]) assert (!u_qm.s2_q.head_wait);

    // Packet links and attributes
    for (int unsigned pick = 0; pick < PICKS; pick++) begin
      logic [CELLS-1:0] set;
      set = group(pick_queue(pick));
      for (int unsigned p = 0; p < CELLS; p++) begin
        for (int unsigned x = 0; x < CELLS; x++) begin
          if (set[p] && set[x] && p != x && before_q[p][x]) begin
            logic between;
            between = 1'b0;
            for (int unsigned z = 0; z < CELLS; z++) begin
              if (set[z] && before_q[p][z] && before_q[z][x]) between = 1'b1;
            end
            if (!between && !unwritten[x]) begin
              assert (entry_t'(u_qm.u_packet.g_flops.mem[p]) == entry_t'({CIDX_W'(x), length_of_q[x]}));
            end
            if (!between && pop_seen_q[2] && pop_packet_q[2] == p) begin
              assert (entry_t'(u_qm.u_packet.g_flops.rdata_q) == entry_t'({CIDX_W'(x), length_of_q[x]}));
            end
          end
        end
      end
    end
    for (int unsigned p = 0; p < CELLS; p++) begin
      if ((present_q[p] || pending_q[p]) && !unwritten[p]) begin
        assert (bqt_attr_t'(u_qm.u_attr.g_flops.mem[p]) == attr_of_q[p]);
      end
    end
    if (pop_seen_q[2]) begin
      assert (bqt_attr_t'(u_qm.u_attr.g_flops.rdata_q) == attr_of_q[pop_packet_q[2]]);
    end
  end

  // Packet of the enqueue taken in cycle t - 1 - age
  function automatic logic [CIDX_W-1:0] enq_packet_of(int unsigned age);
    if (note_held_q[age]) return (age == 0) ? held_packet : stage_packet[age];
    return stage_packet[age+1];
  endfunction

  // Contents of a queue at the end of cycle t - 2 - age
  function automatic logic [CELLS-1:0] history(logic [QIDX_W-1:0] queue, int unsigned age);
    logic [CELLS-1:0] result;
    result = members(queue);
    for (int unsigned j = 0; j <= age; j++) begin
      if (pop_seen_q[j] && pop_queue_q[j] == queue) result[pop_packet_q[j]] = 1'b1;
    end
    for (int unsigned j = 0; j <= age; j++) begin
      if ((note_direct_q[j] || note_held_q[j]) && note_index_q[j] == queue) begin
        result[enq_packet_of(j)] = 1'b0;
      end
    end
    return result;
  endfunction

  // Head copy against the state table, and its read and forwarding
  localparam int unsigned SERVICES = CFG.services;
  localparam int unsigned SVC_W = (SERVICES > 1) ? $clog2(SERVICES) : 1;

  typedef struct packed {
    logic [LEN_W-1:0] length;
    logic             more;
  } copy_t;

  logic                 asked_q;
  logic [SERVICE_W-1:0] asked_service_q;

  initial asked_q = 1'b0;

  always_ff @(posedge clk) begin
    asked_q         <= rst_n && head_valid;
    asked_service_q <= head_service;
  end

  always_comb begin
    if (!rst_n) begin
      assert (end_count_q == '0 && end_length_q == '0 && enq_seen_q == '0);
      assert (!shown_q && !head_asked_q && !asked_q && !pop_last_q);
    end
    if (rst_n) begin
      if (u_qm.u_head.sweeping_q) begin
        assert (u_qm.sweeping_q && u_qm.sweep_addr_q == QIDX_W'(u_qm.u_head.sweep_addr_q));
        assert (int'(u_qm.u_head.sweep_addr_q) < SERVICES);
      end
      assert (u_qm.u_head.last_update_q.valid == stage5_valid_q);
      if (stage5_valid_q) begin
        assert (u_qm.u_head.last_update_q.service == SVC_W'(stage5_queue_q >> SLOT_W));
        assert (u_qm.u_head.last_update_q.slot == stage5_queue_q[SLOT_W-1:0]);
        assert (u_qm.u_head.last_update_q.length == u_qm.s5_state_q.head_length);
        assert (u_qm.u_head.last_update_q.more == (u_qm.s5_state_q.count > CNT_W'(1)));
      end
      if (asked_q) assert (u_qm.u_head.req_service_q == SVC_W'(asked_service_q));
      for (int unsigned k = 0; k < NOTES; k++) begin
        assert (enq_seen_q[k] == ((note_direct_q[k] || note_held_q[k]) && note_index_q[k] == watch));
      end
      assert (shown_q == (after_stage(watch, 3) != '0));
      for (int unsigned i = 0; i < AGES; i++) begin
        logic [CELLS-1:0] set;
        set = history(watch, i);
        assert (end_count_q[i] == population(set));
        assert (end_length_q[i] == ((set == '0) ? '0 : length_of_q[index_of(oldest(set))]));
        for (int unsigned x = 0; x < CELLS; x++) begin
          for (int unsigned y = 0; y < CELLS; y++) begin
            if (x != y && set[x] && set[y]) assert (before_q[x][y] || before_q[y][x]);
          end
        end
      end
    end
  end

  for (genvar slot = 0; slot < SVC_QUEUES; slot++) begin : g_copy
    for (genvar service = 0; service < SERVICES; service++) begin : g_service
      localparam int unsigned QUEUE = service * SVC_QUEUES + slot;

      always_comb begin
        state_t entry;
        copy_t  copy;
        entry = state_t'(u_qm.u_state.g_flops.mem[QUEUE]);
        copy  = copy_t'(u_qm.u_head.g_slot[slot].u_copy.g_flops.mem[service]);
        if (rst_n && (!u_qm.u_head.sweeping_q || service < int'(u_qm.u_head.sweep_addr_q))) begin
          if (!init_done) assert (copy == '0);
          if (!u_qm.sweeping_q || QUEUE < int'(u_qm.sweep_addr_q)) begin
            assert (copy.length == entry.head_length && copy.more == (entry.count > CNT_W'(1)));
          end
        end
      end
    end

    always_comb begin
      if (rst_n && asked_q && !(stage5_valid_q && stage5_queue_q == QIDX_W'(
          SVC_W'(asked_service_q) * SVC_QUEUES + slot))) begin
        assert (u_qm.u_head.g_slot[slot].u_copy.g_flops.rdata_q ==
                u_qm.u_head.g_slot[slot].u_copy.g_flops.mem[SVC_W'(asked_service_q)]);
      end
    end
  end
`endif

endmodule
