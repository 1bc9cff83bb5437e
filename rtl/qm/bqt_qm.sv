// ============================================================================
// bqt_qm.sv
// Queue manager, cell and packet lists
// ============================================================================

module bqt_qm
  import bqt_pkg::*;
#(
    parameter bqt_cfg_t CFG           = BQT_CFG_FULL,
    parameter type      link_wr_t     = bqt_link_wr_t,
    parameter type      link_rd_req_t = bqt_link_rd_req_t,
    parameter type      link_rd_rsp_t = bqt_link_rd_rsp_t,
    parameter type      enq_req_t     = bqt_enq_req_t,
    parameter type      enq_note_t    = bqt_enq_note_t,
    parameter type      head_req_t    = bqt_head_req_t,
    parameter type      head_rsp_t    = bqt_head_rsp_t,
    parameter type      pop_req_t     = bqt_pop_req_t,
    parameter type      desc_t        = bqt_desc_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Cell links
    input  link_wr_t     link_wr,
    input  link_rd_req_t link_rd_req,
    output link_rd_rsp_t link_rd_rsp,

    // Enqueue
    input  enq_req_t  enq_req,
    output logic      enq_ready,
    output enq_note_t enq_note,

    // Scheduler view
    output logic      [cfg_queues(CFG)-1:0] nonempty,
    input  head_req_t                       head_req,
    output head_rsp_t                       head_rsp,

    // Pop and descriptor
    input  pop_req_t pop_req,
    output desc_t    desc
);

  localparam int unsigned QUEUES = cfg_queues(CFG);
  localparam int unsigned QIDX_W = $clog2(QUEUES);
  localparam int unsigned SERVICES = CFG.services;
  localparam int unsigned SVC_W = (SERVICES > 1) ? $clog2(SERVICES) : 1;
  localparam int unsigned SLOT_W = $clog2(SVC_QUEUES);
  localparam int unsigned CELLS = cfg_cells(CFG);
  localparam int unsigned CIDX_W = $clog2(CELLS);
  localparam int unsigned CNT_W = $clog2(CELLS + 1);

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef enum logic {
    OP_ENQ = 1'b0,
    OP_POP = 1'b1
  } op_kind_e;

  typedef struct packed {
    logic [CIDX_W-1:0] head;
    logic [LEN_W-1:0]  head_length;
    logic [CIDX_W-1:0] tail;
    logic [CNT_W-1:0]  count;
  } queue_state_t;

  // Successor of a packet in its queue
  typedef struct packed {
    logic [CIDX_W-1:0] next;
    logic [LEN_W-1:0]  length;
  } packet_entry_t;

  // One enqueue or pop in flight
  typedef struct packed {
    logic              valid;
    op_kind_e          kind;
    logic [QIDX_W-1:0] queue_index;
    logic [CIDX_W-1:0] packet;
    logic [LEN_W-1:0]  length;
    bqt_attr_t         attr;
    logic [PORT_W-1:0] port;
    logic [PRIO_W-1:0] prio;
    queue_state_t      state;
    logic              head_wait;
    logic              link_en;
    logic [CIDX_W-1:0] link;
  } op_t;

  typedef struct packed {
    logic              valid;
    logic [SVC_W-1:0]  service;
    logic [SLOT_W-1:0] slot;
    logic [LEN_W-1:0]  length;
    logic              more;
  } head_update_t;

  function automatic op_t enqueue_op(enq_req_t request);
    op_t op;
    op             = '0;
    op.valid       = request.valid;
    op.kind        = OP_ENQ;
    op.queue_index = request.queue[QIDX_W-1:0];
    op.packet      = request.packet[CIDX_W-1:0];
    op.length      = request.length;
    op.attr        = request.attr;
    return op;
  endfunction

  // ==========================================================================
  // Post-reset sweep
  // ==========================================================================

  logic              sweeping_q;
  logic [QIDX_W-1:0] sweep_addr_q;
  logic              head_sweep_done;
  logic              init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q   <= 1'b1;
      sweep_addr_q <= '0;
      init_done_q  <= 1'b0;
    end else begin
      if (sweeping_q) begin
        sweep_addr_q <= sweep_addr_q + 1'b1;
        if (int'(sweep_addr_q) == QUEUES - 1) begin
          sweeping_q <= 1'b0;
        end
      end
      init_done_q <= !sweeping_q && head_sweep_done;
    end
  end

  assign init_done = init_done_q;

  // ==========================================================================
  // Issue
  // ==========================================================================

  // A pop and an enqueue in one cycle take effect pop first. The enqueue waits
  // one cycle for the queue-state read port, which is free then because pops
  // are at least two cycles apart.
  logic     enq_take;
  logic     enq_taken_q;
  logic     enq_held_q;
  enq_req_t enq_held_req_q;
  op_t      issue;

  assign enq_ready = init_done_q && !enq_taken_q && !enq_held_q;
  assign enq_take  = enq_req.valid && enq_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_taken_q <= 1'b0;
      enq_held_q  <= 1'b0;
    end else begin
      enq_taken_q <= enq_take;
      enq_held_q  <= enq_take && pop_req.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_take) begin
      enq_held_req_q <= enq_req;
    end
  end

  always_comb begin
    issue = '0;
    if (pop_req.valid) begin
      issue.valid = 1'b1;
      issue.kind = OP_POP;
      issue.queue_index = pop_req.queue[QIDX_W-1:0];
      issue.port = pop_req.port;
      issue.prio = pop_req.prio;
    end else if (enq_held_q) begin
      issue = enqueue_op(enq_held_req_q);
    end else if (enq_take) begin
      issue = enqueue_op(enq_req);
    end
  end

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  // The queue state is read at issue and modified in stage 1. Stage 2 uses
  // the packet tables, stage 3 takes their data and stage 4 writes the queue
  // state back. Stage 5 keeps that write one more cycle, because a read in the
  // same cycle does not see it.
  op_t s1_q;
  op_t s2_q;
  op_t s3_q;
  // Stage 4 still carries the whole operation, and synthesis drops the
  // fields it no longer reads
  /* verilator lint_off UNUSEDSIGNAL */
  op_t s4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  queue_state_t s5_state_q;
  op_t s2_next;
  op_t s3_next;
  op_t s4_next;

  // Older operations on the same queue, by the stage they reach next cycle
  logic [5:2] match;
  logic [5:2] match_q;

  assign match[2] = s1_q.valid && (s1_q.queue_index == issue.queue_index);
  assign match[3] = s2_q.valid && (s2_q.queue_index == issue.queue_index);
  assign match[4] = s3_q.valid && (s3_q.queue_index == issue.queue_index);
  assign match[5] = s4_q.valid && (s4_q.queue_index == issue.queue_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q    <= '0;
      s2_q    <= '0;
      s3_q    <= '0;
      s4_q    <= '0;
      s5_state_q <= '0;
      match_q <= '0;
    end else begin
      s1_q    <= issue;
      s2_q    <= s1_q.valid ? s2_next : '0;
      s3_q    <= s2_q.valid ? s3_next : '0;
      s4_q    <= s3_q.valid ? s4_next : '0;
      s5_state_q <= s4_q.state;
      match_q <= issue.valid ? match : '0;
    end
  end

  // ==========================================================================
  // Tables
  // ==========================================================================

  queue_state_t              state_rdata;
  logic         [QIDX_W-1:0] state_waddr;
  queue_state_t              state_wdata;

  assign state_waddr = sweeping_q ? sweep_addr_q : s4_q.queue_index;
  assign state_wdata = sweeping_q ? '0 : s4_q.state;

  bqt_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH($bits(queue_state_t))
  ) u_state (
      .clk  (clk),
      .re   (issue.valid),
      .raddr(issue.queue_index),
      .rdata(state_rdata),
      .we   (sweeping_q || s4_q.valid),
      .waddr(state_waddr),
      .wdata(state_wdata),
      .wmask('1)
  );

  // Every access to the packet tables is made in stage 2, one operation a
  // cycle, so they see the enqueues and pops in issue order unaided.
  logic                       table_we;
  logic                       packet_en;
  logic          [CIDX_W-1:0] packet_addr;
  packet_entry_t              packet_wdata;
  packet_entry_t              packet_rdata;
  bqt_attr_t                  attr_rdata;

  assign table_we            = (s2_q.kind == OP_ENQ);
  assign packet_en           = s2_q.valid && ((s2_q.kind == OP_POP) || s2_q.link_en);
  assign packet_addr         = table_we ? s2_q.link : s2_q.packet;
  assign packet_wdata.next   = s2_q.packet;
  assign packet_wdata.length = s2_q.length;

  bqt_ram_sp #(
      .DEPTH(CELLS),
      .WIDTH($bits(packet_entry_t))
  ) u_packet (
      .clk  (clk),
      .en   (packet_en),
      .we   (table_we),
      .addr (packet_addr),
      .wdata(packet_wdata),
      .rdata(packet_rdata)
  );

  bqt_ram_sp #(
      .DEPTH(CELLS),
      .WIDTH(ATTR_W)
  ) u_attr (
      .clk  (clk),
      .en   (s2_q.valid),
      .we   (table_we),
      .addr (s2_q.packet),
      .wdata(s2_q.attr),
      .rdata(attr_rdata)
  );

  // ==========================================================================
  // Late heads
  // ==========================================================================

  // The packet table answers the pop in stage 3. Its successor becomes that
  // pop's new head and the head of an enqueue just behind it.
  queue_state_t s2_state;
  queue_state_t s3_state;

  always_comb begin
    s2_state = s2_q.state;
    if (s2_q.head_wait) begin
      s2_state.head        = packet_rdata.next;
      s2_state.head_length = packet_rdata.length;
    end

    s3_state = s3_q.state;
    if (s3_q.kind == OP_POP && s3_q.state.count != '0) begin
      s3_state.head        = packet_rdata.next;
      s3_state.head_length = packet_rdata.length;
    end
  end

  // ==========================================================================
  // Stage 1 read-modify-write
  // ==========================================================================

  // Youngest older operation on the same queue. A pop in stage 2 has no new
  // head yet, so an enqueue right behind it takes that head one cycle later.
  queue_state_t base;
  logic         base_head_wait;

  always_comb begin
    base           = state_rdata;
    base_head_wait = 1'b0;
    if (match_q[2]) begin
      base           = s2_state;
      base_head_wait = (s2_q.kind == OP_POP);
    end else if (match_q[3]) begin
      base = s3_state;
    end else if (match_q[4]) begin
      base = s4_q.state;
    end else if (match_q[5]) begin
      base = s5_state_q;
    end
  end

  always_comb begin
    s2_next           = s1_q;
    s2_next.head_wait = 1'b0;
    s2_next.link_en   = 1'b0;
    s2_next.link      = base.tail;
    if (s1_q.kind == OP_ENQ) begin
      s2_next.state = base;
      if (base.count == '0) begin
        s2_next.state.head        = s1_q.packet;
        s2_next.state.head_length = s1_q.length;
      end
      s2_next.state.tail  = s1_q.packet;
      s2_next.state.count = base.count + 1'b1;
      s2_next.head_wait   = (base.count != '0) && base_head_wait;
      s2_next.link_en     = (base.count != '0);
    end else begin
      // An emptied queue keeps zeros, so its head copy reads as no frame
      s2_next.packet            = base.head;
      s2_next.state.head        = '0;
      s2_next.state.head_length = '0;
      s2_next.state.tail        = (base.count == CNT_W'(1)) ? '0 : base.tail;
      s2_next.state.count       = base.count - 1'b1;
    end
  end

  // ==========================================================================
  // Stages 2 and 3
  // ==========================================================================

  always_comb begin
    s3_next           = s2_q;
    s3_next.state     = s2_state;
    s3_next.head_wait = 1'b0;
  end

  always_comb begin
    s4_next       = s3_q;
    s4_next.state = s3_state;
  end

  // ==========================================================================
  // Non-empty bits and enqueue notice
  // ==========================================================================

  logic      [QUEUES-1:0] nonempty_q;
  enq_note_t              enq_note_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= '0;
      enq_note_q <= '0;
    end else begin
      if (s1_q.valid) begin
        nonempty_q[s1_q.queue_index] <= (s1_q.kind == OP_ENQ) || (base.count != CNT_W'(1));
      end
      enq_note_q       <= '0;
      enq_note_q.valid <= s1_q.valid && (s1_q.kind == OP_ENQ);
      enq_note_q.queue <= QUEUE_W'(s1_q.queue_index);
    end
  end

  assign nonempty = nonempty_q;
  assign enq_note = enq_note_q;

  // ==========================================================================
  // Descriptor
  // ==========================================================================

  desc_t desc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q <= '0;
    end else begin
      desc_q        <= '0;
      desc_q.valid  <= s3_q.valid && (s3_q.kind == OP_POP);
      desc_q.port   <= s3_q.port;
      desc_q.prio   <= s3_q.prio;
      desc_q.queue  <= QUEUE_W'(s3_q.queue_index);
      desc_q.packet <= CELL_W'(s3_q.packet);
      desc_q.attr   <= attr_rdata;
    end
  end

  assign desc = desc_q;

  // ==========================================================================
  // Head copy and cell links
  // ==========================================================================

  head_update_t next_update;
  head_update_t write_update;

  always_comb begin
    next_update.valid    = s3_q.valid && (s3_q.kind == OP_ENQ);
    next_update.service  = SVC_W'(s3_q.queue_index >> SLOT_W);
    next_update.slot     = s3_q.queue_index[SLOT_W-1:0];
    next_update.length   = s3_q.state.head_length;
    next_update.more     = s3_q.state.count > CNT_W'(1);

    write_update.valid   = s4_q.valid;
    write_update.service = SVC_W'(s4_q.queue_index >> SLOT_W);
    write_update.slot    = s4_q.queue_index[SLOT_W-1:0];
    write_update.length  = s4_q.state.head_length;
    write_update.more    = s4_q.state.count > CNT_W'(1);
  end

  bqt_qm_head #(
      .CFG       (CFG),
      .head_req_t(head_req_t),
      .head_rsp_t(head_rsp_t),
      .update_t  (head_update_t)
  ) u_head (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep_done  (head_sweep_done),
      .head_req    (head_req),
      .head_rsp    (head_rsp),
      .next_update (next_update),
      .write_update(write_update)
  );

  bqt_qm_links #(
      .CFG          (CFG),
      .link_wr_t    (link_wr_t),
      .link_rd_req_t(link_rd_req_t),
      .link_rd_rsp_t(link_rd_rsp_t)
  ) u_links (
      .clk        (clk),
      .rst_n      (rst_n),
      .link_wr    (link_wr),
      .link_rd_req(link_rd_req),
      .link_rd_rsp(link_rd_rsp)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Requests
  bqt_qm_enq_hold :
  assert property (enq_req.valid && !enq_ready |=> enq_req.valid && enq_req == $past(enq_req))
  else $error("bqt_qm: enqueue request dropped or changed before it was taken");

  bqt_qm_enq_one_per_slot :
  assert property (enq_take |=> !enq_take)
  else $error("bqt_qm: two enqueues in consecutive cycles");

  bqt_qm_pop_one_per_slot :
  assert property (pop_req.valid |=> !pop_req.valid)
  else $error("bqt_qm: two pops in consecutive cycles");

  bqt_qm_pop_after_init :
  assert property (pop_req.valid |-> init_done_q)
  else $error("bqt_qm: pop before the sweep finished");

  bqt_qm_pop_range :
  assert property (pop_req.valid |-> int'(pop_req.queue) < QUEUES)
  else $error("bqt_qm: pop of queue %0d outside the configuration", pop_req.queue);

  bqt_qm_enq_range :
  assert property (enq_take |-> int'(enq_req.queue) < QUEUES && int'(enq_req.packet) < CELLS)
  else $error("bqt_qm: enqueue outside the configuration");

  // Queue state
  bqt_qm_pop_nonempty :
  assert property (s1_q.valid && s1_q.kind == OP_POP |-> base.count != '0)
  else $error("bqt_qm: pop of empty queue %0d", s1_q.queue_index);

  bqt_qm_count_limit :
  assert property (s1_q.valid && s1_q.kind == OP_ENQ |-> int'(base.count) < CELLS)
  else $error("bqt_qm: packet count overflow on queue %0d", s1_q.queue_index);

  bqt_qm_held_enq_issues :
  assert property (enq_held_q |-> !pop_req.valid)
  else $error("bqt_qm: held enqueue blocked by a pop");

  bqt_qm_head_wait_source :
  assert property (s2_q.valid && s2_q.head_wait |->
      s3_q.valid && s3_q.kind == OP_POP && s3_q.queue_index == s2_q.queue_index)
  else $error("bqt_qm: enqueue waits for a head that no pop supplies");

  bqt_qm_head_wait_taken :
  assert property (s2_q.valid && s2_q.kind == OP_ENQ && s2_q.state.count > CNT_W'(1) &&
      s3_q.valid && s3_q.kind == OP_POP && s3_q.queue_index == s2_q.queue_index |->
      s2_q.head_wait)
  else $error("bqt_qm: enqueue behind a pop of queue %0d does not wait for the new head",
              s2_q.queue_index);

  bqt_qm_match_in_step :
  assert property (s1_q.valid |->
      match_q[2] == (s2_q.valid && s2_q.queue_index == s1_q.queue_index) &&
      match_q[3] == (s3_q.valid && s3_q.queue_index == s1_q.queue_index) &&
      match_q[4] == (s4_q.valid && s4_q.queue_index == s1_q.queue_index))
  else $error("bqt_qm: forwarding match out of step with the pipeline");

  // Results
  bqt_qm_desc_order :
  assert property (pop_req.valid |-> ##4 desc.valid && desc.queue == $past(pop_req.queue, 4))
  else $error("bqt_qm: descriptor missing or out of pop order");

  bqt_qm_desc_port :
  assert property (pop_req.valid |-> ##4 desc.port == $past(pop_req.port, 4))
  else $error("bqt_qm: descriptor port differs from its pop");

  bqt_qm_desc_prio :
  assert property (pop_req.valid |-> ##4 desc.prio == $past(pop_req.prio, 4))
  else $error("bqt_qm: descriptor priority differs from its pop");

  bqt_qm_desc_from_pop :
  assert property (desc.valid |-> $past(pop_req.valid, 4))
  else $error("bqt_qm: descriptor without a pop");

  // An enqueue beside a pop of the same cycle issues one cycle later
  logic enq_direct;
  logic enq_behind;

  assign enq_direct = enq_take && !pop_req.valid;
  assign enq_behind = enq_take && pop_req.valid;

  bqt_qm_enq_note_order :
  assert property (enq_direct |-> ##2 enq_note.valid && enq_note.queue == $past(enq_req.queue, 2))
  else $error("bqt_qm: enqueue notice missing or out of order");

  bqt_qm_enq_note_held_order :
  assert property (enq_behind |-> ##3 enq_note.valid && enq_note.queue == $past(enq_req.queue, 3))
  else $error("bqt_qm: notice of a held enqueue missing or out of order");

  bqt_qm_enq_note_from_enq :
  assert property (enq_note.valid |-> $past(enq_direct, 2) || $past(enq_behind, 3))
  else $error("bqt_qm: enqueue notice without an enqueue");

  bqt_qm_enq_note_shown :
  assert property (enq_note.valid |-> nonempty[enq_note.queue[QIDX_W-1:0]])
  else $error("bqt_qm: enqueue notice before the queue shows non-empty");
`endif

endmodule
