// ============================================================================
// bqt_cls_test_express.svh
// PTP event messages to the express queues among policed traffic
// ============================================================================

task automatic test_express();
  string ptp_kinds[5] = '{"ptp_eth", "ptp_udp4", "ptp_udp6", "ptp_eth_qinq", "ptp_udp4_other_port"};
  int    frames = 600;

  void'($value$plusargs("EXPRESS_FRAMES=%d", frames));

  // Service 200 drops every policed frame red and sends event messages
  // express. Service 201 sends every message type express, and 202 is
  // disabled. Port 3 drops misses, and its flow entries name 201.
  set_profile(1, 0, 0, 0, 0);
  set_profile_mbps(2, 20000.0, 40000.0, 20000, 40000);
  set_service(200, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b1, 2, 5, 'h000F);
  set_service(201, 1'b1, TRUST_PCP, 0, 1'b1, 1'b0, 6, 15, 'hFFFF);
  set_service(202, 1'b0, TRUST_DEFAULT, 0, 1'b0, 1'b0, 0, 9, 'hFFFF);
  for (int i = 0; i < 16; i++) set_cos(0, i, i & 7, i >> 3);
  set_spolicer(200, 1);
  set_spolicer(201, 2);
  for (int c = 0; c < CLASSES; c++) set_cpolicer(CLASSES * 201 + c, 2);
  set_port(0, KEY_PORT, 1'b0, 1'b0, 1, 200);
  set_port(1, KEY_PORT, 1'b0, 1'b1, 2, 200);
  set_port(2, KEY_PORT, 1'b0, 1'b0, 3, 201);
  set_port(3, KEY_OUTER, 1'b1, 1'b0, 4, 201);
  set_port(4, KEY_PORT, 1'b0, 1'b0, 5, 202);
  for (int i = 0; i < frame_library.size(); i++) begin
    bqt_cls_frame f = frame_library.make(i);
    int outer_vid;
    int inner_vid;
    bit [KEY_W-1:0] key;
    if (f.name.substr(0, 2) != "ptp") continue;
    frame_vids(f, outer_vid, inner_vid);
    key = flow_key(KEY_OUTER, 3, outer_vid, 0);
    if (outer_vid != 0 && i % 2 == 0) set_flow(WAYS * flow_set(CFG, key) + i % WAYS, 1'b1, key, 201);
  end

  // Event and general messages among large policed frames, with backpressure
  // in the second half
  measure_start();
  for (int n = 0; n < frames; n++) begin
    bqt_cls_frame f;
    if (n == frames / 2) tready_low_percent = 25;
    if ($urandom_range(2) == 0) begin
      f = sized_frame("ipv4_udp", $urandom_range(1) ? 1518 : 64 + $urandom_range(9152));
    end else begin
      f = frame_like(ptp_kinds[$urandom_range(4)]);
    end
    f.gap_before = $urandom_range(4) == 0 ? $urandom_range(20) : 0;
    send(f, $urandom_range(4));
    wait_upstream_below(8);
  end
  tready_low_percent = 0;
  wait_drain();

  if (express_kept < frames / 20) tb_error($sformatf("only %0d express frames", express_kept));
  if (reason_count[CLS_DROP_MISS] == 0 || reason_count[CLS_DROP_SERVICE] == 0 ||
      reason_count[CLS_DROP_RED] == 0) begin
    tb_error("the miss, service and red drops were not all reached");
  end
  check_counters();
endtask
