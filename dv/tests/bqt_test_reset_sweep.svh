// ============================================================================
// bqt_test_reset_sweep.svh
// Cycles from core reset release to STATUS.ready
// ============================================================================

localparam int SR_BOUND = 8400;

bit      sr_in_reset = 1;
bit      sr_waiting;
longint  sr_release_cycle;
realtime sr_release_time;
longint  sr_tready_cycle;

// Release is the first rising edge with rst_n high, and the ingress side
// opens at the first edge with s_axis_tready high after it
always @(posedge clk) begin
  if (!rst_n) begin
    sr_in_reset = 1;
    sr_waiting  = 0;
  end else if (sr_in_reset) begin
    sr_in_reset      = 0;
    sr_waiting       = 1;
    sr_release_cycle = cycle;
    sr_release_time  = $realtime;
  end
  if (rst_n && sr_waiting && s_axis_tready === 1'b1) begin
    sr_waiting      = 0;
    sr_tready_cycle = cycle;
  end
end

// Back-to-back STATUS reads, two pclk cycles each, from before the release
// until ready is seen. Each read is timed at the edge that completes it.
task automatic sr_poll_status(output realtime last_clear, output realtime first_set, output int polls);
  bit ready = 0;
  while (apb_busy || !presetn) @(posedge pclk);
  apb_busy   = 1;
  polls      = 0;
  last_clear = 0;
  @(posedge pclk);
  psel    <= 1'b1;
  penable <= 1'b0;
  pwrite  <= 1'b0;
  paddr   <= CSR_ADDR_W'(REG_STATUS);
  while (!ready && polls < 20000) begin
    @(posedge pclk);
    penable <= 1'b1;
    do @(posedge pclk); while (pready !== 1'b1 && presetn);
    polls++;
    ready = prdata[0] === 1'b1 && rst_n && !sr_in_reset;
    if (ready) first_set = $realtime;
    else last_clear = $realtime;
    penable <= 1'b0;
  end
  psel    <= 1'b0;
  penable <= 1'b0;
  apb_busy = 0;
  if (!ready) tb_error("reset_sweep: STATUS.ready not seen after 20,000 reads");
endtask

task automatic sr_measure(input string name, input int reset_cycles, input bit with_apb);
  realtime last_clear;
  realtime first_set;
  int      polls;
  real     clear_cycles;
  real     set_cycles;

  fork
    begin
      if (with_apb) begin
        fork
          core_reset(reset_cycles);
          begin
            repeat (2) @(posedge clk);
            apb_reset();
          end
        join
      end else begin
        core_reset(reset_cycles);
      end
    end
    begin
      repeat (4) @(posedge clk);
      while (!presetn) @(posedge pclk);
      sr_poll_status(last_clear, first_set, polls);
    end
  join

  repeat (16) @(posedge clk);
  clear_cycles = (last_clear - sr_release_time) / (CORE_PERIOD * 1ps);
  set_cycles   = (first_set - sr_release_time) / (CORE_PERIOD * 1ps);
  $display("[%0d] reset_sweep %s: STATUS.ready clear at %.1f and set at %.1f cycles after the release (resolution %.1f cycles, %0d reads), s_axis_tready high after %0d cycles",
           cycle, name, clear_cycles, set_cycles, set_cycles - clear_cycles, polls,
           sr_tready_cycle - sr_release_cycle);
  // STATUS sits in the APB domain behind a crossing, so the order of tready
  // and STATUS.ready is reported and not checked
  if (real'(sr_tready_cycle - sr_release_cycle) < clear_cycles) begin
    $display("[%0d] reset_sweep %s: s_axis_tready high %.1f to %.1f cycles before STATUS.ready reads set",
             cycle, name, clear_cycles - real'(sr_tready_cycle - sr_release_cycle),
             set_cycles - real'(sr_tready_cycle - sr_release_cycle));
  end
  if (clear_cycles > real'(SR_BOUND)) begin
    tb_error($sformatf("reset_sweep %s: STATUS.ready still clear %.1f cycles after the core reset release, bound %0d",
                       name, clear_cycles, SR_BOUND));
  end
  if (sr_waiting || sr_tready_cycle - sr_release_cycle > SR_BOUND) begin
    tb_error($sformatf("reset_sweep %s: s_axis_tready first high %0d cycles after the release, bound %0d", name,
                       sr_tready_cycle - sr_release_cycle, SR_BOUND));
  end
  if (last_clear < sr_release_time) begin
    tb_error($sformatf("reset_sweep %s: no STATUS read saw ready clear after the release", name));
  end
endtask

task automatic sr_traffic(input int frames);
  for (int n = 0; n < frames; n++) begin
    int port = n % 4;
    send(frame_of_size(n % 3 == 0 ? 1518 : 64), port, 512 * port + 2 + n % 6, 0, 0);
  end
endtask

task automatic sr_enable();
  for (int p = 0; p < 4; p++) enable_port(p, 25000);
endtask

task automatic test_reset_sweep();
  // The power-on release came before the test, so only its ingress side is
  // timed
  $display("[%0d] reset_sweep power-on: s_axis_tready high %0d cycles after the release", cycle,
           sr_tready_cycle - sr_release_cycle);
  if (sr_tready_cycle - sr_release_cycle > SR_BOUND) begin
    tb_error($sformatf("reset_sweep power-on: s_axis_tready first high %0d cycles after the release, bound %0d",
                       sr_tready_cycle - sr_release_cycle, SR_BOUND));
  end

  // Idle, with a frame offered through the sweep
  sr_enable();
  send(frame_of_size(64), 0, 2, 0, 0);
  wait_drain();
  ingress_hold = 1;
  send(frame_of_size(64), 0, 2, 0, 0);
  fork
    sr_measure("idle", 20, 0);
    begin
      @(negedge rst_n);
      @(posedge rst_n);
      ingress_hold = 0;
    end
  join
  sr_enable();
  wait_drain();

  // In mid-traffic, with a long reset
  sr_traffic(200);
  repeat (3000) @(posedge clk);
  sr_measure("under traffic", 600, 0);
  sr_enable();
  wait_drain();

  // With the APB domain reset beside it
  sr_traffic(100);
  repeat (2000) @(posedge clk);
  sr_measure("with the APB reset", 40, 1);
  sr_enable();
  drain_and_check();
endtask
