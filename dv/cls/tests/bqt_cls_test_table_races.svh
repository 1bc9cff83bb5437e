// ============================================================================
// bqt_cls_test_table_races.svh
// Raced writes of the entries that frames use
// ============================================================================

// Ports 4 and 5 send copies of one library frame, so that every write below
// hits the CoS entry, DSCP word, class policer and profile that it uses
task automatic race_traffic(input int index, input longint cycles);
  longint stop = cycle + cycles;
  ingress_mbps   = 30000;
  ingress_budget = 0;
  while (cycle < stop) begin
    bqt_cls_frame f = new_frame(index);
    f.resize(64 + $urandom_range(200));
    send(f, 4 + $urandom_range(1));
    wait_upstream_below(4);
  end
  wait_ingress_empty();
  ingress_mbps = 0;
endtask

task automatic test_table_races();
  localparam int SERVICE = 700;
  localparam int MAP     = 5;
  int            writes  = 24;
  int            found[$];
  int            index;
  bqt_cls_frame  sample;
  int            dscp;
  int            class_id;
  int            prio;
  bit            class_open[CLASSES];
  bit            profile_open = 1;
  int            met[4];
  string         kinds[4] = '{"CoS entry", "DSCP word", "class policer", "profile"};
  bit            done;

  void'($value$plusargs("RACE_WRITES=%d", writes));
  frame_library.find("ipv4_dscp", found);
  index  = found[$urandom_range(found.size() - 1)];
  sample = new_frame(index);
  dscp   = sample.data[15] >> 2;

  // Profile 1 turns every frame red, 3 passes everything until it is closed
  set_profile(1, 0, 0, 0, 0);
  set_profile_mbps(2, 100000.0, 100000.0, 1048576, 1048576);
  set_profile_mbps(3, 100000.0, 100000.0, 1048576, 1048576);
  set_service(SERVICE, 1'b1, TRUST_DSCP, MAP, 1'b0, 1'b0, 0);
  for (int i = 0; i < COS_ENTRIES; i++) set_cos(MAP, i, i % 8, 0);
  set_spolicer(SERVICE, 2);
  for (int c = 0; c < CLASSES; c++) begin
    set_cpolicer(CLASSES * SERVICE + c, 3);
    class_open[c] = 1;
  end
  set_port(4, KEY_PORT, 1'b0, 1'b0, 0, SERVICE);
  set_port(5, KEY_PORT, 1'b0, 1'b1, 0, SERVICE);
  class_id = dscp % 8;
  prio     = 0;
  $display("[%0d] frames of DSCP %0d into class %0d of service %0d", cycle, dscp, class_id, SERVICE);

  measure_start();
  fork
    begin
      race_traffic(index, longint'(writes) * 700 + 2000);
      done = 1;
    end
    begin
      repeat (500) @(posedge clk);
      for (int n = 0; n < writes && !done; n++) begin
        int kind   = n % 4;
        int earlier = raced_frames;
        case (kind)
          0: begin
            class_id = (class_id + 1 + $urandom_range(6)) % 8;
            reg_write_raced(reg_cos(MAP, COS_DSCP_BASE + dscp), class_id, LOOKUP_WINDOW);
          end
          1: begin
            int word = $urandom;
            prio = (prio + 1 + $urandom_range(6)) % 8;
            word[4*(dscp%8)+:4] = prio;
            reg_write_raced(reg_port_dscp(5, dscp / 8), word, LOOKUP_WINDOW);
          end
          2: begin
            class_open[class_id] = !class_open[class_id];
            reg_write_raced(reg_cpolicer(CLASSES * SERVICE + class_id), class_open[class_id] ? 3 : 1,
                            POLICE_WINDOW);
          end
          default: begin
            profile_open = !profile_open;
            reg_write(reg_profile(3, 0), profile_open ? int'(rate_of_mbps(100000.0)) : 0);
            reg_write(reg_profile(3, 1), profile_open ? int'(rate_of_mbps(100000.0)) : 0);
            reg_write(reg_profile(3, 2), profile_open ? 1048576 : 0);
            reg_write_raced(reg_profile(3, 3), profile_open ? 1048576 : 0, POLICE_WINDOW);
          end
        endcase
        met[kind] += raced_frames - earlier;
        repeat (100 + $urandom_range(300)) @(posedge clk);
      end
    end
  join
  wait_drain();
  $display("[%0d] %0d raced writes, frames in their windows: CoS entry %0d, DSCP word %0d, class policer %0d, profile %0d",
           cycle, raced_writes, met[0], met[1], met[2], met[3]);
  foreach (met[kind]) begin
    if (met[kind] == 0) tb_error($sformatf("no frame met a raced write of the %s", kinds[kind]));
  end
  check_counters();
endtask
