// ============================================================================
// bqt_test_ingress_rate.svh
// Ingress acceptance of 64-byte frames at 100 Gb/s
// ============================================================================

localparam int IR_PORTS   = 4;
localparam int IR_MBPS    = 25000;
localparam int IR_SETTLE  = 5000;
localparam int IR_WINDOW  = 60000;
localparam int IR_DEPTH   = 4;

bit     ir_on;
bit     ir_feeding;
longint ir_offered;
longint ir_accepted[PORTS];
longint ir_stall_cycles;
longint ir_stall_runs[int];
longint ir_late_beats;
int     ir_run;

// A beat offered while tready is low waits. One-beat frames are paced to
// one a slot, so a beat may wait one cycle, and a wait of two cycles or
// more holds traffic back.
always @(posedge clk) begin
  if (ir_on && rst_n) begin
    if (s_axis_tvalid) ir_offered++;
    if (s_axis_tvalid && !s_axis_tready) begin
      ir_stall_cycles++;
      ir_run++;
    end else begin
      if (ir_run != 0) ir_stall_runs[ir_run]++;
      if (ir_run >= 2) ir_late_beats++;
      ir_run = 0;
    end
    if (s_axis_tvalid && s_axis_tready) ir_accepted[int'(s_axis_tuser[17:14])]++;
  end
end

task automatic ir_feed();
  int next[IR_PORTS];
  while (ir_feeding) begin
    for (int p = 0; p < IR_PORTS; p++) begin
      while (upstream[p].size() < IR_DEPTH) begin
        send(frame_of_size(64), p, 512 * p + 8 * next[p] + 2 + next[p] % 6, 0, 0);
        next[p] = (next[p] + 1) % 64;
      end
    end
    @(posedge clk);
  end
endtask

task automatic test_ingress_rate();
  // Frames a port sends in the window at its wire rate, 84 bytes a frame
  real    expected = real'(IR_WINDOW) * real'(IR_MBPS) / (real'(64 + WIRE_GAP) * real'(BYTE_UNITS));
  real    seconds  = real'(IR_WINDOW) * real'(CORE_PERIOD) * 1.0e-12;
  longint total    = 0;
  int     worst    = 0;

  for (int p = 0; p < IR_PORTS; p++) begin
    enable_port(p, IR_MBPS);
    ingress_mbps[p]   = IR_MBPS;
    ingress_budget[p] = 0;
  end
  ingress_idle_percent = 0;
  ir_feeding = 1;
  fork
    ir_feed();
    begin
      repeat (IR_SETTLE) @(posedge clk);
      ir_on = 1;
      repeat (IR_WINDOW) @(posedge clk);
      ir_on = 0;
      ir_feeding = 0;
    end
  join

  for (int p = 0; p < IR_PORTS; p++) begin
    real error = (real'(ir_accepted[p]) - expected) / expected;
    total += ir_accepted[p];
    $display("[%0d] ingress_rate: in_port %0d accepted %0d frames, %.2f expected at %0d Mb/s (%.3f%%)", cycle,
             p, ir_accepted[p], expected, IR_MBPS, 100.0 * error);
    if (error < -0.005 || error > 0.005) begin
      tb_error($sformatf("ingress_rate: in_port %0d accepted %0d frames, expected %.2f", p, ir_accepted[p],
                         expected));
    end
  end
  foreach (ir_stall_runs[k]) begin
    $display("[%0d] ingress_rate: %0d waits of %0d cycles", cycle, ir_stall_runs[k], k);
    if (k > worst) worst = k;
  end
  $display("[%0d] ingress_rate: %.3f Mpps accepted, %0d of %0d offered beat cycles with tready low (%.2f%%), longest wait %0d cycles",
           cycle, real'(total) / seconds / 1.0e6, ir_stall_cycles, ir_offered,
           100.0 * real'(ir_stall_cycles) / real'(ir_offered), worst);
  if (ir_late_beats != 0) begin
    tb_error($sformatf("ingress_rate: %0d beats waited two cycles or more for tready at %.1f Mpps", ir_late_beats,
                       real'(total) / seconds / 1.0e6));
  end

  for (int p = 0; p < IR_PORTS; p++) ingress_mbps[p] = 0;
  drain_and_check();
endtask
