// ============================================================================
// bqt_test_credits.svh
// Credit limits, return bursts and credit errors
// ============================================================================

// One extra return pulse on each port of the mask, in one cycle
task automatic inject_returns(input bit [PORTS-1:0] mask);
  @(posedge clk);
  credit_extra = mask;
  repeat (4) @(posedge clk);
endtask

task automatic test_credits();
  localparam int BURST_MBPS = 1_000_000;
  int ports[4]  = '{3, 4, 5, 8};
  int limits[4] = '{1, 2, 255, 32};
  int speeds[4] = '{10000, 10000, 25000, 1000};
  int sizes[5]  = '{64, 65, 1518, 9216, 0};
  int backlog[4] = '{6, 6, 12, 3};
  bit feeding   = 1;
  int data;

  foreach (ports[i]) enable_port(ports[i], speeds[i], limits[i]);
  reg_expect(DEQ_CREDITS + 4 * 9, 0);
  tready_low_percent = 10;

  fork
    // Random traffic to the four ports, with a short backlog on each
    while (feeding) begin
      int k = $urandom_range(3);
      if (upstream_frames() < 4 && bqt_model_port_frames(ports[k]) < backlog[k]) begin
        int       size = sizes[$urandom_range(speeds[k] < 10000 ? 2 : 4)];
        bqt_frame f    = size == 0 ? new_frame(KIND_UDP, 0) : frame_of_size(size);
        send(f, $urandom_range(7), 512 * ports[k] + $urandom_range(63), $urandom_range(7), 0);
        if ($urandom_range(19) == 0) send(new_frame(KIND_SYNC, 64), 15, EXPRESS_BASE + ports[k], 7, 0);
      end
      @(posedge clk);
    end

    // The MACs stall, then return their credits one per cycle
    begin
      for (int n = 0; n < 40; n++) begin
        int k = $urandom_range(3);
        mac_mbps[ports[k]] = 0;
        repeat ($urandom_range(200, 1500)) @(posedge clk);
        mac_mbps[ports[k]] = BURST_MBPS;
        repeat ($urandom_range(20, 300)) @(posedge clk);
        mac_mbps[ports[k]] = speeds[k];
        repeat ($urandom_range(100, 800)) @(posedge clk);
      end
      feeding = 0;
    end
  join

  tready_low_percent = 0;
  foreach (ports[i]) mac_mbps[ports[i]] = speeds[i];
  wait_drain();
  check_idle();

  // Returns beyond the limit saturate and set the sticky bits
  inject_returns(PORTS'((1 << 3) | (1 << 5)));
  reg_expect(DEQ_CREDIT_ERR, (1 << 3) | (1 << 5));
  reg_expect(DEQ_CREDITS + 4 * 3, 1);
  reg_expect(DEQ_CREDITS + 4 * 5, 255);
  reg_write(DEQ_CREDIT_ERR, 0);
  reg_expect(DEQ_CREDIT_ERR, (1 << 3) | (1 << 5));
  reg_write(DEQ_CREDIT_ERR, 1 << 3);
  reg_expect(DEQ_CREDIT_ERR, 1 << 5);
  inject_returns(PORTS'(1 << 8));
  inject_returns(PORTS'(1 << 8));
  reg_expect(DEQ_CREDIT_ERR, (1 << 5) | (1 << 8));
  reg_expect(DEQ_CREDITS + 4 * 8, 32);
  reg_write(DEQ_CREDIT_ERR, (1 << 5) | (1 << 8));
  reg_expect(DEQ_CREDIT_ERR, 0);

  // Returns to a disabled port are ignored, and enabling loads the new limit
  disable_port(4);
  inject_returns(PORTS'(1 << 4));
  reg_expect(DEQ_CREDITS + 4 * 4, 2);
  reg_expect(DEQ_CREDIT_ERR, 0);
  reg_read(DEQ_PORT_CTRL + 4 * 4, data);
  enable_port(4, 10000, 5);
  reg_expect(DEQ_CREDITS + 4 * 4, 5);
  for (int n = 0; n < 20; n++) send(frame_of_size(n % 2 != 0 ? 65 : 1518), n % 8, 512 * 4 + n % 4, 0, 0);

  // A burst of returns right after the limit was reached
  mac_mbps[3] = 0;
  for (int n = 0; n < 10; n++) send(frame_of_size(1518), 9, 512 * 3 + 1, 0, 0);
  repeat (3000) @(posedge clk);
  reg_expect(DEQ_CREDITS + 4 * 3, 0);
  mac_mbps[3] = BURST_MBPS;
  repeat (200) @(posedge clk);
  mac_mbps[3] = speeds[0];

  drain_and_check();
endtask
