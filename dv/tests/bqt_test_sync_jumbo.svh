// ============================================================================
// bqt_test_sync_jumbo.svh
// Sync frames arriving mid-jumbo on a 10 Gb/s port
// ============================================================================

task automatic test_sync_jumbo();
  localparam int PORT = 1;
  int       offsets[5] = '{5, 35, 65, 95, 100};
  int       queues[2]  = '{512 * PORT + 2, 512 * PORT + 10};
  int       index;
  int       ends;
  int       sent = 0;
  longint   latency;
  longint   worst = 0;
  longint   jumbo_time;
  bit       feeding = 1;
  bqt_frame sync;

  enable_port(0, 25000);
  enable_port(PORT, 10000);
  enable_port(2, 10000);
  bqt_model_latency_check(1);
  egress_logging    = 1;
  ingress_mbps[0]   = 12000;
  ingress_mbps[1]   = 27000;
  ingress_mbps[2]   = 11000;
  jumbo_time = longint'(real'(9216 + WIRE_GAP) * cycles_per_byte(10000));

  fork
    // Jumbo frames on the sync port, full-size frames on its neighbours
    while (feeding) begin
      if (upstream[0].size() < 2) send(frame_of_size(9216), 0, queues[$urandom_range(1)], 1, 0);
      if (upstream[1].size() < 2) send(frame_of_size(1518), 1, 2, 0, 0);
      if (upstream[2].size() < 2) send(frame_of_size(1518), 2, 512 * 2 + 3, 0, 0);
      @(posedge clk);
    end

    begin
      repeat (8000) @(posedge clk);
      for (int round = 0; round < 2; round++) begin
        foreach (offsets[k]) begin
          if (offsets[k] < 100) begin
            wait_regular_start(PORT, index);
            while (cycle < egress_starts[index].cycle + jumbo_time * offsets[k] / 100) @(posedge clk);
          end else begin
            ends = egress_eops[PORT];
            while (egress_eops[PORT] == ends) @(posedge clk);
          end
          sync = new_frame(KIND_SYNC, round == 0 ? 64 : 90);
          send(sync, 15, EXPRESS_BASE + PORT, 7, 0);
          sent++;
          check_sync(sync, PORT, $sformatf("sync_jumbo at %0d%%", offsets[k]), latency);
          if (latency > worst) worst = latency;
        end
      end
      feeding = 0;
    end
  join

  for (int p = 0; p < 3; p++) ingress_mbps[p] = 0;
  drain_and_check();
  if (bqt_model_stat(STAT_EXPRESS_COUNT, 0) != sent) begin
    tb_error($sformatf("sync_jumbo: %0d express frames left, %0d sent", bqt_model_stat(STAT_EXPRESS_COUNT, 0), sent));
  end
  $display("[%0d] sync_jumbo: %0d sync frames, worst SOP to SOP %0d cycles, jumbo %0d cycles", cycle,
           sent, worst, jumbo_time);
endtask
