// ============================================================================
// bqt_test_express_cap.svh
// Express flood held to its cap beside scheduled traffic
// ============================================================================

task automatic test_express_cap();
  localparam int  PORT        = 2;
  localparam int  PORT_MBPS   = 10000;
  localparam int  FLOOD_MBPS  = 3500;
  localparam int  FLOOD_PORT  = 4;
  localparam int  DATA_PORT   = 3;
  localparam int  SETTLE      = 6000;
  localparam int  WINDOW      = 60_000;
  localparam int  SYNC_BYTES  = 64;
  int     caps[2]      = '{1000, 2500};
  int     queues[2]    = '{512 * PORT + 0, 512 * PORT + 2};
  bit     feeding      = 1;
  int     first;
  int     express_frames;
  longint wire_start;
  real    cap_gbps;
  real    express_gbps;
  real    regular_gbps;
  real    window_ns    = real'(WINDOW) * real'(CORE_PERIOD) / 1000.0;

  enable_port(PORT, PORT_MBPS);
  egress_logging = 1;
  ingress_mbps[FLOOD_PORT] = FLOOD_MBPS;
  ingress_mbps[DATA_PORT]  = PORT_MBPS;
  foreach (queues[i]) reg_write(ADM_QCFG + 4 * queues[i], 1 | (5 << 1));
  reg_write(SHP_XCAP + 16 * PORT + 4, 1000);

  fork
    // Express flood above the cap, and full-size frames on the scheduled side
    while (feeding) begin
      if (upstream[FLOOD_PORT].size() < 2) send(new_frame(KIND_SYNC, SYNC_BYTES), FLOOD_PORT, EXPRESS_BASE + PORT, 7, 0);
      if (upstream[DATA_PORT].size() < 2) send(frame_of_size(1518), DATA_PORT, queues[$urandom_range(1)], 0, 0);
      @(posedge clk);
    end

    begin
      foreach (caps[k]) begin
        // Bytes per core cycle times 2^26
        int rate = int'(real'(caps[k]) * 1.0e6 / 8.0 / 360.0e6 * 67108864.0);
        reg_write(SHP_XCAP + 16 * PORT, rate);
        repeat (SETTLE) @(posedge clk);

        // Express frame starts and wire bytes over one window
        first      = egress_starts.size();
        wire_start = wire_bytes[PORT];
        repeat (WINDOW) @(posedge clk);
        express_frames = 0;
        for (int i = first; i < egress_starts.size(); i++) begin
          if (egress_starts[i].port == PORT && egress_starts[i].express) express_frames++;
        end
        cap_gbps     = real'(rate) / 67108864.0 * 360.0e6 * 8.0 / 1.0e9;
        express_gbps = real'(express_frames * (SYNC_BYTES + WIRE_GAP)) * 8.0 / window_ns;
        regular_gbps = real'(wire_bytes[PORT] - wire_start) * 8.0 / window_ns - express_gbps;
        $display("[%0d] express_cap: cap %.3f Gb/s, express %.3f Gb/s (%0d frames), scheduled %.3f Gb/s",
                 cycle, cap_gbps, express_gbps, express_frames, regular_gbps);
        if (express_gbps > cap_gbps * 1.02 || express_gbps < cap_gbps * 0.98) begin
          tb_error($sformatf("express_cap: express rate %.3f Gb/s, cap %.3f Gb/s", express_gbps, cap_gbps));
        end
        if (regular_gbps < 0.9 * (real'(PORT_MBPS) / 1000.0 - cap_gbps)) begin
          tb_error($sformatf("express_cap: scheduled traffic got %.3f Gb/s beside a %.3f Gb/s cap",
                             regular_gbps, cap_gbps));
        end
      end
      feeding = 0;
    end
  join

  ingress_mbps[FLOOD_PORT] = 0;
  ingress_mbps[DATA_PORT]  = 0;
  reg_write(SHP_XCAP + 16 * PORT, -1);
  drain_and_check();
  expect_drops(7);
endtask
