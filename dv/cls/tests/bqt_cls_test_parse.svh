// ============================================================================
// bqt_cls_test_parse.svh
// Every library frame through services trusting each field
// ============================================================================

// Maps 0 and 1 spread each field over class and color so that together they
// tell every value apart. Maps 2 and 3 are random.
task automatic parse_cos_maps();
  for (int i = 0; i < COS_ENTRIES; i++) begin
    int value = i < COS_DSCP_BASE ? i : i < COS_TC_BASE ? i - COS_DSCP_BASE : i - COS_TC_BASE;
    set_cos(0, i, value & 7, (value >> 3) % 3);
    set_cos(1, i, value >> 3, value % 3);
    set_cos(2, i, $urandom_range(7), $urandom_range(3));
    set_cos(3, i, $urandom_range(7), $urandom_range(3));
  end
endtask

task automatic test_parse();
  int ptp_masks[6] = '{'hFFFF, 'h5555, 'h3333, 'h0F0F, 'h00FF, 'h0000};
  int key_modes[3] = '{KEY_OUTER, KEY_OUTER_INNER, KEY_RESERVED};
  int prio_of[64];
  bit key_done[int];
  int set_fill[int];
  int next_flow_service = 64;
  int flow_kept;
  int passes = 1;

  void'($value$plusargs("PARSE_PASSES=%d", passes));
  parse_cos_maps();

  // Ports 0 to 11 take their default service, whose trust, map and PTP mask
  // differ by port. Ports 8 to 11 take the PFC priority from DSCP.
  for (int p = 0; p < PORTS; p++) begin
    int service = 16 + p;
    set_service(service, 1'b1, p % 4, (p / 4) % 4, p != 5, p == 6, p % 8, p, ptp_masks[p % 6]);
    set_port(p, p < 12 ? KEY_PORT : key_modes[(p - 12) % 3], p == 15, p >= 8 && p < 12, 7 - p % 8, service);
  end
  for (int p = 8; p < 12; p++) begin
    for (int d = 0; d < 64; d++) prio_of[d] = p == 8 ? d & 7 : p == 9 ? d >> 3 : (d * 5 + p) & 7;
    set_port_dscp(p, prio_of);
  end
  for (int s = 64; s < 96; s++) begin
    set_service(s, 1'b1, s % 4, (s / 4) % 4, 1'b1, 1'b0, s % 8, s % 16, s % 2 ? 'hFFFF : 'h0101);
  end

  // Ports 12 to 14 key on the VIDs. Every tag pair of the library gets a flow
  // entry where its set has room. Mode 3 keys are written with mode 2 bits.
  for (int i = 0; i < frame_library.size(); i++) begin
    bqt_cls_frame f = frame_library.make(i);
    int outer_vid;
    int inner_vid;
    frame_vids(f, outer_vid, inner_vid);
    for (int p = 12; p < 15; p++) begin
      int          mode = key_modes[p - 12] == KEY_RESERVED ? KEY_OUTER_INNER : key_modes[p - 12];
      bit [KEY_W-1:0] key = flow_key(mode, p, outer_vid, mode == KEY_OUTER ? 0 : inner_vid);
      int          set = flow_set(CFG, key);
      if (!set_fill.exists(set)) set_fill[set] = 0;
      if (key_done.exists(int'(key)) || set_fill[set] >= WAYS) continue;
      set_flow(WAYS * set + set_fill[set], 1'b1, key, next_flow_service);
      key_done[int'(key)] = 1;
      set_fill[set]++;
      next_flow_service = next_flow_service == 95 ? 64 : next_flow_service + 1;
    end
  end

  measure_start();
  for (int pass = 0; pass < passes; pass++) begin
    for (int i = 0; i < frame_library.size(); i++) begin
      for (int p = 0; p < PORTS; p++) begin
        bqt_cls_frame f = new_frame(i);
        f.gap_before = $urandom_range(3) == 0 ? $urandom_range(40) : 0;
        send(f, p);
      end
      wait_upstream_below(64);
    end
  end
  wait_drain();

  // The stimulus must have reached the flow entries and the express queues
  foreach (reason_count[r]) begin
    if (r != CLS_KEPT && r != CLS_DROP_RUNT && r != CLS_DROP_MISS && r != CLS_DROP_RED) continue;
    if (reason_count[r] == 0) tb_error($sformatf("no frame decided with reason %0d", r));
  end
  for (int s = 64; s < 96; s++) if (kept_by_service.exists(s)) flow_kept += kept_by_service[s];
  $display("[%0d] %0d frames kept through flow entries, %0d express", cycle, flow_kept,
           kept_by_service.exists(QID_EXPRESS / CLASSES) ? kept_by_service[QID_EXPRESS / CLASSES] : 0);
  if (flow_kept == 0) tb_error("no frame was kept through a flow entry");
  if (!kept_by_service.exists(QID_EXPRESS / CLASSES)) tb_error("no frame went express");
  check_counters();
endtask
