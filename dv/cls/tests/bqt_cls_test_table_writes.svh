// ============================================================================
// bqt_cls_test_table_writes.svh
// Table, profile and policer writes under traffic
// ============================================================================

// Windows ahead of a write's start in which a frame's last beat may still
// meet it: the lookup's 13 cycles, and the decision for policing writes
localparam int LOOKUP_WINDOW = 16;
localparam int POLICE_WINDOW = 40;

// Frames that use every table that the test rewrites
task automatic table_traffic(input longint cycles);
  longint stop = cycle + cycles;
  ingress_mbps   = 30000;
  ingress_budget = 0;
  while (cycle < stop) begin
    int           port = $urandom_range(6);
    bqt_cls_frame f;
    if (port < 4) f = keyed_frame(10 + port, 0, 1);
    else f = sized_frame("ipv4_dscp", 64 + $urandom_range(200));
    send(f, port);
    wait_upstream_below(4);
  end
  wait_ingress_empty();
  ingress_mbps = 0;
endtask

task automatic test_table_writes();
  int     writes = 40;
  int     flow_service[4];
  int     flow_way[4];
  bit     class_green[8];
  bit     service_green[4];
  bit     profile_open;
  int     prio_of[64];
  bit     done;

  void'($value$plusargs("TABLE_WRITES=%d", writes));

  // Profile 1 turns every frame red, 2 passes everything, 3 is rewritten
  set_profile(1, 0, 0, 0, 0);
  set_profile_mbps(2, 100000.0, 100000.0, 1048576, 1048576);
  set_profile(3, 0, 0, 0, 0);
  for (int s = 600; s < 608; s++) set_service(s, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, s % 8);
  for (int s = 620; s < 624; s++) set_service(s, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 7 - s % 8);
  set_service(604, 1'b1, TRUST_DSCP, 3, 1'b0, 1'b0, 0);
  set_service(606, 1'b1, TRUST_DSCP, 3, 1'b0, 1'b0, 0);
  for (int i = 0; i < COS_ENTRIES; i++) set_cos(3, i, i % 8, 0);
  for (int port = 0; port < 4; port++) begin
    bit [KEY_W-1:0] key = flow_key(KEY_OUTER, port, 10 + port, 0);
    flow_service[port] = 600 + port;
    flow_way[port]     = 0;
    set_port(port, KEY_OUTER, 1'b0, 1'b0, port, 607);
    set_flow(WAYS * flow_set(CFG, key), 1'b1, key, flow_service[port]);
    set_spolicer(600 + port, 2);
    service_green[port] = 1;
  end
  set_spolicer(602, 3);
  set_port(4, KEY_PORT, 1'b0, 1'b0, 0, 604);
  for (int c = 0; c < CLASSES; c++) begin
    set_cpolicer(CLASSES * 604 + c, 2);
    class_green[c] = 1;
  end
  set_port(5, KEY_PORT, 1'b0, 1'b1, 0, 605);
  set_port(6, KEY_PORT, 1'b0, 1'b0, 0, 606);

  measure_start();
  fork
    begin
      table_traffic(longint'(writes) * 600 + 2000);
      done = 1;
    end
    begin
      repeat (1000) @(posedge clk);
      for (int n = 0; n < writes && !done; n++) begin
        int port = $urandom_range(3);
        bit [KEY_W-1:0] key = flow_key(KEY_OUTER, port, 10 + port, 0);
        int set = flow_set(CFG, key);
        case ($urandom_range(8))
          // Flow entry rewritten with another service
          0: begin
            flow_service[port] = flow_service[port] == 600 + port ? 620 + port : 600 + port;
            reg_write(reg_flow_service(WAYS * set + flow_way[port]), flow_service[port]);
            reg_write_raced(reg_flow_key(WAYS * set + flow_way[port]), (1 << 31) | int'(key), LOOKUP_WINDOW);
          end
          // Flow entry moved to the next way: new place first, then the old cleared
          1: begin
            int way = (flow_way[port] + 1) % WAYS;
            reg_write(reg_flow_service(WAYS * set + way), flow_service[port]);
            reg_write_raced(reg_flow_key(WAYS * set + way), (1 << 31) | int'(key), LOOKUP_WINDOW);
            reg_write_raced(reg_flow_key(WAYS * set + flow_way[port]), int'(key), LOOKUP_WINDOW);
            flow_way[port] = way;
          end
          // Service class or enable
          2: reg_write_raced(reg_service(flow_service[port]),
                             service_word($urandom_range(3) != 0, TRUST_DEFAULT, 0, 1'b0, 1'b0,
                                          $urandom_range(7)), LOOKUP_WINDOW);
          // Port default service
          3: reg_write_raced(reg_port_ctrl(4), port_ctrl_word(KEY_PORT, 1'b0, 1'b0, 0, 604 + $urandom_range(1)),
                             LOOKUP_WINDOW);
          // CoS entries of DSCP
          4: reg_write_raced(reg_cos(3, COS_DSCP_BASE + $urandom_range(63)), $urandom_range(31), LOOKUP_WINDOW);
          // DSCP to priority
          5: reg_write_raced(reg_port_dscp(5, $urandom_range(7)), $urandom, LOOKUP_WINDOW);
          // Class policer between the red and the open profile
          6: begin
            int c = $urandom_range(7);
            class_green[c] = !class_green[c];
            reg_write_raced(reg_cpolicer(CLASSES * 604 + c), class_green[c] ? 2 : 1, POLICE_WINDOW);
          end
          // Service policer likewise
          7: begin
            if (port == 2) port = 3;
            service_green[port] = !service_green[port];
            reg_write_raced(reg_spolicer(600 + port), service_green[port] ? 2 : 1, POLICE_WINDOW);
          end
          // Profile opened or closed under its policer
          default: begin
            profile_open = !profile_open;
            reg_write(reg_profile(3, 0), profile_open ? int'(rate_of_mbps(100000.0)) : 0);
            reg_write(reg_profile(3, 1), profile_open ? int'(rate_of_mbps(100000.0)) : 0);
            reg_write(reg_profile(3, 2), profile_open ? 1048576 : 0);
            reg_write_raced(reg_profile(3, 3), profile_open ? 1048576 : 0, POLICE_WINDOW);
          end
        endcase
        repeat (100 + $urandom_range(400)) @(posedge clk);
      end
    end
  join
  wait_drain();
  $display("[%0d] %0d raced writes, %0d frames in their windows, at most %0d outcomes open", cycle,
           raced_writes, raced_frames, branch_peak);
  if (raced_frames == 0) tb_error("no frame met a raced write");
  check_counters();
endtask
