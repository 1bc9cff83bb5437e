// ============================================================================
// bqt_test_pause_toggle.svh
// Pause released around a decision on a port without credit
// ============================================================================

// Queue index 0 carries priority 3, and indices 2, 3 and 4 carry priorities
// 0, 1 and 2, so a strict queue of the paused priority sits beside unpaused
// work
localparam int TOGGLE_PORT     = 0;
localparam int TOGGLE_PRIO     = 3;
localparam int TOGGLE_LIMIT    = 4;
localparam int TOGGLE_ROUNDS   = 3;
localparam int TOGGLE_PRIO_MAP = 3 | (4 << 3) | (0 << 6) | (1 << 9) | (2 << 12) | (5 << 15) |
                                 (6 << 18) | (7 << 21);

// The service of the paused strict queue in each placement: the working
// service itself, another service of its site, a service of another site
int toggle_paused_service[3] = '{0, 1, 4};

task automatic toggle_fill(input int queue, input int frames);
  for (int i = 0; i < frames; i++) send(frame_of_size(64), 1, queue, 0, 0);
endtask

// Each round pauses priority 3 and the work of the rounds before, makes the
// port ready with one frame of a new priority, and releases priority 3 at
// the given offset from that frame's acceptance, for good or for two cycles.
// A decision that counted priority 3 as paused must not push into its FIFO,
// so the rounds would overfill it if one did.
task automatic toggle_once(input int placement, input int offset, input bit pulse);
  bit [NUM_PRIOS-1:0] paused = '0;
  int                 free_cells;

  // No credit left once the first frames of the paused queue have started
  mac_mbps[TOGGLE_PORT] = 0;
  toggle_fill(8 * toggle_paused_service[placement], TOGGLE_LIMIT + 12);
  wait_ingress_empty();
  repeat (150) @(posedge clk);

  for (int round = 0; round < TOGGLE_ROUNDS; round++) begin
    bqt_frame work = frame_of_size(64);
    paused[TOGGLE_PRIO] = 1'b1;
    @(posedge clk);
    pfc_pause[TOGGLE_PORT] <= paused;
    repeat (20) @(posedge clk);
    send(work, 2, 2 + round, 0, 0);
    send(frame_of_size(64), 2, 2 + round, 0, 0);
    while (work.accept_cycle < 0) @(posedge clk);
    while (cycle < work.accept_cycle + longint'(offset)) @(posedge clk);
    pfc_pause[TOGGLE_PORT][TOGGLE_PRIO] <= 1'b0;
    if (pulse) begin
      repeat (2) @(posedge clk);
      pfc_pause[TOGGLE_PORT][TOGGLE_PRIO] <= 1'b1;
    end
    repeat (150) @(posedge clk);
    paused[round] = 1'b1;
  end

  // Credits again: every frame leaves once and in queue order
  pfc_pause[TOGGLE_PORT] <= '0;
  mac_mbps[TOGGLE_PORT] = 10000;
  wait_drain(20_000);
  reg_peek(REG_FREE_CELLS, free_cells);
  if (free_cells != TOTAL_CELLS) begin
    tb_error($sformatf("pause_toggle: placement %0d offset %0d%s: FREE_CELLS %0d after drain", placement,
                       offset, pulse ? " pulse" : "", free_cells));
  end
endtask

task automatic test_pause_toggle();
  int first = 0;
  int last  = 47;
  int runs  = 0;

  void'($value$plusargs("TOGGLE_FIRST=%d", first));
  void'($value$plusargs("TOGGLE_LAST=%d", last));
  max_cycles = 3_000_000 + 3 * 2 * longint'(last - first + 1) * 5_000;
  reg_write(SCH_PRIO_MAP, TOGGLE_PRIO_MAP);
  enable_port(TOGGLE_PORT, 10000, TOGGLE_LIMIT);

  for (int placement = 0; placement < 3; placement++) begin
    for (int offset = first; offset <= last; offset++) begin
      toggle_once(placement, offset, 1'b0);
      toggle_once(placement, offset, 1'b1);
      runs += 2;
    end
    $display("[%0d] pause_toggle: placement %0d done, offsets %0d to %0d", cycle, placement, first, last);
  end
  $display("[%0d] pause_toggle: %0d runs of %0d rounds, %0d frames admitted", cycle, runs, TOGGLE_ROUNDS,
           bqt_model_stat(STAT_ADMITTED, 0));
  drain_and_check();
endtask
