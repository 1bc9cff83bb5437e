// ============================================================================
// bqt_test_pause_toggle.svh
// Pause released around a decision on a port without credit
// ============================================================================

// Queue index 0 carries priority 3 and index 2 priority 0, so a strict queue
// of the paused priority sits beside unpaused work
localparam int TOGGLE_PORT     = 0;
localparam int TOGGLE_PRIO     = 3;
localparam int TOGGLE_LIMIT    = 4;
localparam int TOGGLE_PRIO_MAP = 3 | (1 << 3) | (0 << 6) | (2 << 9) | (4 << 12) | (5 << 15) |
                                 (6 << 18) | (7 << 21);

// The paused strict queue and the unpaused queue of each placement: one
// service, two services of one site, two sites of one port
int toggle_paused_queue[3] = '{8 * 0, 8 * 1, 8 * 4};
int toggle_work_queue[3]   = '{8 * 0 + 2, 8 * 0 + 2, 8 * 0 + 2};

task automatic toggle_fill(input int queue, input int frames, output bqt_frame last);
  for (int i = 0; i < frames; i++) begin
    last = frame_of_size(64);
    send(last, 1, queue, TOGGLE_PRIO, 0);
  end
endtask

// One release of the pause at the given offset from the acceptance of the
// first unpaused frame, or a pulse of two cycles when pulse is set
task automatic toggle_once(input int placement, input int offset, input bit pulse);
  bqt_frame last;
  bqt_frame work;
  int       free_cells;

  // No credit left once the first frames of the paused queue have started
  mac_mbps[TOGGLE_PORT] = 0;
  toggle_fill(toggle_paused_queue[placement], TOGGLE_LIMIT + 12, last);
  wait_ingress_empty();
  repeat (150) @(posedge clk);
  set_pause(TOGGLE_PORT, TOGGLE_PRIO, 1'b1);
  repeat (20) @(posedge clk);

  // Unpaused work makes the port ready, and the pause is released while its
  // decision is in flight
  work = frame_of_size(64);
  send(work, 2, toggle_work_queue[placement], 0, 0);
  send(frame_of_size(64), 2, toggle_work_queue[placement], 0, 0);
  while (work.accept_cycle < 0) @(posedge clk);
  while (cycle < work.accept_cycle + longint'(offset)) @(posedge clk);
  pfc_pause[TOGGLE_PORT][TOGGLE_PRIO] <= 1'b0;
  if (pulse) begin
    repeat (2) @(posedge clk);
    pfc_pause[TOGGLE_PORT][TOGGLE_PRIO] <= 1'b1;
  end
  repeat (150) @(posedge clk);

  // Credits again: every frame leaves once and in queue order
  pfc_pause[TOGGLE_PORT][TOGGLE_PRIO] <= 1'b0;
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
  $display("[%0d] pause_toggle: %0d releases and pulses, %0d frames admitted", cycle, runs,
           bqt_model_stat(STAT_ADMITTED, 0));
  drain_and_check();
endtask
