// ============================================================================
// bqt_test_prio_map_race.svh
// PRIO_MAP moves a backlogged queue in and out of pause
// ============================================================================

localparam int PM_PORT      = 4;
localparam int PM_SERVICE   = 64 * PM_PORT + 3;
localparam int PM_OTHER     = 64 * PM_PORT + 21;
localparam int PM_INDEX     = 5;
localparam int PM_OPEN      = 5;
localparam int PM_PAUSED    = 6;
localparam int PM_RESET_MAP = 'hFAC688;
localparam int PM_ROUNDS    = 8;
localparam int PM_PAUSE     = 12_000;
localparam int PM_PHASE     = 6000;
localparam int PM_BACKLOG   = 12;

// Frames of the moved queue that may still start once the access to PAUSED
// has completed: a full descriptor FIFO (D = 4), the decision in flight and
// one frame started but not yet presented
localparam int PM_LEFTOVER  = 6;

function automatic int pm_map(input int prio);
  return (PM_RESET_MAP & ~(7 << (3 * PM_INDEX))) | (prio << (3 * PM_INDEX));
endfunction

task automatic test_prio_map_race();
  int     moved_queue = 8 * PM_SERVICE + PM_INDEX;
  int     queues[3]   = '{8 * PM_SERVICE + 3, 8 * PM_SERVICE + 4, 8 * PM_OTHER + 2};
  int     sizes[5]    = '{64, 65, 128, 576, 1518};
  int     rounds      = PM_ROUNDS;
  int     sent_moved  = 0;
  int     started_moved = 0;
  int     most_late   = 0;
  int     fewest_open = 1 << 30;
  int     logged      = 0;
  bit     feeding     = 1;

  void'($value$plusargs("PM_ROUNDS=%d", rounds));
  enable_port(PM_PORT, 10000);
  egress_logging = 1;

  // Quanta of one maximum frame keep the moved queue's DWRR turn short, so
  // that it is served within each open phase
  foreach (queues[i]) reg_write(SCH_QUEUE_QUANT + 4 * queues[i], 1518);
  reg_write(SCH_QUEUE_QUANT + 4 * moved_queue, 1518);
  reg_write(SCH_SITE_QUANT + 4 * (PM_SERVICE / 4), 1518);
  reg_write(SCH_SITE_QUANT + 4 * (PM_OTHER / 4), 1518);
  pfc_pause[PM_PORT][PM_PAUSED] <= 1'b1;
  repeat (16) @(posedge clk);

  fork
    // The moved queue and three neighbours on the port stay backlogged
    while (feeding) begin
      if (upstream_frames() < 4) begin
        if (sent_moved - started_moved < PM_BACKLOG) begin
          send(frame_of_size(sizes[$urandom_range(4)]), $urandom_range(PORTS - 1), moved_queue);
          sent_moved++;
        end
        if (bqt_model_port_frames(PM_PORT) < PM_BACKLOG + 12) begin
          send(frame_of_size(sizes[$urandom_range(4)]), $urandom_range(PORTS - 1), queues[$urandom_range(2)]);
        end
      end
      for (; logged < egress_starts.size(); logged++) begin
        bqt_frame f = started_frame(egress_starts[logged]);
        if (f != null && f.qid == moved_queue) started_moved++;
      end
      @(posedge clk);
    end

    begin
      repeat (2000) @(posedge clk);
      for (int round = 0; round < rounds; round++) begin
        int     late = 0;
        int     open = 0;
        int     first = egress_starts.size();
        longint written;

        // Into the paused priority: only frames already decided may follow
        repeat ($urandom_range(0, 300)) @(posedge clk);
        reg_write(SCH_PRIO_MAP, pm_map(PM_PAUSED));
        written = cycle;
        repeat (PM_PAUSE) @(posedge clk);
        for (int i = first; i < egress_starts.size(); i++) begin
          bqt_frame f = started_frame(egress_starts[i]);
          if (f != null && f.qid == moved_queue && egress_starts[i].cycle > written) late++;
        end
        if (late > PM_LEFTOVER) begin
          tb_error($sformatf("prio_map_race round %0d: %0d frames of queue %0d started after its priority was paused at cycle %0d",
                             round, late, moved_queue, written));
        end
        if (late > most_late) most_late = late;

        // Back to an open priority while the old one stays paused
        first = egress_starts.size();
        reg_write(SCH_PRIO_MAP, pm_map(PM_OPEN));
        repeat (PM_PHASE) @(posedge clk);
        for (int i = first; i < egress_starts.size(); i++) begin
          bqt_frame f = started_frame(egress_starts[i]);
          if (f != null && f.qid == moved_queue) open++;
        end
        if (open == 0) begin
          tb_error($sformatf("prio_map_race round %0d: queue %0d sent nothing in %0d cycles after its priority was opened",
                             round, moved_queue, PM_PHASE));
        end
        if (open < fewest_open) fewest_open = open;
      end
      feeding = 0;
    end
  join

  // The moved queue drains under its open priority with the other still paused
  wait_drain();
  $display("[%0d] prio_map_race: %0d frames of queue %0d, at most %0d started after a pause write, at least %0d in each open phase",
           cycle, sent_moved, moved_queue, most_late, fewest_open);
  pfc_pause[PM_PORT][PM_PAUSED] <= 1'b0;
  reg_write(SCH_PRIO_MAP, PM_RESET_MAP);
  check_idle();
  check_statistics();
endtask
