// ============================================================================
// bqt_test_topology.svh
// Services and sites moved under traffic, committed site beside excess
// ============================================================================

task automatic site_services(input int site, input int first, input int last);
  reg_write(SCH_SITE_SVCS + 4 * site, first | (last << 16));
endtask

task automatic service_parent(input int service, input int site);
  reg_write(SCH_SVC_PARENT + 4 * service, site);
  service_site[service] = site;
endtask

task automatic port_sites(input int port, input int first, input int last);
  reg_write(SCH_PORT_SITES + 4 * port, first | (last << 8));
  for (int s = first; s <= last; s++) site_port[s] = port;
endtask

// A moved service must keep sending once the configuration is consistent
task automatic expect_progress(input string step, input int queue, input int cycles);
  int     start = queue_left[queue];
  longint since = cycle;
  while (queue_left[queue] == start && cycle - since < cycles) @(posedge clk);
  if (queue_left[queue] == start) begin
    tb_error($sformatf("topology %s: queue %0d sent nothing for %0d cycles", step, queue, cycles));
  end else begin
    $display("[%0d] topology %s: queue %0d sent again after %0d cycles", cycle, step, queue, cycle - since);
  end
endtask

// ==========================================================================
// Committed site with single frames beside a backlogged excess site
// ==========================================================================

task automatic topology_committed(input int cycles);
  int     single = 8 * 128 + 2;
  int     vmiss_before;
  int     vmiss_after;
  int     frames = 0;
  longint worst = 0;
  longint start_wire;
  real    ratio;
  longint stop_at;

  enable_port(2, 10000);
  shape_set(SITE_NODE + 32, 1'b1, 2.0, 1538);
  for (int v = 132; v < 136; v++) begin
    feed_depth[8*v+2]  = 4;
    feed_length[8*v+2] = 0;
  end
  feed_longest = 1518;
  feed_start();
  repeat (5000) @(posedge clk);
  reg_peek(SCH_VMISS, vmiss_before);

  start_wire = wire_bytes[2];
  stop_at = cycle + cycles;
  while (cycle < stop_at) begin
    int     left = queue_left[single];
    longint sent = cycle;
    track_send(make_frame(0, 1518), 2, single, 0, 0);
    while (queue_left[single] == left && cycle - sent < 20_000) @(posedge clk);
    if (queue_left[single] == left) tb_error("topology: single frame of the committed site never left");
    if (cycle - sent > worst) worst = cycle - sent;
    frames++;
    repeat ($urandom_range(300)) @(posedge clk);
  end
  ratio = real'(wire_bytes[2] - start_wire) / (real'(cycle - (stop_at - cycles)) * bytes_per_cycle(10000));
  reg_peek(SCH_VMISS, vmiss_after);
  $display("[%0d] topology: committed site sent %0d single frames (worst %0d cycles), port 2 at %.3f%% of its rate, VMISS %0d then %0d",
           cycle, frames, worst, 100.0 * ratio, vmiss_before, vmiss_after);
  if (vmiss_before != 0 || vmiss_after != 0) tb_error($sformatf("topology: VMISS reads %0d in a steady configuration", vmiss_after));
  if (ratio < 0.995) tb_error($sformatf("topology: port 2 at %.3f%% of its rate beside a committed site", 100.0 * ratio));

  feed_stop();
  fast_drain();
  shape_set(SITE_NODE + 32, 1'b1, 0.0, 0);
  feed_reset();
endtask

// ==========================================================================
// Moves under traffic
// ==========================================================================

task automatic topology_backlog(input int services[$]);
  feed_reset();
  feed_longest = 256;
  foreach (services[i]) begin
    feed_depth[8*services[i]+2]  = 4;
    feed_length[8*services[i]+2] = 0;
  end
endtask

task automatic topology_site_move(input int cycles);
  track_unique = 1;
  topology_backlog({4, 5, 6, 7, 8, 9, 10, 11, 64, 65});
  feed_start();
  repeat (cycles) @(posedge clk);

  // Service 7 from site 1 to site 2, on port 0
  site_services(1, 4, 6);
  service_parent(7, 2);
  site_services(2, 7, 11);
  expect_progress("service 7 into site 2", 8 * 7 + 2, 20_000);
  repeat (cycles) @(posedge clk);

  // And back
  site_services(2, 8, 11);
  service_parent(7, 1);
  site_services(1, 4, 7);
  expect_progress("service 7 back into site 1", 8 * 7 + 2, 20_000);
  repeat (cycles) @(posedge clk);

  feed_stop();
  fast_drain();
  track_unique = 0;
endtask

// The model ties a backlogged queue to one port, so this part runs on the
// testbench's own scoreboard with the model stopped
task automatic topology_port_move(input int cycles);
  longint start;
  int     data;

  model_on     = 0;
  track_unique = 1;
  track_data   = 1;
  track_clear();
  enable_port(1, 10000);
  topology_backlog({4, 5, 6, 7, 8, 9, 10, 11, 60, 61, 62, 63, 64, 65});
  feed_start();
  repeat (cycles) @(posedge clk);

  // Service 7 to site 31 of port 1, whose own services carry nothing
  site_services(1, 4, 6);
  site_services(31, 7, 7);
  service_parent(7, 31);
  site_port[31] = 1;
  expect_progress("service 7 onto port 1", 8 * 7 + 2, 20_000);
  repeat (cycles) @(posedge clk);

  // Site 15 with its backlogged services to port 1
  port_sites(0, 0, 14);
  port_sites(1, 15, 31);
  expect_progress("site 15 onto port 1", 8 * 60 + 2, 20_000);
  repeat (cycles) @(posedge clk);

  // Back to the reset topology
  port_sites(1, 16, 31);
  port_sites(0, 0, 15);
  site_services(31, 124, 127);
  service_parent(7, 1);
  site_services(1, 4, 7);
  expect_progress("service 7 back on port 0", 8 * 7 + 2, 20_000);
  repeat (cycles) @(posedge clk);

  // Every frame leaves exactly once
  feed_stop();
  for (int p = 0; p < PORTS; p++) if (port_enabled[p]) mac_mbps[p] = FAST_MBPS;
  start = cycle;
  while ((track_left != track_sent || upstream_frames() != 0) && cycle - start < 200_000) begin
    repeat (64) @(posedge clk);
  end
  repeat (500) @(posedge clk);
  $display("[%0d] topology: %0d frames sent across the moves, %0d left, %0d missing", cycle,
           track_sent, track_left, track_queue.size());
  if (track_queue.size() != 0) begin
    int shown = 0;
    foreach (track_queue[tag]) begin
      if (shown++ < 5) tb_error($sformatf("topology: frame %0d of queue %0d never left", tag, track_queue[tag]));
    end
  end
  for (int r = 1; r <= 8; r++) begin
    reg_peek(REG_DROP_COUNT + 8 * r, data);
    if (data != 0) tb_error($sformatf("topology: DROP_COUNT[%0d] reads %0d", r, data));
  end
  reg_peek(REG_FREE_CELLS, data);
  if (data != TOTAL_CELLS) tb_error($sformatf("topology: FREE_CELLS reads %0d after the drain", data));
  track_unique = 0;
  track_data   = 0;
endtask

task automatic test_topology();
  int cycles = 15_000;
  void'($value$plusargs("TOPOLOGY_CYCLES=%d", cycles));
  topology_defaults();
  shape_defaults();
  track_on = 1;

  topology_committed(4 * cycles);
  enable_port(0, 10000);
  enable_port(1, 10000);
  topology_site_move(cycles);
  sample_touched_queues(16);
  check_idle();
  check_statistics();
  topology_port_move(cycles);
  check_idle();
endtask
