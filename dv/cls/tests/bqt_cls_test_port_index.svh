// ============================================================================
// bqt_cls_test_port_index.svh
// Tuser ports beyond the port tables, by their low bits
// ============================================================================

// The port tables and counters take the low bits of the tuser port, and the
// key and egress tuser the whole port
function automatic int port_index(input int port);
  return port % PORTS;
endfunction

task automatic test_port_index();
  bqt_cls_frame   f;
  bqt_cls_frame   sent[$];
  bit             stuck;
  bit [KEY_W-1:0] key;
  int             wire_ports[4] = '{1, 5, 9, 13};

  // Port 9 misses into default service 5, class 3, priority 5
  reg_write(reg_port_ctrl(port_index(9)), 'h0005_0050);
  reg_write(reg_service(5), 'h0000_0601);
  f = sized_frame("ipv4_udp_t0", 100);
  send(f, 9);
  step_wait("untagged 100-byte frame of port 9", stuck);
  expect_outcome("untagged 100-byte frame of port 9", f, CLS_KEPT, 8 * 5 + 3, 5, 0);
  expect_register("RX_FRAMES of the port 9 frame", reg_port_count(port_index(9), 0), 1);
  expect_register("KEPT of the port 9 frame", reg_port_count(port_index(9), 1), 1);
  check_port_counters();
  if (stuck) step_recover();

  // One frame of every tuser port, each port index on a service of its own
  for (int p = 0; p < PORTS; p++) begin
    set_port(p, KEY_PORT, 1'b0, 1'b0, p % 8, 4 + p);
    set_service(4 + p, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, (p + 1) % 8);
    for (int k = 0; k < PORT_WORDS; k++) reg_write(reg_port_count(p, k), $urandom);
  end
  for (int port = 0; port < WIRE_PORTS; port++) begin
    sent.push_back(sized_frame("ipv4_udp_t0", 64 + $urandom_range(400)));
    send(sent[port], port);
  end
  step_wait("a frame of every tuser port", stuck);
  foreach (sent[port]) begin
    int index = port_index(port);
    expect_outcome($sformatf("frame of port %0d", port), sent[port], CLS_KEPT, 8 * (4 + index) + (index + 1) % 8,
                   index % 8, 0);
  end
  for (int p = 0; p < PORTS; p++) begin
    expect_register($sformatf("RX_FRAMES of port index %0d", p), reg_port_count(p, 0), WIRE_PORTS / PORTS);
    expect_register($sformatf("KEPT of port index %0d", p), reg_port_count(p, 1), WIRE_PORTS / PORTS);
  end
  check_port_counters();
  if (stuck) step_recover();

  // The key holds the whole port: an entry of port 9 is missed by the
  // ports that share its index. The priority is the tag's PCP.
  key = flow_key(KEY_OUTER, 9, 300, 0);
  foreach (wire_ports[i]) set_port(port_index(wire_ports[i]), KEY_OUTER, 1'b0, 1'b0, 0, 5);
  set_service(5, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 1);
  set_service(12, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 4);
  set_flow(WAYS * flow_set(CFG, key) + 2, 1'b1, key, 12);
  sent.delete();
  foreach (wire_ports[i]) begin
    sent.push_back(keyed_frame(300, 0, 1));
    send(sent[i], wire_ports[i]);
  end
  step_wait("outer VID 300 on ports 1, 5, 9 and 13", stuck);
  foreach (sent[i]) begin
    expect_outcome($sformatf("outer VID 300 on port %0d", wire_ports[i]), sent[i], CLS_KEPT,
                   wire_ports[i] == 9 ? 8 * 12 + 4 : 8 * 5 + 1, sent[i].data[14] >> 5, 0);
  end
  if (stuck) step_recover();

  // The DSCP priorities of the port index: word k gives DSCP 8k + i priority i
  sent.delete();
  for (int i = 0; i < 2; i++) begin
    int port = 10 + 4 * i;
    set_port(port_index(port), KEY_PORT, 1'b0, 1'b1, 6, 7);
    for (int k = 0; k < 8; k++) reg_write(reg_port_dscp(port_index(port), k), 'h7654_3210);
    set_service(7, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 2);
    for (int n = 0; n < 4; n++) begin
      sent.push_back(frame_like("ipv4_dscp"));
      send(sent[$], port);
    end
  end
  step_wait("IPv4 on ports 10 and 14 with DSCP priorities", stuck);
  foreach (sent[i]) begin
    expect_outcome($sformatf("IPv4 DSCP %0d on port %0d", sent[i].data[15] >> 2, sent[i].port), sent[i], CLS_KEPT,
                   8 * 7 + 2, (sent[i].data[15] >> 2) % 8, 0);
  end
  check_port_counters();
  if (stuck) step_recover();
endtask
