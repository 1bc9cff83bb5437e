// ============================================================================
// bqt_test_pause_queued.svh
// Pause of a lossless priority behind a started jumbo
// ============================================================================

task automatic test_pause_queued();
  localparam int PORT        = 0;
  localparam int PRIO        = 3;
  localparam int PAUSE_DELAY = 400;
  localparam int PAUSE_SPAN  = 12_000;
  localparam int APPLY       = 3;
  int       paused_queues[3] = '{3, 11, 19};
  int       other_queues[3]  = '{0, 10, 13};
  bqt_frame jumbo;
  longint   jumbo_start = -1;
  longint   pause_start;
  longint   release_start;
  longint   next_start  = -1;
  int       followers   = 0;
  int       others      = 0;
  int       late        = 0;
  int       logged      = 0;
  bit       feeding     = 1;

  enable_port(PORT, 10000);
  reg_write(ADM_LOSSLESS, 'h8 | PRIO);
  egress_logging = 1;

  // The jumbo starts alone on its port
  jumbo = frame_of_size(9216);
  send(jumbo, 1, paused_queues[0], PRIO, 0);
  while (jumbo_start < 0) begin
    @(posedge clk);
    for (; logged < egress_starts.size(); logged++) begin
      if (egress_starts[logged].tag == jumbo.tag) jumbo_start = egress_starts[logged].cycle;
    end
  end

  // Frames of the same priority queue up behind it, and others keep coming
  send(frame_of_size(1518), 1, paused_queues[0], PRIO, 0);
  send(frame_of_size(64), 1, paused_queues[0], PRIO, 0);
  for (int i = 1; i < 3; i++) begin
    for (int n = 0; n < 3; n++) send(frame_of_size(n == 1 ? 1518 : 65), 1 + i, paused_queues[i], PRIO, 0);
  end
  followers = 8;

  fork
    while (feeding) begin
      if (upstream[5].size() < 2) begin
        int index = $urandom_range(2);
        send(frame_of_size($urandom_range(1) != 0 ? 1518 : 64), 5, other_queues[index],
             queue_prio(other_queues[index]), 0);
      end
      @(posedge clk);
    end

    begin
      while (cycle < jumbo_start + PAUSE_DELAY) @(posedge clk);
      @(posedge clk);
      pfc_pause[PORT][PRIO] <= 1'b1;
      pause_start = cycle + 1;
      while (cycle < pause_start + PAUSE_SPAN) @(posedge clk);
      @(posedge clk);
      pfc_pause[PORT][PRIO] <= 1'b0;
      release_start = cycle + 1;
      repeat (4000) @(posedge clk);
      feeding = 0;
    end
  join

  wait_drain();

  // Frame starts of the port, in order
  foreach (egress_starts[i]) begin
    egress_start_t start = egress_starts[i];
    bqt_frame      f     = started_frame(start);
    if (start.port != PORT || f == null || f == jumbo) continue;
    if (next_start < 0) next_start = start.cycle;
    if (start.cycle >= pause_start + APPLY && start.cycle < release_start) begin
      if (f.prio == PRIO) begin
        tb_error($sformatf("pause_queued: frame of paused priority %0d (queue %0d) started at cycle %0d, pause at %0d",
                           PRIO, f.qid, start.cycle, pause_start));
      end else begin
        others++;
      end
    end
    if (f.prio == PRIO && start.cycle >= release_start) late++;
  end

  // The jumbo had to be in progress well past the pause
  if (next_start < pause_start + 200) begin
    tb_error($sformatf("pause_queued: the port started another frame at cycle %0d, too soon after the pause at %0d",
                       next_start, pause_start));
  end
  if (others < 10) begin
    tb_error($sformatf("pause_queued: only %0d frames of other priorities left during the pause", others));
  end
  if (late != followers) begin
    tb_error($sformatf("pause_queued: %0d of %0d frames of the paused priority left after the release",
                       late, followers));
  end
  $display("[%0d] pause_queued: pause %0d to %0d, jumbo started %0d, next start %0d, %0d other frames meanwhile",
           cycle, pause_start, release_start, jumbo_start, next_start, others);

  check_idle();
  check_statistics();
endtask
