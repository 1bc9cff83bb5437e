// ============================================================================
// bqt_test_sync_credit.svh
// Sync frames on a 1 Gb/s port with no credit left
// ============================================================================

// Cycles until the MAC model of a port returns its next credit
function automatic longint cycles_to_credit(int port);
  int     entry;
  longint cost;
  if (mac_fifo[port].size() == 0 || mac_mbps[port] == 0) return 0;
  entry = mac_fifo[port][0];
  cost  = longint'((entry & 'hFF) + ((entry >> 8) != 0 ? WIRE_GAP : 0)) * BYTE_UNITS;
  return (cost - mac_budget[port] + mac_mbps[port] - 1) / mac_mbps[port];
endfunction

// Start of the next regular frame on a port, from the egress log
task automatic wait_regular_start(input int port, output int index);
  int seen = egress_starts.size();
  index = -1;
  while (index < 0) begin
    @(posedge clk);
    for (; seen < egress_starts.size(); seen++) begin
      if (egress_starts[seen].port == port && !egress_starts[seen].express) index = seen;
    end
  end
endtask

// A sync frame must start behind at most the frame already started on its
// port, within 120 cycles plus that frame's time at the port rate. A regular
// frame that starts less than 120 cycles after the sync frame's SOP may have
// been granted before the sync frame reached its express queue, so it counts
// as the frame in progress. Any later one has overtaken the sync frame.
task automatic check_sync(input bqt_frame sync, input int port, input string label,
                          output longint latency);
  localparam int ALLOWANCE = 120;
  int       index    = -1;
  longint   start;
  longint   bound    = ALLOWANCE;
  longint   longest  = 0;
  bqt_frame ahead;

  while (sync.accept_cycle < 0) @(posedge clk);
  while (index < 0 && cycle < sync.accept_cycle + 200_000) begin
    foreach (egress_starts[i]) begin
      if (index < 0 && egress_starts[i].port == port && egress_starts[i].express &&
          egress_starts[i].cycle >= sync.accept_cycle) begin
        index = i;
      end
    end
    if (index < 0) repeat (16) @(posedge clk);
  end
  if (index < 0) begin
    tb_error($sformatf("%s: sync frame accepted at cycle %0d never left", label, sync.accept_cycle));
    latency = -1;
    return;
  end
  start   = egress_starts[index].cycle;
  latency = start - sync.accept_cycle;

  for (int i = 0; i < index; i++) begin
    if (egress_starts[i].port != port || egress_starts[i].express) continue;
    ahead = started_frame(egress_starts[i]);
    if (egress_starts[i].cycle < sync.accept_cycle) begin
      longest = ahead != null ? ahead.length : 0;
    end else if (egress_starts[i].cycle < sync.accept_cycle + ALLOWANCE) begin
      if (ahead != null && ahead.length > longest) longest = ahead.length;
      $display("[%0d] %s: frame started %0d cycles after the sync SOP went first", cycle, label,
               egress_starts[i].cycle - sync.accept_cycle);
    end else begin
      tb_error($sformatf("%s: frame started at cycle %0d overtook the sync frame accepted at %0d",
                         label, egress_starts[i].cycle, sync.accept_cycle));
    end
  end
  if (longest > 0) begin
    bound += longint'($ceil(real'(longest + WIRE_GAP) * cycles_per_byte(mac_mbps[port])));
  end
  if (latency > bound) begin
    tb_error($sformatf("%s: sync SOP to SOP %0d cycles, bound %0d", label, latency, bound));
  end
  if (egress_starts[index].timestamp !== sync.timestamp) begin
    tb_error($sformatf("%s: timestamp %h, sent %h", label, egress_starts[index].timestamp,
                       sync.timestamp));
  end
  $display("[%0d] %s: sync SOP to SOP %0d cycles, bound %0d", cycle, label, latency, bound);
endtask

task automatic test_sync_credit();
  localparam int PORT    = 6;
  localparam int QUEUE   = 512 * PORT + 2;
  localparam int BACKLOG = 2;
  int       index;
  int       ends;
  longint   latency;
  longint   jumbo_time;
  bit       feeding = 1;
  bqt_frame sync;

  enable_port(PORT, 1000);
  bqt_model_latency_check(1);
  egress_logging = 1;
  jumbo_time = longint'(real'(9216 + WIRE_GAP) * cycles_per_byte(1000));

  fork
    // Jumbo frames stay queued behind the one in progress
    while (feeding) begin
      if (bqt_model_outstanding() + upstream_frames() < BACKLOG + 1) begin
        send(frame_of_size(9216), 0, QUEUE, 0, 0);
      end
      repeat (64) @(posedge clk);
    end

    begin
      // Mid-jumbo with the MAC FIFO full
      wait_regular_start(PORT, index);
      while (cycle < egress_starts[index].cycle + jumbo_time * 2 / 5) @(posedge clk);
      if (mac_held[PORT] < port_limit[PORT] - 1) begin
        tb_error($sformatf("sync_credit: MAC FIFO holds %0d beats, expected it full", mac_held[PORT]));
      end
      sync = new_frame(KIND_SYNC, 64);
      send(sync, 15, EXPRESS_BASE + PORT, 7, 0);
      check_sync(sync, PORT, "sync_credit mid-jumbo", latency);

      // Just after a jumbo's last beat, with no credit back yet, so the next
      // jumbo has not been read and must wait behind the sync frame
      do begin
        ends = egress_eops[PORT];
        while (egress_eops[PORT] == ends) @(posedge clk);
      end while (cycles_to_credit(PORT) < 140);
      if (mac_held[PORT] < port_limit[PORT] - 1) begin
        tb_error($sformatf("sync_credit: MAC FIFO holds %0d beats at the jumbo end", mac_held[PORT]));
      end
      sync = new_frame(KIND_SYNC, 90);
      send(sync, 15, EXPRESS_BASE + PORT, 7, 0);
      check_sync(sync, PORT, "sync_credit after jumbo", latency);

      // Early in a jumbo, two sync frames in a row
      wait_regular_start(PORT, index);
      repeat (5 * 184) @(posedge clk);
      sync = new_frame(KIND_SYNC, 64);
      send(sync, 15, EXPRESS_BASE + PORT, 7, 0);
      send(new_frame(KIND_DELAY_REQ, 64), 15, EXPRESS_BASE + PORT, 7, 0);
      check_sync(sync, PORT, "sync_credit early in jumbo", latency);
      feeding = 0;
    end
  join

  // The remaining jumbos leave at a faster MAC rate
  mac_mbps[PORT] = 40000;
  drain_and_check();
  if (bqt_model_stat(STAT_EXPRESS_COUNT, 0) != 4) begin
    tb_error($sformatf("sync_credit: %0d express frames left, 4 sent", bqt_model_stat(STAT_EXPRESS_COUNT, 0)));
  end
endtask
