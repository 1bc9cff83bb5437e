// ============================================================================
// bqt_cls_test_lookup.svh
// Key modes, full sets, way order, misses and disabled services
// ============================================================================

// Writes the VIDs into a frame's tags, keeping PCP and DEI
function automatic void set_vids(input bqt_cls_frame f, input int outer_vid, input int inner_vid);
  f.data[14] = {f.data[14][7:4], 4'(outer_vid >> 8)};
  f.data[15] = 8'(outer_vid);
  if (f.length() >= 20 && is_tpid(f, 16)) begin
    f.data[18] = {f.data[18][7:4], 4'(inner_vid >> 8)};
    f.data[19] = 8'(inner_vid);
  end
endfunction

// A frame on the port whose key carries the VIDs: two tags, one, or none
function automatic bqt_cls_frame keyed_frame(input int outer_vid, input int inner_vid, input int tags = 2);
  bqt_cls_frame f;
  f = sized_frame(tags == 2 ? "ipv4_udp_t2" : tags == 1 ? "ipv4_udp_t1" : "ipv4_udp_t0",
                  64 + $urandom_range(400));
  if (tags != 0) set_vids(f, outer_vid, inner_vid);
  return f;
endfunction

// VID pairs that put five keys of one port into one set. The hash is linear,
// so the outer VID alone reaches only four keys of a set.
task automatic same_set_vids(input int mode, input int port, output int outer_vids[5],
                             output int inner_vids[5], output int set);
  int members[int][$];
  for (int inner = 77; inner < 81; inner++) begin
    for (int outer = 1; outer < 4096; outer++) begin
      int s = flow_set(CFG, flow_key(mode, port, outer, inner));
      members[s].push_back((inner << 12) | outer);
      if (members[s].size() == 5) begin
        foreach (outer_vids[i]) outer_vids[i] = members[s][i] & 'hFFF;
        foreach (inner_vids[i]) inner_vids[i] = members[s][i] >> 12;
        set = s;
        return;
      end
    end
  end
endtask

task automatic test_lookup();
  int vids[5];
  int inner_vids[5];
  int set;
  int rounds = 20;
  int wanted[$];
  bit [KEY_W-1:0] key;

  void'($value$plusargs("LOOKUP_ROUNDS=%d", rounds));
  for (int s = 510; s < 531; s++) set_service(s, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, s % 8);
  set_service(500, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 7);
  set_service(501, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 6);
  set_service(502, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 5);
  set_service(503, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 4);
  set_service(505, 1'b0, TRUST_DEFAULT, 0, 1'b0, 1'b0, 3);
  set_port(0, KEY_PORT, 1'b0, 1'b0, 0, 500);
  set_port(1, KEY_OUTER, 1'b0, 1'b0, 1, 501);
  set_port(2, KEY_OUTER_INNER, 1'b0, 1'b1, 2, 502);
  set_port(3, KEY_RESERVED, 1'b0, 1'b0, 3, 503);
  set_port(4, KEY_OUTER, 1'b1, 1'b0, 4, 500);
  set_port(5, KEY_OUTER_INNER, 1'b0, 1'b0, 5, 505);

  // Port 2: a set filled with four keys, and a fifth key of that set missing
  same_set_vids(KEY_OUTER_INNER, 2, vids, inner_vids, set);
  for (int way = 0; way < WAYS; way++) begin
    set_flow(WAYS * set + way, 1'b1, flow_key(KEY_OUTER_INNER, 2, vids[way], inner_vids[way]), 510 + way);
  end

  // Port 1: one key in ways 0 (invalid), 1 and 3, so way 1 wins
  key = flow_key(KEY_OUTER, 1, 300, 0);
  set_flow(WAYS * flow_set(CFG, key) + 0, 1'b0, key, 520);
  set_flow(WAYS * flow_set(CFG, key) + 1, 1'b1, key, 521);
  set_flow(WAYS * flow_set(CFG, key) + 3, 1'b1, key, 523);
  key = flow_key(KEY_OUTER, 1, 0, 0);
  set_flow(WAYS * flow_set(CFG, key) + 2, 1'b1, key, 522);

  // Port 3 in mode 3 keys as mode 2, and port 0 ignores its tags
  key = flow_key(KEY_OUTER_INNER, 3, 400, 401);
  set_flow(WAYS * flow_set(CFG, key), 1'b1, key, 525);
  key = flow_key(KEY_RESERVED, 3, 400, 401);
  set_flow(WAYS * flow_set(CFG, key) + 1, 1'b1, key, 526);
  key = flow_key(KEY_PORT, 0, 0, 0);
  set_flow(WAYS * flow_set(CFG, key) + 2, 1'b1, key, 527);

  // Port 4 drops its misses, port 5 misses into a disabled service
  key = flow_key(KEY_OUTER, 4, 500, 0);
  set_flow(WAYS * flow_set(CFG, key) + 3, 1'b1, key, 528);
  key = flow_key(KEY_OUTER_INNER, 5, 600, 601);
  set_flow(WAYS * flow_set(CFG, key), 1'b1, key, 529);

  measure_start();
  for (int round = 0; round < rounds; round++) begin
    for (int way = 0; way < 5; way++) send(keyed_frame(vids[way], inner_vids[way]), 2);
    send(keyed_frame(vids[0], 90), 2);
    send(keyed_frame(300, 1 + $urandom_range(4094)), 1);
    send(keyed_frame(300, 0, 1), 1);
    send(keyed_frame(0, 0, 0), 1);
    send(keyed_frame(301, 0), 1);
    send(keyed_frame(400, 401), 3);
    send(keyed_frame(400, 402), 3);
    send(keyed_frame($urandom_range(4095), $urandom_range(4095), $urandom_range(2)), 0);
    send(keyed_frame(500, $urandom_range(4095)), 4);
    send(keyed_frame(501, 0), 4);
    send(keyed_frame(600, 601), 5);
    send(keyed_frame(600, 602), 5);
    wait_upstream_below(8);
  end
  wait_drain();

  // Each entry must have been hit, or the keys were placed in the wrong sets
  wanted = '{510, 511, 512, 513, 521, 522, 525, 527, 528, 529, 501, 502, 503};
  foreach (wanted[i]) begin
    if (!kept_by_service.exists(wanted[i])) tb_error($sformatf("no frame kept on service %0d", wanted[i]));
  end
  if (reason_count[CLS_DROP_MISS] == 0 || reason_count[CLS_DROP_SERVICE] == 0) begin
    tb_error("no miss drop or no disabled-service drop");
  end
  for (int way = 0; way < WAYS; way++) begin
    reg_check(reg_flow_service(WAYS * set + way));
    reg_check(reg_flow_key(WAYS * set + way));
  end
  check_counters();
endtask
