// ============================================================================
// bqt_cls_test_random.svh
// Random tables and traffic from every tuser port
// ============================================================================

// Tables from random words: flow entries for two VID pairs of every tuser
// port in the modes of its port index, and random services, maps and
// policers. Returns the VID pairs, outer VID in bits 23:12.
task automatic random_tables(ref int vids[][$]);
  int key_mode[];
  int special[3] = '{CFG.services - 2, CFG.services - 3, CFG.services - 4};

  // Profile 1 turns nearly every frame red
  key_mode = new[PORTS];
  for (int n = 0; n < CFG.profiles; n++) begin
    real cir = 100.0 * $urandom_range(1, 200);
    int  cbs = 64 + $urandom_range(20000);
    set_profile_mbps(n, cir, cir + 100.0 * $urandom_range(300), cbs, cbs + $urandom_range(20000),
                     int'($urandom_range(40)) - 8);
  end
  set_profile_mbps(1, 0.064, 0.128, 64, 128);
  for (int m = 0; m < CFG.cos_maps; m++) begin
    for (int i = 0; i < COS_ENTRIES; i++) reg_write(reg_cos(m, i), $urandom);
  end

  // Port index 0 misses into a disabled service, index 1 into one that
  // sends PTP express and drops red frames on profile 1, and index 2 into
  // one that keeps them. These three key on tags, so that untagged frames
  // miss. The last index drops its misses.
  for (int p = 0; p < PORTS; p++) begin
    int unsigned word = $urandom;
    word[2] = p == PORTS - 1 || (p > 2 && $urandom_range(3) == 0);
    if (p < 3) begin
      word[1:0] = 1 + $urandom_range(2);
      word      = (word & ~((CFG.services - 1) << 16)) | (special[p] << 16);
    end
    key_mode[p] = word[1:0];
    reg_write(reg_port_ctrl(p), word);
    for (int k = 0; k < 8; k++) reg_write(reg_port_dscp(p, k), $urandom);
  end
  for (int s = 0; s < CFG.services; s++) begin
    int unsigned word = $urandom;
    bit          red  = s == special[1] || s == special[2];
    word[0] = s != special[0] && (red || $urandom_range(3) != 0);
    word[8] = s == special[1] || (s != special[2] && $urandom_range(3) == 0);
    if (s == special[1]) word[31:16] = 'hFFFF;
    reg_write(reg_service(s), word);
    reg_write(reg_spolicer(s), red ? ($urandom & ~(CFG.profiles - 1)) | 1 : $urandom);
    services_used[s] = 1;
  end
  for (int q = 0; q < cfg_policers(CFG); q++) reg_write(reg_cpolicer(q), $urandom);

  vids = new[WIRE_PORTS];
  for (int port = 0; port < WIRE_PORTS; port++) begin
    for (int k = 0; k < 2; k++) begin
      int             mode  = key_mode[port % PORTS] == KEY_RESERVED ? KEY_OUTER_INNER : key_mode[port % PORTS];
      int             outer = 1 + $urandom_range(4094);
      int             inner = 1 + $urandom_range(4094);
      bit [KEY_W-1:0] key   = flow_key(mode, port, mode >= KEY_OUTER ? outer : 0, mode == KEY_OUTER_INNER ? inner : 0);
      int             entry = WAYS * flow_set(CFG, key) + $urandom_range(WAYS - 1);
      reg_write(reg_flow_service(entry), $urandom);
      reg_write(reg_flow_key(entry), int'($urandom_range(5) != 0) << 31 | int'($urandom_range(1)) << 30 | int'(key));
      vids[port].push_back(outer << 12 | inner);
    end
  end
endtask

// A frame of a tuser port: tagged with the VIDs of its own entries or of a
// port that shares its index, PTP, or any frame of the library, within the
// frame limit
function automatic bqt_cls_frame random_frame(input int port, ref int vids[][$]);
  bqt_cls_frame f;
  case ($urandom_range(9))
    0, 1, 2, 3: begin
      int other = $urandom_range(1) ? port : (port + PORTS * $urandom_range(WIRE_PORTS / PORTS - 1)) % WIRE_PORTS;
      int pair  = vids[other][$urandom_range(vids[other].size() - 1)];
      f = keyed_frame(pair >> 12, pair & 'hFFF, 1 + $urandom_range(1));
    end
    4, 5: f = frame_like("ptp_");
    default: f = new_frame($urandom_range(frame_library.size() - 1));
  endcase
  if (f.length() > CFG.max_frame_bytes || $urandom_range(9) == 0) f.resize(1 + $urandom_range(CFG.max_frame_bytes - 1));
  if ($urandom_range(49) == 0) f.mac_error = 1;
  return f;
endfunction

// Clear path for the capacity check: one enabled service without policers
// and no flow entry in the set of the port's key
task automatic capacity_setup(input int port);
  int             service = CFG.services - 1;
  bit [KEY_W-1:0] key     = flow_key(KEY_PORT, port, 0, 0);
  set_port(port % PORTS, KEY_PORT, 1'b0, 1'b0, 0, service);
  set_service(service, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 0);
  set_spolicer(service, 0);
  set_cpolicer(CLASSES * service, 0);
  for (int way = 0; way < WAYS; way++) reg_write(reg_flow_key(WAYS * flow_set(CFG, key) + way), 0);
endtask

task automatic test_random();
  // Percent of cycles with m_axis_tready low, ingress rate (0 for back to
  // back) and percent of idle ingress cycles
  int           phases[4][3] = '{'{0, 100000, 0}, '{40, 0, 10}, '{80, 100000, 0}, '{10, 0, 30}};
  int           frames       = 1600;
  int           vids[][$];
  bqt_cls_frame sent[$];
  int           kept_high;
  int           kept_low;

  void'($value$plusargs("RANDOM_FRAMES=%d", frames));
  random_tables(vids);

  measure_start();
  foreach (phases[i]) begin
    tready_low_percent = phases[i][0];
    ingress_mbps       = phases[i][1];
    ingress_budget     = 0;
    idle_percent       = phases[i][2];
    for (int n = 0; n < frames / 4; n++) begin
      int port = $urandom_range(WIRE_PORTS - 1);
      sent.push_back(random_frame(port, vids));
      send(sent[$], port);
      wait_upstream_below(8);
    end
    wait_ingress_empty();
  end
  tready_low_percent = 0;
  ingress_mbps       = 0;
  idle_percent       = 0;
  wait_drain();

  // Counters of every port index and service, and every policer's levels
  check_counters();
  for (int s = 0; s < CFG.services; s++) begin
    reg_check(reg_spolicer(s));
    reg_check(reg_addr(CLS_WIN_POLICE, CLS_LEVEL_C));
    reg_check(reg_addr(CLS_WIN_POLICE, CLS_LEVEL_P));
  end
  for (int q = 0; q < cfg_policers(CFG); q++) begin
    reg_check(reg_cpolicer(q));
    reg_check(reg_addr(CLS_WIN_POLICE, CLS_LEVEL_C));
    reg_check(reg_addr(CLS_WIN_POLICE, CLS_LEVEL_P));
  end

  // The stimulus must have kept frames of ports past the tables, sent
  // express, and reached the lookup drops and every color
  foreach (sent[i]) begin
    if (sent[i].reason != CLS_KEPT) continue;
    if (sent[i].port >= PORTS) kept_high++;
    else kept_low++;
  end
  $display("[%0d] kept %0d frames of ports 0 to %0d and %0d of the others, %0d express", cycle, kept_low,
           PORTS - 1, kept_high, express_kept);
  if (kept_low == 0 || (PORTS < WIRE_PORTS && kept_high == 0)) tb_error("no frame kept from one group of tuser ports");
  if (express_kept == 0) tb_error("no frame went express");
  foreach (reason_count[r]) begin
    if (r != CLS_KEPT && r != CLS_DROP_MISS && r != CLS_DROP_SERVICE && r != CLS_DROP_RED) continue;
    if (reason_count[r] == 0) tb_error($sformatf("no frame decided with reason %0d", r));
  end
  for (int color = 0; color < 3; color++) begin
    if (kept_by_color[color] == 0) tb_error($sformatf("no frame was kept with color %0d", color));
  end

  // No record or beat may have leaked
  capacity_setup(13);
  check_capacity(13);
  check_counters();
endtask
