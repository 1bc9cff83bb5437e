// ============================================================================
// bqt_cls_test_errors.svh
// Every drop reason, its precedence and its counters
// ============================================================================

// A frame of the given length with a fault: 0 none, 1 MAC error, 2 to 4 the
// tkeep faults
function automatic bqt_cls_frame faulty_frame(input int length, input int fault);
  bqt_cls_frame f = sized_frame("ipv4_udp", length);
  if (fault == 1) f.mac_error = 1;
  if (fault >= 2) f.set_keep_fault(fault - 1);
  return f;
endfunction

task automatic test_errors();
  int lengths[19] = '{1, 5, 13, 14, 15, 63, 64, 65, 128, 1518, 9215, 9216, 9217, 9280, 9281, 10000, 16383,
                      16384, 20000};
  int rounds = 2;

  void'($value$plusargs("ERROR_ROUNDS=%d", rounds));

  // Ports 0 to 3 keep, 4 misses with drop, 5 has a disabled service and 6
  // a service whose zero-rate policer turns every frame red
  set_profile(1, 0, 0, 0, 0);
  set_service(10, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 1);
  set_service(11, 1'b0, TRUST_DEFAULT, 0, 1'b0, 1'b0, 2);
  set_service(12, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b1, 4);
  set_spolicer(12, 1);
  for (int p = 0; p < 4; p++) set_port(p, KEY_PORT, 1'b0, 1'b0, 0, 10);
  set_port(4, KEY_OUTER, 1'b1, 1'b0, 0, 10);
  set_port(5, KEY_PORT, 1'b0, 1'b0, 0, 11);
  set_port(6, KEY_PORT, 1'b0, 1'b0, 0, 12);

  // Every length with every fault on every kind of port, shuffled, with
  // gaps and egress backpressure
  measure_start();
  tready_low_percent = 30;
  idle_percent       = 10;
  for (int round = 0; round < rounds; round++) begin
    bqt_cls_frame batch[$];
    foreach (lengths[i]) begin
      for (int fault = 0; fault < 5; fault++) begin
        for (int port = 0; port < 7; port += 1 + round) begin
          bqt_cls_frame f = faulty_frame(lengths[i], fault);
          f.gap_before = $urandom_range(3) == 0 ? $urandom_range(30) : 0;
          f.port       = port;
          batch.push_back(f);
        end
      end
    end
    batch.shuffle();
    foreach (batch[i]) begin
      send(batch[i], batch[i].port);
      wait_upstream_below(16);
    end
  end
  tready_low_percent = 0;
  idle_percent       = 0;
  wait_drain();

  for (int r = 0; r < 8; r++) begin
    if (reason_count[r] == 0) tb_error($sformatf("no frame decided with reason %0d", r));
  end
  check_counters();

  // No record or beat may have leaked, and the cleared counters count again
  check_capacity(0);
  for (int k = 0; k < PORT_WORDS; k++) reg_write(reg_port_count(0, k), 0);
  for (int k = 0; k < 3; k++) reg_write(reg_svc_count(10, 4 * k), 0);
  reg_write(reg_svc_count(10, 'h10), 0);
  reg_write(reg_svc_count(10, 'h14), 0);
  send(faulty_frame(100, 1), 0);
  send(faulty_frame(100, 0), 0);
  drain_and_check();

  // A maximum frame of whole beats followed by a beat with tkeep all zero
  // has the maximum length and breaks the tkeep rule, so it is a KEEP drop
  null_last_frame(0);
endtask

task automatic null_last_frame(input int port);
  bqt_cls_frame f = faulty_frame(CFG.max_frame_bytes, 1 + KEEP_EMPTY_LAST);
  int           earlier[PORT_WORDS];
  int           later[PORT_WORDS];
  int           keep_drops;
  int           long_drops;
  wait_drain();
  for (int k = 0; k < PORT_WORDS; k++) reg_peek(reg_port_count(port, k), earlier[k]);
  send(f, port);
  send(faulty_frame(64, 0), port);
  drain_and_check();
  for (int k = 0; k < PORT_WORDS; k++) reg_peek(reg_port_count(port, k), later[k]);
  keep_drops = later[1+CLS_DROP_KEEP] - earlier[1+CLS_DROP_KEEP];
  long_drops = later[1+CLS_DROP_LONG] - earlier[1+CLS_DROP_LONG];
  if (f.beats() != CFG.max_frame_bytes / 64 + 1 || f.reason != CLS_DROP_KEEP) begin
    tb_error($sformatf("null last beat frame of %0d beats: model reason %0d", f.beats(), f.reason));
  end
  if (keep_drops != 1 || long_drops != 0) begin
    tb_error($sformatf("null last beat frame counted KEEP %0d and LONG %0d times", keep_drops, long_drops));
  end
endtask
