// ============================================================================
// bqt_test_shaped_siblings.svh
// Peak-shaped services beside unshaped siblings at full quanta
// ============================================================================

task automatic sibling_service(input int service, input real peak_gbps, input int depth);
  int queue = 8 * service + 2;
  service_quantum(service, 9216);
  queue_quantum(queue, 9216);
  if (peak_gbps > 0) shape_set(SERVICE_NODE + service, 1'b0, peak_gbps, MAX_FRAME + overhead_of[0]);
  shape_backlog(queue, 0, depth);
  shape_lengths[queue] = int'(library_mean(0, MAX_FRAME) + 0.5);
endtask

task automatic test_shaped_siblings();
  int     span   = 72_000;
  int     settle = 15_000;
  int     shaped[$];
  longint t_begin;

  void'($value$plusargs("SIBLING_SPAN=%d", span));
  void'($value$plusargs("SIBLING_SETTLE=%d", settle));
  max_cycles = max_cycles > span + 2 * settle + 200_000 ? max_cycles : span + 2 * settle + 200_000;
  topology_defaults();
  shape_defaults();
  feed_reset();
  feed_longest = MAX_FRAME;
  for (int p = 0; p < PORTS; p++) reg_write(ADM_PORT_MAX + 4 * p, MAX_FRAME);
  enable_port(1, 25000);
  enable_port(2, 10000);

  // Port 1: site 16 with services at 2.0 and 0.5 Gb/s and two unshaped ones
  site_quantum(16, 9216);
  sibling_service(64, 2.0, 24);
  sibling_service(65, 0.5, 24);
  sibling_service(66, 0.0, 24);
  sibling_service(67, 0.0, 24);

  // Port 2: site 32 with a service at 3.0 Gb/s and two unshaped ones
  site_quantum(32, 9216);
  sibling_service(128, 3.0, 24);
  sibling_service(129, 0.0, 24);
  sibling_service(130, 0.0, 24);

  shape_share_sites    = {16, 32};
  shape_share_services = {66, 67, 129, 130};
  shaped = {SERVICE_NODE + 64, SERVICE_NODE + 65, SERVICE_NODE + 128};
  foreach (shaped[i]) begin
    shape_tracked.push_back(shaped[i]);
    shape_rate_before[shaped[i]] = register_rate(shape_pir[shaped[i]]);
    shape_largest[shaped[i]]     = MAX_FRAME;
  end

  // Traffic
  feed_start();
  repeat (settle) @(posedge clk);
  shape_sampling = 1;
  t_begin = cycle;
  shape_interval_begin();
  repeat (span) @(posedge clk);
  shape_interval_end("shaped siblings", shaped);
  shape_sampling = 0;

  // Every 100 us window of every shaped service
  foreach (shaped[i]) check_windows(shaped[i], t_begin, cycle);

  // Every queue must have sent in the interval
  foreach (shape_lengths[queue]) begin
    if (queue_bytes[queue] == shape_queue_start[queue]) begin
      tb_error($sformatf("shaped siblings: queue %0d sent nothing in the interval", queue));
    end
  end

  feed_stop();
  fast_drain();
  drain_and_check();
endtask
