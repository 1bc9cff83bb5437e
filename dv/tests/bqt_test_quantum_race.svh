// ============================================================================
// bqt_test_quantum_race.svh
// DWRR quanta rewritten under traffic
// ============================================================================

localparam int QRACE_PORT     = 0;
localparam int QRACE_SERVICES = 4;
localparam int QRACE_DEPTH    = 12;
localparam int QRACE_LIMIT    = 32;

// Every quantum is a whole number of its queue's frames, each set of queue
// quanta sums to 2,304 bytes, and every service quantum is a multiple of
// that, so each turn of a service holds whole rounds of its queues
localparam int QRACE_LENGTH[8]      = '{64, 64, 64, 128, 192, 64, 128, 192};
localparam int QRACE_QUANTUM_A[8]   = '{0, 0, 192, 384, 576, 320, 256, 576};
localparam int QRACE_QUANTUM_B[8]   = '{0, 0, 320, 256, 384, 576, 384, 384};
localparam int QRACE_SERVICE_A[4]   = '{9216, 9216, 9216, 9216};
localparam int QRACE_SERVICE_B[4]   = '{9216, 9216, 4608, 4608};

int qrace_queue_quantum[8];
int qrace_service_quantum[QRACE_SERVICES];

task automatic qrace_queue_write(input int k, input bit second);
  int quantum = second ? QRACE_QUANTUM_B[k] : QRACE_QUANTUM_A[k];
  for (int v = 0; v < QRACE_SERVICES; v++) reg_write(SCH_QUEUE_QUANT + 4 * (8 * v + k), quantum);
  qrace_queue_quantum[k] = quantum;
endtask

task automatic qrace_service_write(input int v, input bit second);
  int quantum = second ? QRACE_SERVICE_B[v] : QRACE_SERVICE_A[v];
  reg_write(SCH_SVC_QUANT + 4 * v, quantum);
  qrace_service_quantum[v] = quantum;
endtask

// Bytes of each queue index over the services, against the fluid shares of
// the quanta in force. The bound on the interval is the one of the pause
// test: one quantum and one frame of the index at each end, and its part of
// the MAC FIFO.
task automatic qrace_measure(input string step, input int cycles);
  longint start[8];
  real    fluid[8];
  real    total = 0;
  int     least = QRACE_DEPTH;

  for (int k = 0; k < 8; k++) begin
    start[k] = 0;
    for (int v = 0; v < QRACE_SERVICES; v++) start[k] += queue_bytes[8 * v + k];
  end
  repeat (cycles) begin
    @(posedge clk);
    for (int v = 0; v < QRACE_SERVICES; v++) begin
      for (int k = 2; k < 8; k++) if (bound_held[8 * v + k] < least) least = bound_held[8 * v + k];
    end
  end

  // The shares assume that no queue ran dry, by the rule of the pause test
  $display("[%0d] quantum_race %s: least frames held by a queue %0d", cycle, step, least);
  if (least < PAUSE_HELD_MIN) tb_error($sformatf("quantum_race %s: a queue may have run dry", step));

  bqt_shares_clear();
  for (int p = 0; p < PORTS; p++) bqt_shares_port(p, 0.0, overhead_of[p]);
  bqt_shares_port(QRACE_PORT, bytes_per_cycle(mac_mbps[QRACE_PORT]), overhead_of[QRACE_PORT]);
  for (int v = 0; v < QRACE_SERVICES; v++) begin
    bqt_shares_service(v, service_site[v], 0.0, -1.0, qrace_service_quantum[v]);
    for (int k = 2; k < 8; k++) begin
      bqt_shares_queue(8 * v + k, qrace_queue_quantum[k], real'(QRACE_LENGTH[k]), -1.0);
    end
  end
  bqt_shares_solve();
  for (int k = 0; k < 8; k++) begin
    fluid[k] = 0;
    for (int v = 0; v < QRACE_SERVICES; v++) fluid[k] += bqt_shares_rate(SHARES_QUEUE, 8 * v + k);
    total += fluid[k];
  end

  for (int k = 2; k < 8; k++) begin
    longint bytes = -start[k];
    real    frame = real'(QRACE_LENGTH[k] + overhead_of[QRACE_PORT]);
    real    turn  = real'(qrace_queue_quantum[k]) * frame / real'(QRACE_LENGTH[k]);
    real    ends  = 2.0 * (turn + frame) + fluid[k] / total * real'(QRACE_LIMIT * 64);
    real    error;
    for (int v = 0; v < QRACE_SERVICES; v++) bytes += queue_bytes[8 * v + k];
    error = fluid[k] > 0 ? (real'(bytes) / real'(cycles) - fluid[k]) / fluid[k] : 1.0;
    $display("[%0d] quantum_race %s: queue index %0d at %6.3f Gb/s, fluid %6.3f (%s%.2f%%)", cycle,
             step, k, gbps_of(real'(bytes), cycles), gbps_of(fluid[k] * real'(cycles), cycles),
             error < 0 ? "-" : "+", 100.0 * (error < 0 ? -error : error));
    if (ends > 0.02 * fluid[k] * real'(cycles)) begin
      tb_error($sformatf("quantum_race %s: %0d cycles are too short to resolve 2%% of queue index %0d",
                         step, cycles, k));
    end
    if (error > 0.02 || error < -0.02) begin
      tb_error($sformatf("quantum_race %s: queue index %0d at %.3f Gb/s, fluid %.3f", step, k,
                         gbps_of(real'(bytes), cycles), gbps_of(fluid[k] * real'(cycles), cycles)));
    end
  end
endtask

task automatic test_quantum_race();
  int writes   = 60;
  int interval = 72_000;
  int queues[$];

  void'($value$plusargs("QRACE_WRITES=%d", writes));
  void'($value$plusargs("QRACE_CYCLES=%d", interval));
  topology_defaults();
  feed_reset();
  enable_port(QRACE_PORT, 25000, QRACE_LIMIT);
  track_on     = 1;
  track_unique = 1;

  // First quanta, then one frame through each queue so that every deficit
  // falls from its reset value to its quantum
  for (int k = 2; k < 8; k++) qrace_queue_write(k, 1'b0);
  for (int v = 0; v < QRACE_SERVICES; v++) qrace_service_write(v, 1'b0);
  for (int v = 0; v < QRACE_SERVICES; v++) begin
    for (int k = 2; k < 8; k++) queues.push_back(8 * v + k);
  end
  prime_queues(queues);

  foreach (queues[i]) begin
    feed_depth[queues[i]]  = QRACE_DEPTH;
    feed_length[queues[i]] = QRACE_LENGTH[queues[i] % 8];
  end
  feed_start();
  repeat (10_000) @(posedge clk);
  qrace_measure("first quanta", interval);

  // Queue and service quanta flipped between the two sets while every queue
  // is backlogged, ending on the second set
  for (int n = 0; n < writes; n++) begin
    if ($urandom_range(3) != 0) qrace_queue_write($urandom_range(2, 7), $urandom_range(1));
    else qrace_service_write($urandom_range(QRACE_SERVICES - 1), $urandom_range(1));
    repeat ($urandom_range(400)) @(posedge clk);
  end
  for (int k = 2; k < 8; k++) qrace_queue_write(k, 1'b1);
  for (int v = 0; v < QRACE_SERVICES; v++) qrace_service_write(v, 1'b1);

  // Each node keeps its old quantum until its turn ends, and every service
  // takes a turn within a few thousand cycles here
  repeat (20_000) @(posedge clk);
  qrace_measure("second quanta", interval);

  feed_stop();
  fast_drain();
  track_unique = 0;
  drain_and_check();
endtask
