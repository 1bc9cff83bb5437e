// ============================================================================
// bqt_cls_test_police.svh
// Policers at several rates, colors exact against the model
// ============================================================================

// Class 3 everywhere, and the initial color from the entry index
task automatic police_cos_map(input int map);
  for (int i = 0; i < COS_ENTRIES; i++) set_cos(map, i, 3, i % 4);
endtask

task automatic police_levels(input int service, input int class_id);
  int data;
  reg_check(reg_cpolicer(CLASSES * service + class_id));
  reg_check(reg_addr(CLS_WIN_POLICE, 16'h2000));
  reg_check(reg_addr(CLS_WIN_POLICE, 16'h2004));
  reg_check(reg_spolicer(service));
  reg_check(reg_addr(CLS_WIN_POLICE, 16'h2000));
  reg_check(reg_addr(CLS_WIN_POLICE, 16'h2004));
endtask

task automatic test_police();
  // Port, service, trust, aware, red_drop, class profile, service profile
  int plan[8][7] = '{
      '{0, 100, TRUST_DEFAULT, 0, 0, 1, 2},
      '{1, 101, TRUST_PCP,     1, 0, 2, 1},
      '{2, 102, TRUST_PCP,     0, 1, 3, 5},
      '{3, 103, TRUST_DSCP,    1, 1, 4, 0},
      '{4, 104, TRUST_DSCP,    0, 0, 0, 3},
      '{5, 105, TRUST_PCP,     1, 0, 0, 0},
      '{6, 106, TRUST_DEFAULT, 0, 0, 6, 7},
      '{7, 107, TRUST_MPLS,    1, 1, 7, 7}
  };
  longint span = 30_000;

  void'($value$plusargs("POLICE_CYCLES=%d", span));

  // Profile 0 holds rates that must never act
  set_profile_mbps(0, 1000.0, 2000.0, 3000, 6000);
  set_profile_mbps(1, 1000.0, 2000.0, 3000, 6000);
  set_profile_mbps(2, 10000.0, 20000.0, 20000, 40000);
  set_profile_mbps(3, 50000.0, 80000.0, 100000, 200000, 20);
  set_profile_mbps(4, 0.064, 100.0, 64, 1600);
  set_profile_mbps(5, 5000.0, 5000.0, 9216, 9216, -4);
  set_profile(6, 0, 0, 0, 0);
  set_profile_mbps(7, 100000.0, 100000.0, 1048576, 1048576, -128);
  police_cos_map(1);

  foreach (plan[i]) begin
    int port    = plan[i][0];
    int service = plan[i][1];
    set_service(service, 1'b1, plan[i][2], 1, plan[i][3], plan[i][4], 3);
    set_port(port, KEY_PORT, 1'b0, 1'b0, 0, service);
    set_cpolicer(CLASSES * service + 3, plan[i][5]);
    set_spolicer(service, plan[i][6]);
  end

  // Line rate, then bursts after idle time, then a low rate
  measure_start();
  offer_random("pcp_dei", 0, 8, 100000, span);
  repeat (20_000) @(posedge clk);
  for (int port = 0; port < 8; port++) begin
    for (int n = 0; n < 24; n++) send(sized_frame("pcp_dei", mixed_length()), port);
  end
  wait_ingress_empty();
  offer_random("mpls", 6, 2, 0, span / 4);
  offer_random("pcp_dei", 0, 8, 5000, span);
  wait_drain();

  foreach (plan[i]) police_levels(plan[i][1], 3);
  check_counters();

  // The stimulus must have given every color and red drops
  for (int color = 0; color < 3; color++) begin
    if (kept_by_color[color] == 0) tb_error($sformatf("no frame was kept with color %0d", color));
  end
  if (reason_count[CLS_DROP_RED] == 0) tb_error("no frame was dropped red");
endtask
