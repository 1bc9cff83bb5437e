// ============================================================================
// bqt_test_random_traffic.svh
// Random queues and sizes on sixteen ports
// ============================================================================

task automatic test_random_traffic();
  int     frames = 3000;
  int     speed[PORTS];
  int     queue_pool[$];
  int     weight_total = 0;
  int     weights[PORTS];

  void'($value$plusargs("FRAMES_TOTAL=%d", frames));

  // Two 25G, four 10G and ten 1G ports make 100 Gb/s
  for (int p = 0; p < PORTS; p++) begin
    speed[p] = p < 2 ? 25000 : (p < 6 ? 10000 : 1000);
    enable_port(p, speed[p]);
    weights[p] = speed[p] / 1000;
    weight_total += weights[p];
  end

  // Eight queues per port, spread over its services
  for (int p = 0; p < PORTS; p++) begin
    for (int i = 0; i < 8; i++) queue_pool.push_back(512 * p + 64 * i + $urandom_range(63));
  end

  tready_low_percent = 20;
  tuser_noise        = 1;

  for (int n = 0; n < frames; n++) begin
    int       roll = $urandom_range(weight_total - 1);
    int       port = 0;
    int       qid;
    int       size_roll = $urandom_range(99);
    bqt_frame f;

    while (roll >= weights[port]) begin
      roll -= weights[port];
      port++;
    end
    qid = queue_pool[8*port+$urandom_range(7)];

    if (size_roll < 30) f = frame_of_size(64);
    else if (size_roll < 55) f = frame_of_size(65);
    else if (size_roll < 70) f = frame_of_size(1518);
    else if (size_roll < 72 && speed[port] > 1000) f = frame_of_size(9216);
    else f = new_frame(KIND_UDP, 0);
    if (f.length > 2048 && speed[port] == 1000) f = frame_of_size(65);

    if ($urandom_range(99) < 2) begin
      send(new_frame($urandom_range(KIND_SYNC, KIND_PDELAY_REQ)), $urandom_range(PORTS - 1),
           EXPRESS_BASE + port, 7, 0);
    end
    send(f, $urandom_range(PORTS - 1), qid, $urandom_range(7), $urandom_range(3));

    // Keep the upstream backlog bounded so drops stay moderate
    while (upstream_frames() > 64) @(posedge clk);
  end

  drain_and_check();
endtask
