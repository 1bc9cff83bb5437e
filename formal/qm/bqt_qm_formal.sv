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
  localparam int unsigned DESC_SLOTS = 4;
  localparam int unsigned DESC_LIMIT = 8;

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

  logic [DESC_SLOTS-1:0][QIDX_W-1:0] desc_queue_q;
  logic [DESC_SLOTS-1:0][CIDX_W-1:0] desc_packet_q;
  logic [DESC_SLOTS-1:0][PORT_W-1:0] desc_port_q;
  logic [DESC_SLOTS-1:0][PRIO_W-1:0] desc_prio_q;
  logic [DESC_SLOTS-1:0][       3:0] desc_age_q;
  logic [           1:0]             desc_read_q;
  logic [           1:0]             desc_write_q;
  logic [           2:0]             desc_count_q;
  logic [DESC_SLOTS-1:0][QIDX_W-1:0] note_queue_q;
  logic [           1:0]             note_read_q;
  logic [           1:0]             note_write_q;
  logic [           2:0]             note_count_q;

  initial begin
    desc_read_q  = '0;
    desc_write_q = '0;
    desc_count_q = '0;
    note_read_q  = '0;
    note_write_q = '0;
    note_count_q = '0;
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DESC_SLOTS; i++) begin
      if (desc_age_q[i] != 4'hF) desc_age_q[i] <= desc_age_q[i] + 1'b1;
    end
    if (pop_fire) begin
      desc_queue_q[desc_write_q]  <= pop_index;
      desc_packet_q[desc_write_q] <= popped;
      desc_port_q[desc_write_q]   <= PORT_W'(pop_port);
      desc_prio_q[desc_write_q]   <= PRIO_W'(pop_prio);
      desc_age_q[desc_write_q]    <= '0;
      desc_write_q                <= desc_write_q + 1'b1;
    end
    if (desc.valid) desc_read_q <= desc_read_q + 1'b1;
    desc_count_q <= desc_count_q + 3'(pop_fire) - 3'(desc.valid);

    if (enq_fire) begin
      note_queue_q[note_write_q] <= enq_index;
      note_write_q               <= note_write_q + 1'b1;
    end
    if (enq_note.valid) note_read_q <= note_read_q + 1'b1;
    note_count_q <= note_count_q + 3'(enq_fire) - 3'(enq_note.valid);
  end

`ifdef BQT_QM_CHECK_ORDER
  always_comb begin
    if (desc.valid) begin
      assert (desc_count_q != '0);
      assert (desc.queue == QUEUE_W'(desc_queue_q[desc_read_q]));
      assert (desc.packet == CELL_W'(desc_packet_q[desc_read_q]));
      assert (desc.port == desc_port_q[desc_read_q]);
      assert (desc.prio == desc_prio_q[desc_read_q]);
      assert (desc.attr == attr_of_q[desc_packet_q[desc_read_q]]);
    end
    assert (desc_count_q == '0 || desc_age_q[desc_read_q] <= DESC_LIMIT);
    assert (desc_count_q < DESC_SLOTS);

    if (enq_note.valid) begin
      assert (note_count_q != '0);
      assert (enq_note.queue == QUEUE_W'(note_queue_q[note_read_q]));
      assert (nonempty[enq_note.queue[QIDX_W-1:0]]);
    end
    assert (note_count_q < DESC_SLOTS);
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
    cover (desc.valid && watch_count == 2 && desc_count_q == 2);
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

endmodule
