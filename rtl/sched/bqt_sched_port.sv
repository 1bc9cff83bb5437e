// ============================================================================
// bqt_sched_port.sv
// Port readiness, urgency and the port pick
// ============================================================================

module bqt_sched_port
  import bqt_pkg::*;
  import bqt_sched_pkg::*;
#(
    parameter bqt_cfg_t CFG        = BQT_CFG_FULL,
    parameter type      desc_pop_t = bqt_desc_pop_t
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Port state
    input logic      [CFG.ports-1:0]                port_enable,
    input logic      [CFG.ports-1:0]                port_cir_ok,
    input logic      [CFG.ports-1:0]                port_pir_ok,
    input logic      [CFG.ports-1:0][NUM_PRIOS-1:0] pfc_pause,
    input logic      [CFG.ports-1:0]                credit_return,
    input desc_pop_t                                desc_pop,

    // Port work, with the site of the last commit held apart
    input logic [CFG.ports-1:0][NUM_PRIOS-1:0] port_others,
    input logic [CFG.ports-1:0][NUM_PRIOS-1:0] port_held_keep,
    input logic [CFG.ports-1:0][NUM_PRIOS-1:0] port_held_clear,
    input logic                                held_site_ok,
    input logic                                held_service_ok,

    // Commit
    input logic              issue_valid,
    input logic [PORT_W-1:0] issue_port,
    input logic [PRIO_W-1:0] issue_prio,
    input logic [ LEN_W-1:0] issue_length,
    input logic              done_valid,
    input logic [PORT_W-1:0] done_port,

    // Decision start
    output port_dec_t port_dec
);

  localparam int unsigned PIDX_W = index_width(CFG.ports);

  // Readiness limits, urgency horizon, rate window and the least gap between
  // two cell reads of a port
  //
  // A frame can start 12 cycles after its pick, and the start reaches the
  // readiness terms 4 cycles later. Three descriptors and five cells keep two
  // frames of one or two cells in hand while that loop closes, and one frame
  // of three or four cells.
  localparam int unsigned READY_DESCS = 3;
  localparam int unsigned READY_CELLS = 5;
  localparam int unsigned HORIZON = 16;
  localparam int unsigned WINDOW = 256;
  localparam int unsigned READ_GAP = 4;
  localparam int unsigned RANK_SHIFT = 2;
  localparam int unsigned HORIZON_SHIFT = $clog2(WINDOW / HORIZON);
  localparam int unsigned STARTS_MAX = WINDOW / READ_GAP;

  localparam int unsigned DESC_COUNT_W = $clog2(CFG.desc_depth + 1);
  localparam int unsigned CELL_COUNT_W = FRAME_CELLS_W + DESC_COUNT_W;
  localparam int unsigned DESC_SUM_W = DESC_COUNT_W + $clog2(NUM_PRIOS);
  localparam int unsigned CELL_SUM_W = CELL_COUNT_W + $clog2(NUM_PRIOS);
  localparam int unsigned WINDOW_W = $clog2(WINDOW);
  localparam int unsigned RATE_W = WINDOW_W + 1;
  localparam int unsigned URGENT_W = CELL_SUM_W + HORIZON_SHIFT;
  localparam int unsigned STARTS_W = $clog2(STARTS_MAX + 1);

  localparam logic [DESC_COUNT_W-1:0] DESC_DEPTH = DESC_COUNT_W'(CFG.desc_depth);
  localparam logic [DESC_SUM_W-1:0] DESC_LIMIT = DESC_SUM_W'(READY_DESCS);
  localparam logic [CELL_SUM_W-1:0] CELL_LIMIT = CELL_SUM_W'(READY_CELLS);

  // ==========================================================================
  // Waiting descriptors and cells per priority
  // ==========================================================================

  // A return is registered, decoded and in cells, before it reaches the
  // counts, which keeps the dequeue engine's timing out of the count adders.
  // The readiness terms take the registered return off the counts again, so
  // that they see it as early as an unregistered one.
  logic [FRAME_CELLS_W-1:0]                                  issue_cells;
  logic [FRAME_CELLS_W-1:0]                                  return_cells;

  logic [    CFG.ports-1:0][NUM_PRIOS-1:0][DESC_COUNT_W-1:0] desc_count;
  logic [    CFG.ports-1:0][NUM_PRIOS-1:0][CELL_COUNT_W-1:0] cell_count;
  logic [    CFG.ports-1:0][NUM_PRIOS-1:0][DESC_COUNT_W-1:0] desc_now;
  logic [    CFG.ports-1:0][NUM_PRIOS-1:0][CELL_COUNT_W-1:0] cell_now;
  logic [    CFG.ports-1:0][NUM_PRIOS-1:0]                   issue_hit;
  logic [    CFG.ports-1:0][NUM_PRIOS-1:0]                   return_hit;

  always_comb begin
    issue_cells = frame_cells(issue_length);
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      for (int unsigned c = 0; c < NUM_PRIOS; c++) begin
        issue_hit[p][c] = issue_valid && issue_port == PORT_W'(p) && issue_prio == PRIO_W'(c);
        desc_now[p][c]  = desc_count[p][c] - DESC_COUNT_W'(return_hit[p][c]);
        cell_now[p][c]  = cell_count[p][c] - (return_hit[p][c] ? CELL_COUNT_W'(return_cells) : '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_hit   <= '0;
      return_cells <= '0;
      desc_count   <= '0;
      cell_count   <= '0;
    end else begin
      return_cells <= frame_cells(desc_pop.length);
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        for (int unsigned c = 0; c < NUM_PRIOS; c++) begin
          return_hit[p][c] <= desc_pop.valid && desc_pop.port == PORT_W'(p) &&
              desc_pop.prio == PRIO_W'(c);
        end
      end
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        for (int unsigned c = 0; c < NUM_PRIOS; c++) begin
          desc_count[p][c] <= desc_count[p][c] + DESC_COUNT_W'(issue_hit[p][c]) -
              DESC_COUNT_W'(return_hit[p][c]);
          cell_count[p][c] <= cell_count[p][c] +
              (issue_hit[p][c] ? CELL_COUNT_W'(issue_cells) : '0) -
              (return_hit[p][c] ? CELL_COUNT_W'(return_cells) : '0);
        end
      end
    end
  end

  // ==========================================================================
  // Port rate from credit returns, frame rate from frame starts
  // ==========================================================================

  logic [ WINDOW_W-1:0]               window_cycle;
  logic [CFG.ports-1:0]               credit_q;
  logic [CFG.ports-1:0]               started;
  logic [CFG.ports-1:0][  RATE_W-1:0] window_beats;
  logic [CFG.ports-1:0][STARTS_W-1:0] window_starts;
  logic [CFG.ports-1:0][  RATE_W-1:0] rate;
  logic [CFG.ports-1:0][  RATE_W-1:0] rate_next;
  logic [CFG.ports-1:0][STARTS_W-1:0] frame_rate;
  logic [CFG.ports-1:0][STARTS_W-1:0] frame_rate_next;
  logic                               window_end;

  assign window_end = init_done && window_cycle == '1;

  always_comb begin
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      started[p] = return_hit[p] != '0;
      rate_next[p] = window_end ? window_beats[p] + RATE_W'(credit_q[p]) : rate[p];
      frame_rate_next[p] = window_end ? window_starts[p] + STARTS_W'(started[p]) : frame_rate[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_cycle  <= '0;
      credit_q      <= '0;
      window_beats  <= '0;
      window_starts <= '0;
      rate          <= '0;
      frame_rate    <= '0;
    end else begin
      credit_q   <= credit_return;
      rate       <= rate_next;
      frame_rate <= frame_rate_next;
      if (init_done) begin
        window_cycle <= window_cycle + 1'b1;
        for (int unsigned p = 0; p < CFG.ports; p++) begin
          window_beats[p]  <= window_end ? '0 : window_beats[p] + RATE_W'(credit_q[p]);
          window_starts[p] <= window_end ? '0 : window_starts[p] + STARTS_W'(started[p]);
        end
      end
    end
  end

  // ==========================================================================
  // Rank by frame rate
  // ==========================================================================

  // A port outranks another only by more than a quarter of the other's frame
  // rate. Ports of one line rate differ by a frame or two a window, and a
  // strict order among them would starve the lowest, whose rate would then
  // keep it lowest.
  function automatic logic outranks(input logic [STARTS_W-1:0] higher,
                                    input logic [STARTS_W-1:0] lower);
    return (STARTS_W + 1)'(higher) > (STARTS_W + 1)'(lower) + (STARTS_W + 1)'(lower >> RANK_SHIFT);
  endfunction

  // above[p][q] is set when port q outranks port p. It is registered with the
  // rates, so the compares stay out of the pick and a window's ranks apply
  // from the same pick as its rates.
  logic [CFG.ports-1:0][CFG.ports-1:0] above;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above <= '0;
    end else begin
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        for (int unsigned q = 0; q < CFG.ports; q++) begin
          above[p][q] <= outranks(frame_rate_next[q], frame_rate_next[p]);
        end
      end
    end
  end

  // ==========================================================================
  // Readiness and urgency terms, a cycle ahead of the pick
  // ==========================================================================

  // The terms come from the counts of the cycle before the pick, registered
  // with the pause they used. A commit two cycles before the next pick of its
  // port is still counted, and a late return only holds the port back. The
  // pick masks with the registered pause as well as the live one, so it never
  // picks a priority that the terms left out.
  logic [CFG.ports-1:0][ NUM_PRIOS-1:0] pause_q;
  logic [CFG.ports-1:0][DESC_SUM_W-1:0] desc_sum;
  logic [CFG.ports-1:0][CELL_SUM_W-1:0] cell_sum;
  logic [CFG.ports-1:0]                 short_of_work;
  logic [CFG.ports-1:0]                 fast_drain;
  logic [CFG.ports-1:0]                 short_q;
  logic [CFG.ports-1:0]                 fast_drain_q;

  always_comb begin
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      desc_sum[p] = '0;
      cell_sum[p] = '0;
      for (int unsigned c = 0; c < NUM_PRIOS; c++) begin
        if (!pfc_pause[p][c]) begin
          desc_sum[p] = desc_sum[p] + DESC_SUM_W'(desc_now[p][c]);
          cell_sum[p] = cell_sum[p] + CELL_SUM_W'(cell_now[p][c]);
        end
      end
      short_of_work[p] = desc_sum[p] < DESC_LIMIT && cell_sum[p] < CELL_LIMIT;
      fast_drain[p] = {cell_sum[p], HORIZON_SHIFT'(0)} < URGENT_W'(rate_next[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_q      <= '0;
      short_q      <= '0;
      fast_drain_q <= '0;
    end else begin
      pause_q      <= pfc_pause;
      short_q      <= short_of_work;
      fast_drain_q <= fast_drain;
    end
  end

  // ==========================================================================
  // Ready and urgent ports
  // ==========================================================================

  logic [CFG.ports-1:0][NUM_PRIOS-1:0] pause_sample;
  logic [CFG.ports-1:0]                in_flight;
  logic [CFG.ports-1:0]                has_work;
  logic [CFG.ports-1:0]                ready;
  logic [CFG.ports-1:0]                urgent;

  // The held site and service show the last commit's charge only from this
  // cycle, so their conformance gates the held bits after the pause masks.
  always_comb begin
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      logic others_any;
      logic keep_any;
      logic clear_any;
      pause_sample[p] = pause_q[p] | pfc_pause[p];
      others_any = (port_others[p] & ~pause_sample[p]) != '0;
      keep_any = (port_held_keep[p] & ~pause_sample[p]) != '0;
      clear_any = (port_held_clear[p] & ~pause_sample[p]) != '0;
      has_work[p] = others_any || (held_site_ok && (keep_any || (held_service_ok && clear_any)));
      ready[p] = init_done && port_enable[p] && port_pir_ok[p] && !in_flight[p] && short_q[p] &&
          has_work[p];
      urgent[p] = ready[p] && fast_drain_q[p];
    end
  end

  // ==========================================================================
  // Pick by rank, then round robin, urgent ports first, one per slot
  // ==========================================================================

  logic                                pick_slot;
  logic [   PIDX_W-1:0]                urgent_ptr;
  logic [   PIDX_W-1:0]                ready_ptr;
  logic [CFG.ports-1:0]                urgent_from;
  logic [CFG.ports-1:0]                ready_from;
  logic [CFG.ports-1:0]                urgent_best;
  logic [CFG.ports-1:0]                ready_best;
  logic                                urgent_found;
  logic [   PIDX_W-1:0]                urgent_index;
  logic                                ready_found;
  logic [   PIDX_W-1:0]                ready_index;
  logic                                pick_valid;
  logic [   PIDX_W-1:0]                pick_index;

  // Read by the pick index, zero past the last port
  logic [2**PIDX_W-1:0]                cir_ok_padded;
  logic [2**PIDX_W-1:0][NUM_PRIOS-1:0] pause_padded;

  assign cir_ok_padded = (2 ** PIDX_W)'(port_cir_ok);
  assign pause_padded  = (2 ** PIDX_W * NUM_PRIOS)'(pause_sample);

  function automatic logic [CFG.ports-1:0] from_mask(input logic [PIDX_W-1:0] ptr);
    logic [CFG.ports-1:0] mask;
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      mask[p] = PIDX_W'(p) >= ptr;
    end
    return mask;
  endfunction

  function automatic logic [PIDX_W-1:0] round_robin(input logic [CFG.ports-1:0] request,
                                                    input logic [CFG.ports-1:0] from);
    logic              from_found;
    logic [PIDX_W-1:0] from_index;
    logic [PIDX_W-1:0] any_index;
    from_found = 1'b0;
    from_index = '0;
    any_index  = '0;
    for (int p = int'(CFG.ports) - 1; p >= 0; p--) begin
      if (request[p]) begin
        any_index = PIDX_W'(p);
        if (from[p]) begin
          from_found = 1'b1;
          from_index = PIDX_W'(p);
        end
      end
    end
    return from_found ? from_index : any_index;
  endfunction

  // Every group that is not empty keeps at least one port that no other
  // outranks, so the found flags come straight from the groups and stay off
  // the rank logic.
  always_comb begin
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      urgent_best[p] = urgent[p] && (urgent & above[p]) == '0;
      ready_best[p]  = ready[p] && (ready & above[p]) == '0;
    end
  end

  assign urgent_found = urgent != '0;
  assign ready_found  = ready != '0;
  assign urgent_index = round_robin(urgent_best, urgent_from);
  assign ready_index  = round_robin(ready_best, ready_from);

  assign pick_valid   = pick_slot && ready_found;
  assign pick_index   = urgent_found ? urgent_index : ready_index;

  // A pointer moves only in a pick slot and is next read a slot later, so its
  // mask is registered in between and the compare stays out of the pick.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_slot   <= 1'b0;
      urgent_ptr  <= '0;
      ready_ptr   <= '0;
      urgent_from <= '1;
      ready_from  <= '1;
      port_dec    <= '0;
    end else begin
      pick_slot          <= !pick_slot;
      urgent_from        <= from_mask(urgent_ptr);
      ready_from         <= from_mask(ready_ptr);
      port_dec.valid     <= pick_valid;
      port_dec.port      <= PORT_W'(pick_index);
      port_dec.committed <= cir_ok_padded[pick_index];
      port_dec.pause     <= pause_padded[pick_index];
      if (pick_valid && urgent_found) begin
        urgent_ptr <= urgent_index + 1'b1;
      end else if (pick_valid) begin
        ready_ptr <= ready_index + 1'b1;
      end
    end
  end

  // ==========================================================================
  // In-flight ports
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        if (pick_valid && pick_index == PIDX_W'(p)) begin
          in_flight[p] <= 1'b1;
        end else if (done_valid && done_port == PORT_W'(p)) begin
          in_flight[p] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic count_over_depth;
  logic return_unknown;
  logic return_cells_unknown;
  logic masks_current;

  assign masks_current = urgent_from == from_mask(urgent_ptr) && ready_from == from_mask(ready_ptr);

  always_comb begin
    count_over_depth     = 1'b0;
    return_unknown       = 1'b0;
    return_cells_unknown = 1'b0;
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      for (int unsigned c = 0; c < NUM_PRIOS; c++) begin
        count_over_depth |= desc_now[p][c] > DESC_DEPTH;
        return_unknown |= return_hit[p][c] && desc_count[p][c] == '0 && !issue_hit[p][c];
        return_cells_unknown |= return_hit[p][c] && !issue_hit[p][c] &&
            cell_count[p][c] < CELL_COUNT_W'(return_cells);
      end
    end
  end

  initial begin
    assert (READY_DESCS <= CFG.desc_depth)
    else $fatal(1, "port readiness allows more descriptors than a FIFO holds");
  end

  bqt_sched_one_decision_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) port_dec.valid |=> !port_dec.valid)
  else $error("two decisions started in one slot");

  bqt_sched_desc_count_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) !count_over_depth)
  else $error("descriptor count above depth");

  bqt_sched_desc_pop_issued :
  assert property (@(posedge clk) disable iff (!rst_n) !return_unknown)
  else $error("descriptor returned that was never issued");

  bqt_sched_desc_pop_cells_issued :
  assert property (@(posedge clk) disable iff (!rst_n) !return_cells_unknown)
  else $error("descriptor returned more cells than were issued");

  bqt_sched_commit_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_valid |-> desc_now[PIDX_W'(issue_port)][issue_prio] < DESC_DEPTH)
  else $error("commit found the FIFO of port %0d priority %0d full", issue_port, issue_prio);

  bqt_sched_commit_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_valid |->
                   desc_now[PIDX_W'(issue_port)][issue_prio] < DESC_COUNT_W'(READY_DESCS))
  else $error("commit to port %0d priority %0d beyond the readiness limit", issue_port, issue_prio);

  bqt_sched_commit_below_cell_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_valid |->
                   cell_now[PIDX_W'(issue_port)][issue_prio] < CELL_COUNT_W'(READY_CELLS))
  else $error("commit to port %0d priority %0d beyond the cell limit", issue_port, issue_prio);

  bqt_sched_pick_masks_current :
  assert property (@(posedge clk) disable iff (!rst_n) pick_slot |-> masks_current)
  else $error("registered pointer mask differs from its pointer");

  bqt_sched_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> ready[pick_index])
  else $error("port picked that is not ready");

  bqt_sched_port_single_flight :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !in_flight[pick_index])
  else $error("second decision started for a port with one in flight");

  bqt_sched_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> in_flight[PIDX_W'(done_port)])
  else $error("decision finished for a port with none in flight");

  for (genvar p = 0; p < CFG.ports; p++) begin : g_flight
    bqt_sched_port_loop_closes :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        in_flight[p]
    ) |-> ##[1:8] !in_flight[p])
    else $error("port decision stayed in flight past eight cycles");
  end

  bqt_sched_port_pick_exists :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> 32'(pick_index) < CFG.ports)
  else $error("pick of a port that does not exist");

  // Rank
  logic [CFG.ports-1:0] pick_group;
  logic                 pick_outranked;
  logic                 rank_not_antisymmetric;
  logic                 rank_stale;
  logic                 starts_over_limit;

  assign pick_group = urgent_found ? urgent : ready;

  always_comb begin
    pick_outranked         = pick_valid && (pick_group & above[pick_index]) != '0;
    rank_not_antisymmetric = 1'b0;
    rank_stale             = 1'b0;
    starts_over_limit      = 1'b0;
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      starts_over_limit |= window_starts[p] > STARTS_W'(STARTS_MAX);
      for (int unsigned q = 0; q < CFG.ports; q++) begin
        rank_not_antisymmetric |= above[p][q] && above[q][p];
        rank_stale |= above[p][q] != outranks(frame_rate[q], frame_rate[p]);
      end
    end
  end

  bqt_sched_pick_not_outranked :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_outranked)
  else $error("port %0d picked over a port of its group that outranks it", pick_index);

  bqt_sched_rank_antisymmetric :
  assert property (@(posedge clk) disable iff (!rst_n) !rank_not_antisymmetric)
  else $error("two ports rank above each other");

  bqt_sched_rank_follows_rate :
  assert property (@(posedge clk) disable iff (!rst_n) !rank_stale)
  else $error("rank differs from the frame rates of the latest window");

  bqt_sched_rank_leaves_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
                   urgent_found == (urgent_best != '0) && ready_found == (ready_best != '0))
  else $error("rank left a group without a port to pick");

  bqt_sched_starts_within_window :
  assert property (@(posedge clk) disable iff (!rst_n) !starts_over_limit)
  else $error("more frame starts in a window than the cell reads allow");
`endif

endmodule
