// ============================================================================
// bqt_cls_test_entry_fields.svh
// Fields naming a table entry, cut to the table
// ============================================================================

// A field that names one of a table's entries keeps log2(entries) bits
function automatic int unsigned entry_field(input int unsigned value, input int entries);
  return value & (entries - 1);
endfunction

task automatic test_entry_fields();
  int unsigned    port_word    = 'hAE50_7AAB;
  int unsigned    record_word  = 'h16E2_6176;
  int unsigned    flow_word    = 'hB95F_1E72;
  int             last_queue   = CLASSES * CFG.services - 1;
  int             service;
  int             map;
  bqt_cls_frame   f;
  bqt_cls_frame   sent[$];
  bit             stuck;
  bit [KEY_W-1:0] key;

  // Read back, with the upper bits of each entry field reserved
  reg_write(reg_port_ctrl(3), port_word);
  expect_register("PORT_CTRL[3] written AE507AAB", reg_port_ctrl(3),
                  (port_word & 'h7F) | (entry_field(port_word >> 16 & 'h3FF, CFG.services) << 16));
  reg_write(reg_service(11), record_word);
  expect_register("SERVICE[11] written 16E26176", reg_service(11),
                  (record_word & ~'h78) | (entry_field(record_word >> 3 & 'hF, CFG.cos_maps) << 3));
  reg_write(reg_flow_service(47), flow_word);
  reg_write(reg_flow_key(47), 1);
  expect_register("FLOW_SERVICE[47] staged B95F1E72", reg_flow_service(47),
                  entry_field(flow_word & 'h3FF, CFG.services));
  expect_register("FLOW_KEY[47] written 1", reg_flow_key(47), 1);
  reg_write(reg_spolicer(10), 'hFFFF_FFFD);
  expect_register("SPOLICER[10] written FFFFFFFD", reg_spolicer(10), entry_field('hFD, CFG.profiles));
  reg_write(reg_cpolicer(last_queue), 'h1234_567B);
  expect_register($sformatf("CPOLICER[%0d] written 1234567B", last_queue), reg_cpolicer(last_queue),
                  entry_field('h7B, CFG.profiles));

  // A miss on a port whose default service is 367
  service = entry_field(367, CFG.services);
  set_service(service, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 4);
  set_port(2, KEY_PORT, 1'b0, 1'b0, 3, 367);
  f = sized_frame("ipv4_udp_t0", 200);
  send(f, 2);
  step_wait("miss on port 2 with default service 367", stuck);
  expect_outcome("miss on port 2 with default service 367", f, CLS_KEPT, CLASSES * service + 4, 3, 0);
  if (stuck) step_recover();

  // A flow entry whose staged service was 3F9, and a miss beside it into
  // the disabled service 0
  service = entry_field('h3F9, CFG.services);
  key     = flow_key(KEY_OUTER, 1, 77, 0);
  set_service(service, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 2);
  set_port(1, KEY_OUTER, 1'b0, 1'b0, 0, 0);
  reg_write(reg_flow_service(WAYS * flow_set(CFG, key) + 1), 'h3F9);
  reg_write(reg_flow_key(WAYS * flow_set(CFG, key) + 1), (1 << 31) | int'(key));
  sent.delete();
  sent.push_back(keyed_frame(77, 0, 1));
  sent.push_back(keyed_frame(78, 0, 1));
  foreach (sent[i]) send(sent[i], 1);
  step_wait("outer VID 77 and 78 on port 1", stuck);
  expect_outcome("outer VID 77 through the entry", sent[0], CLS_KEPT, CLASSES * service + 2, sent[0].data[14] >> 5, 0);
  expect_outcome("outer VID 78 into service 0", sent[1], CLS_DROP_SERVICE, 0, 0, 0);
  if (stuck) step_recover();

  // CoS map 14 of a service trusting PCP, entry 10 told apart in every map
  map = entry_field(14, CFG.cos_maps);
  set_service(12, 1'b1, TRUST_PCP, 14, 1'b0, 1'b0, 0);
  for (int m = 0; m < CFG.cos_maps; m++) set_cos(m, 2 * 5, m == map ? 6 : 1, 0);
  set_port(0, KEY_PORT, 1'b0, 1'b0, 0, 12);
  f = sized_frame("ipv4_udp_t1", 128);
  f.data[14] = {3'd5, 1'b0, f.data[14][3:0]};
  send(f, 0);
  step_wait("PCP 5 on a service of CoS map 14", stuck);
  expect_outcome("PCP 5 on a service of CoS map 14", f, CLS_KEPT, CLASSES * 12 + 6, 5, 0);
  if (stuck) step_recover();

  // Its class policer written F9 names profile F9 cut to the table, which
  // turns every frame red, and the service drops red frames
  set_profile(entry_field('hF9, CFG.profiles), 0, 0, 0, 0);
  set_service(12, 1'b1, TRUST_PCP, 14, 1'b0, 1'b1, 0);
  set_cpolicer(CLASSES * 12 + 6, 'hF9);
  f = sized_frame("ipv4_udp_t1", 128);
  f.data[14] = {3'd5, 1'b0, f.data[14][3:0]};
  send(f, 0);
  step_wait("PCP 5 on class policer F9", stuck);
  expect_outcome("PCP 5 on class policer F9", f, CLS_DROP_RED, 0, 0, 0);
  if (stuck) step_recover();
  check_counters();
endtask
