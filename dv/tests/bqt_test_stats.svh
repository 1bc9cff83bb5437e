// ============================================================================
// bqt_test_stats.svh
// Statistics under drops of every reason, read while counting
// ============================================================================

// Low word, then high word, of a random counter in use
task automatic read_random_counter(input int queues[$]);
  int data;
  int addr;
  int pick = $urandom_range(9);

  if (pick < 2) begin
    addr = REG_DROP_COUNT + 8 * $urandom_range(1, 10);
  end else if (pick < 5) begin
    addr = REG_PORT_STATS + 32 * $urandom_range(4) + 8 * $urandom_range(2);
  end else begin
    addr = QSTAT + 32 * queues[$urandom_range(queues.size() - 1)] + 8 * $urandom_range(3);
  end
  reg_read(addr, data);
  reg_read(addr + 4, data);
endtask

task automatic test_stats();
  localparam int HOLD_PORT     = 4;
  localparam int OFF_PORT      = 12;
  localparam int LOSSLESS_PRIO = 6;
  localparam int LOSSLESS_IN   = 5;
  localparam int PHASE         = 30_000;
  int lossy_queues[$];
  int used_queues[$];
  int threshold_queue = 512 * 2 + 36;
  int wred_queue      = 512 * 0 + 45;
  int disabled_queue  = 512 * 1 + 50;
  int lossless_queue  = 512 * HOLD_PORT + 6;
  int prios[7]        = '{0, 1, 2, 3, 4, 5, 7};
  int sizes[4]        = '{64, 65, 1518, 0};
  int pair            = 2 * LOSSLESS_IN;
  int reads           = 0;
  int data;
  bit feeding         = 1;
  bit holding         = 0;
  bit reading         = 1;

  for (int p = 0; p < 4; p++) begin
    enable_port(p, 25000);
    for (int i = 0; i < 4; i++) lossy_queues.push_back(512 * p + 9 * i);
  end

  // The held port keeps its express frames, which fill its FIFO and, in the
  // short phase, the pool, while express frames for a disabled port are
  // dropped
  hold_express_port(HOLD_PORT);

  // Sources of drops for reasons 2 to 6
  reg_write(ADM_SHARED_LIM, 3000);
  foreach (lossy_queues[i]) reg_write(ADM_QCFG + 4 * lossy_queues[i], 1 | (12 << 1));
  reg_write(ADM_QCFG + 4 * threshold_queue, 1 | (3 << 1));
  reg_write(ADM_QCFG + 4 * disabled_queue, 8 << 1);
  reg_write(ADM_QCFG + 4 * wred_queue, 1 | (12 << 1) | (2 << 5) | (1 << 9));
  for (int k = 0; k < 3; k++) begin
    reg_write(ADM_WRED + 64 * 2 + 16 * k + 0, 4 - k);
    reg_write(ADM_WRED + 64 * 2 + 16 * k + 4, 60 - 20 * k);
    reg_write(ADM_WRED + 64 * 2 + 16 * k + 8, 'h0400_0000 << k);
  end
  reg_write(ADM_WRED + 64 * 2 + 'h30, 2);
  reg_write(ADM_LOSSLESS, 'h8 | LOSSLESS_PRIO);
  reg_write(ADM_PAIR + 16 * pair + 0, 8);
  reg_write(ADM_PAIR + 16 * pair + 4, 4);
  reg_write(ADM_PAIR + 16 * pair + 8, 24);

  used_queues = lossy_queues;
  used_queues.push_back(threshold_queue);
  used_queues.push_back(wred_queue);
  used_queues.push_back(disabled_queue);
  used_queues.push_back(lossless_queue);

  fork
    // Unpaced ingress well above the 100 Gb/s of egress
    while (feeding) begin
      if (!holding && upstream_frames() < 24) begin
        int       roll = $urandom_range(99);
        int       size = sizes[$urandom_range(3)];
        bqt_frame f    = size == 0 ? new_frame(KIND_UDP, 0) : frame_of_size(size);
        int       port = $urandom_range(LOSSLESS_IN - 1);
        int       prio = prios[$urandom_range(6)];
        if (roll < 2) begin
          send(f, port, EXPRESS_BASE + PORTS + $urandom_range(16383 - EXPRESS_BASE - PORTS), prio, 0);
        end else if (roll < 5) begin
          send(f, port, disabled_queue, prio, 0);
        end else if (roll < 10) begin
          send(f, port, threshold_queue, prio, $urandom_range(3));
        end else if (roll < 20) begin
          send(frame_of_size(65), port, wred_queue, prio, $urandom_range(3));
        end else if (roll < 25) begin
          send(f, LOSSLESS_IN, lossless_queue, LOSSLESS_PRIO, 0);
        end else if (roll < 30) begin
          send(new_frame(KIND_SYNC, 64), 6 + port,
               EXPRESS_BASE + (roll < 27 ? HOLD_PORT : roll == 29 ? OFF_PORT : port), 7, 0);
        end else begin
          send(f, port, lossy_queues[$urandom_range(lossy_queues.size() - 1)], prio,
               $urandom_range(3));
        end
      end
      @(posedge clk);
    end

    // Counters read while they count, leaving the bus free now and then for
    // the configuration writes
    while (reading) begin
      read_random_counter(used_queues);
      reads++;
      repeat (3) @(posedge pclk);
    end

    // A short phase with the express pool nearly full
    begin
      // The model takes a write when its access ends, while a decision may
      // see it earlier, so ingress is idle around each limit change.
      repeat (PHASE) @(posedge clk);
      holding = 1;
      wait_ingress_empty();
      reg_write(ADM_EXPRESS_LIM, 40);
      holding = 0;
      repeat (PHASE / 3) @(posedge clk);
      holding = 1;
      wait_ingress_empty();
      reg_write(ADM_EXPRESS_LIM, 2048);
      holding = 0;
      repeat (PHASE / 3) @(posedge clk);
      feeding = 0;
      wait_ingress_empty();
      repeat (2000) @(posedge clk);
      reading = 0;
    end
  join

  $display("[%0d] stats: %0d counters read during traffic", cycle, reads);
  for (int r = 1; r <= 9; r++) expect_drops(r);

  // The held headroom sets the high-water mark again after a clear
  reg_read(ADM_PAIR_STATS + 8 * pair, data);
  reg_read(ADM_PAIR_STATS + 8 * pair + 4, data);
  reg_write(ADM_PAIR_STATS + 8 * pair + 4, 0);
  repeat (100) @(posedge clk);
  reg_read(ADM_PAIR_STATS + 8 * pair + 4, data);
  reg_read(ADM_PAIR + 16 * pair + 'hC, data);
  if (data[30:16] != 15'(bqt_model_stat(STAT_PAIR_HEADROOM, pair)) || data[31] !== 1'b1) begin
    tb_error($sformatf("stats: PAIR_STATUS[%0d] reads %08h with the headroom held", pair, data));
  end

  mac_mbps[HOLD_PORT] = 10000;
  drain_and_check();
endtask
