// ============================================================================
// bqt_qm_check.sv
// Queue manager order and head-view assertions
// ============================================================================

module bqt_qm_check
  import bqt_pkg::*;
#(
    parameter bqt_cfg_t CFG = BQT_CFG_FULL
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input bqt_enq_req_t                           enq_req,
    input logic                                   enq_ready,
    input logic             [cfg_queues(CFG)-1:0] nonempty,
    input bqt_head_req_t                          head_req,
    input bqt_head_rsp_t                          head_rsp,
    input bqt_pop_req_t                           pop_req,
    input bqt_desc_t                              desc,
    input bqt_link_wr_t                           link_wr,
    input bqt_link_rd_req_t                       link_rd_req,
    input bqt_link_rd_rsp_t                       link_rd_rsp
);

  localparam int WINDOW = 5;
  localparam int STEPS = 2 * WINDOW + 1;
  localparam int QUEUES = int'(cfg_queues(CFG));
  localparam int MOVED = 2 * (WINDOW + 1);
  localparam int WATCHED = MOVED + SVC_QUEUES + 1;

  // ==========================================================================
  // Reference lists
  // ==========================================================================

  typedef struct {
    int        packet;
    int        length;
    bqt_attr_t attr;
  } entry_t;

  // Queue state ahead of each operation of one cycle, pop first
  typedef struct {
    bit pop;
    int pop_queue;
    int pop_count;
    int pop_length;
    bit enq;
    int enq_queue;
    int enq_count;
    int enq_length;
  } event_t;

  entry_t    lists      [int]      [$];
  bqt_desc_t desc_expect[       $];
  event_t    events     [WINDOW+1];

  function automatic int count_of(int queue);
    return lists.exists(queue) ? lists[queue].size() : 0;
  endfunction

  function automatic int length_of(int queue);
    return count_of(queue) > 0 ? lists[queue][0].length : 0;
  endfunction

  // Count and head length of a queue at the end of cycle t - back, where t is
  // the cycle after the newest event. The enqueue of that cycle is left out
  // when after_pop is set.
  function automatic void state_at(input int queue, input int back, input bit after_pop,
                                   output int count, output int length);
    count  = count_of(queue);
    length = length_of(queue);
    for (int j = 0; j < back; j++) begin
      if (j < back - 1 || after_pop) begin
        if (events[j].enq && events[j].enq_queue == queue) begin
          count  = events[j].enq_count;
          length = events[j].enq_length;
        end
      end
      if (j < back - 1) begin
        if (events[j].pop && events[j].pop_queue == queue) begin
          count  = events[j].pop_count;
          length = events[j].pop_length;
        end
      end
    end
  endfunction

  // Step s of a queue in issue order: step 0 is the end of t - 6, and cycle
  // t - k gives step 11 - 2k after its pop and step 12 - 2k at its end
  function automatic void step_state(input int queue, input int step, output int count,
                                     output int length);
    if (step == 0) begin
      state_at(queue, WINDOW + 1, 1'b0, count, length);
    end else begin
      state_at(queue, WINDOW - (step - 1) / 2, step % 2 == 1, count, length);
    end
    if (count == 0) length = 0;
  endfunction

  // ==========================================================================
  // Expectations for the next cycle
  // ==========================================================================

  bqt_desc_t                                          desc_front_q;
  logic                                               desc_front_valid_q;
  logic                                               head_asked_q;
  logic      [SVC_QUEUES-1:0][  STEPS-1:0]            head_allowed_q;
  logic      [SVC_QUEUES-1:0][  STEPS-1:0]            head_multiple_q;
  logic      [SVC_QUEUES-1:0][  STEPS-1:0]            head_empty_q;
  logic      [SVC_QUEUES-1:0][  STEPS-1:0][LEN_W-1:0] head_length_q;
  logic      [   WATCHED-1:0]                         watch_valid_q;
  logic      [   WATCHED-1:0][QUEUE_W-1:0]            watch_queue_q;
  logic      [   WATCHED-1:0]                         watch_may_empty_q;
  logic      [   WATCHED-1:0]                         watch_may_show_q;
  logic      [    CELL_W-1:0]                         link_model         [int];
  logic      [           1:0]                         link_check_q;
  logic      [           1:0][ CELL_W-1:0]            link_expect_q;
  logic      [           1:0]                         link_asked_q;
  int                                                 rotor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lists.delete();
      desc_expect.delete();
      for (int j = 0; j <= WINDOW; j++) events[j] = '{default: 0};
      desc_front_valid_q <= 1'b0;
      head_asked_q       <= 1'b0;
      watch_valid_q      <= '0;
      link_check_q       <= '0;
      link_asked_q       <= '0;
      rotor_q            <= 0;
    end else begin
      event_t now;
      int     service;

      // Reference update, pop before enqueue
      now = '{default: 0};
      if (desc.valid && desc_expect.size() > 0) void'(desc_expect.pop_front());
      if (pop_req.valid) begin
        bqt_desc_t expected;
        int        queue;
        queue          = int'(pop_req.queue);
        now.pop        = 1'b1;
        now.pop_queue  = queue;
        now.pop_count  = count_of(queue);
        now.pop_length = length_of(queue);
        expected       = '0;
        expected.valid = 1'b1;
        expected.port  = pop_req.port;
        expected.prio  = pop_req.prio;
        expected.queue = pop_req.queue;
        if (count_of(queue) > 0) begin
          expected.packet = CELL_W'(lists[queue][0].packet);
          expected.attr   = lists[queue][0].attr;
          void'(lists[queue].pop_front());
        end
        desc_expect.push_back(expected);
      end
      if (enq_req.valid && enq_ready) begin
        entry_t entry;
        int     queue;
        queue          = int'(enq_req.queue);
        now.enq        = 1'b1;
        now.enq_queue  = queue;
        now.enq_count  = count_of(queue);
        now.enq_length = length_of(queue);
        entry.packet   = int'(enq_req.packet);
        entry.length   = int'(enq_req.length);
        entry.attr     = enq_req.attr;
        lists[queue].push_back(entry);
      end
      for (int j = WINDOW; j > 0; j--) events[j] = events[j-1];
      events[0] = now;

      // Descriptor
      desc_front_valid_q <= desc_expect.size() > 0;
      if (desc_expect.size() > 0) desc_front_q <= desc_expect[0];

      // Head view of the service asked for now, answered next cycle
      service = int'(head_req.service);
      head_asked_q <= head_req.valid;
      for (int slot = 0; slot < SVC_QUEUES; slot++) begin
        int queue;
        bit skipping;
        queue    = service * SVC_QUEUES + slot;
        skipping = nonempty[queue];
        for (int step = 0; step < STEPS; step++) begin
          int count;
          int length;
          step_state(queue, step, count, length);
          head_empty_q[slot][step]    <= count == 0;
          head_multiple_q[slot][step] <= count > 1;
          head_length_q[slot][step]   <= LEN_W'(length);

          // A view reflects the pops of t - 5 and the enqueues of t - 4, and
          // every enqueue that nonempty showed at the request
          if (step < 2) begin
            head_allowed_q[slot][step] <= 1'b0;
          end else if (step < 4 && events[3].enq && events[3].enq_queue == queue) begin
            head_allowed_q[slot][step] <= 1'b0;
          end else if (skipping && count == 0) begin
            head_allowed_q[slot][step] <= 1'b0;
          end else begin
            skipping = 1'b0;
            head_allowed_q[slot][step] <= 1'b1;
          end
        end
      end

      // Non-empty bits of the queues that moved lately, of the service asked
      // for and of one queue in turn, which reaches the queues that stay
      // quiet. They reflect pops of t - 2 and enqueues of t - 3, and may
      // already show later ones.
      for (int index = 0; index < WATCHED; index++) begin
        int queue;
        bit valid;
        bit may_empty;
        bit may_show;
        if (index < MOVED) begin
          valid = index % 2 == 0 ? events[index/2].pop : events[index/2].enq;
          queue = index % 2 == 0 ? events[index/2].pop_queue : events[index/2].enq_queue;
        end else if (index < MOVED + SVC_QUEUES) begin
          valid = head_req.valid;
          queue = service * SVC_QUEUES + index - MOVED;
        end else begin
          valid = 1'b1;
          queue = rotor_q;
        end
        may_empty = 1'b0;
        may_show  = 1'b0;
        for (int step = STEPS - 4; step < STEPS; step++) begin
          int count;
          int length;
          step_state(queue, step, count, length);
          if (count == 0) may_empty = 1'b1;
          else may_show = 1'b1;
        end
        watch_valid_q[index]     <= valid;
        watch_queue_q[index]     <= QUEUE_W'(queue);
        watch_may_empty_q[index] <= may_empty;
        watch_may_show_q[index]  <= may_show;
      end

      rotor_q <= (rotor_q == QUEUES - 1) ? 0 : rotor_q + 1;

      // Links, with a write in the same cycle taken first
      link_asked_q <= {link_asked_q[0], link_rd_req.valid};
      if (link_wr.valid) link_model[int'(link_wr.cell_id)] = link_wr.next;
      link_check_q[0] <= link_rd_req.valid && link_model.exists(int'(link_rd_req.cell_id));
      link_check_q[1] <= link_check_q[0];
      link_expect_q[0] <= link_model.exists(
          int'(link_rd_req.cell_id)
      ) ? link_model[int'(link_rd_req.cell_id)] : '0;
      link_expect_q[1] <= link_expect_q[0];
    end
  end

  // ==========================================================================
  // Checks against the response
  // ==========================================================================

  logic [SVC_QUEUES-1:0] head_ok;
  logic                  nonempty_ok;

  always_comb begin
    for (int slot = 0; slot < SVC_QUEUES; slot++) begin
      head_ok[slot] = 1'b0;
      for (int step = 0; step < STEPS; step++) begin
        if (head_allowed_q[slot][step]) begin
          if (head_empty_q[slot][step]) begin
            if (!head_rsp.more[slot]) head_ok[slot] = 1'b1;
          end else if (head_rsp.more[slot] == head_multiple_q[slot][step] &&
                       head_rsp.length[slot] == head_length_q[slot][step]) begin
            head_ok[slot] = 1'b1;
          end
        end
      end
    end

    nonempty_ok = 1'b1;
    for (int index = 0; index < WATCHED; index++) begin
      if (watch_valid_q[index]) begin
        if (nonempty[watch_queue_q[index]] ? !watch_may_show_q[index] : !watch_may_empty_q[index]) begin
          nonempty_ok = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Order
  bqt_qm_check_desc_expected :
  assert property (desc.valid |-> desc_front_valid_q)
  else $error("bqt_qm_check: descriptor without a pop");

  bqt_qm_check_desc_packet :
  assert property (desc.valid |-> desc.queue == desc_front_q.queue &&
                   desc.packet == desc_front_q.packet && desc.attr == desc_front_q.attr)
  else
    $error(
        "bqt_qm_check: descriptor of queue %0d packet %0d, expected queue %0d packet %0d",
        $sampled(
            desc.queue
        ),
        $sampled(
            desc.packet
        ),
        $sampled(
            desc_front_q.queue
        ),
        $sampled(
            desc_front_q.packet
        )
    );

  // Scheduler view
  bqt_qm_check_head :
  assert property (head_asked_q |-> head_ok == '1)
  else $error("bqt_qm_check: head view %b out of every allowed order", $sampled(head_ok));

  bqt_qm_check_nonempty :
  assert property (nonempty_ok)
  else $error("bqt_qm_check: a non-empty bit matches no allowed order");

  // Links
  bqt_qm_check_link :
  assert property (link_check_q[1] |-> link_rd_rsp.valid && link_rd_rsp.next == link_expect_q[1])
  else
    $error(
        "bqt_qm_check: link %0d, expected %0d",
        $sampled(
            link_rd_rsp.next
        ),
        $sampled(
            link_expect_q[1]
        )
    );

  bqt_qm_check_link_asked :
  assert property (link_rd_rsp.valid == link_asked_q[1])
  else $error("bqt_qm_check: link response valid is %0b", $sampled(link_rd_rsp.valid));

endmodule
