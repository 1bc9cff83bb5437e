// ============================================================================
// bqt_test_adm_race.svh
// Class, WRED, port enable and length limit races
// ============================================================================

import "DPI-C" function longint bqt_model_limit_race_frames(input int alternative);

localparam int AR_PORT        = 8;
localparam int AR_EXPRESS     = 10;
localparam int AR_PROFILE     = 2;
localparam int AR_WRED_QUEUE  = 512 * AR_PORT + 8 * 7 + 3;
localparam int AR_LOSSY_QUEUE = 512 * AR_PORT + 8 * 9 + 4;
localparam int AR_CLASS_PRIO  = 4;
localparam int AR_CLASS_PORT  = 6;
localparam int AR_CLASS_PAIR  = 2 * AR_CLASS_PORT + 1;
localparam int AR_LIMIT_PORT  = 9;
localparam int AR_SHARED      = 14336;

int     ar_wred_min[2]    = '{4, 20};
int     ar_wred_slope[3]  = '{0, 'h0200_0000, 'h1000_0000};
int     ar_wred_weight[3] = '{0, 2, 5};
int     ar_limits[2]      = '{1000, 1010};
bit     ar_feeding;
longint ar_split_mark;

// Split decisions since the previous phase, which must be some
task automatic ar_phase_done(input string name);
  longint split = bqt_model_stat(STAT_RACE_SPLIT, 0);
  $display("[%0d] adm_race %s: %0d decisions split between the raced values", cycle, name,
           split - ar_split_mark);
  if (split == ar_split_mark) begin
    tb_error($sformatf("adm_race %s: no decision inside a write's window depended on the written value", name));
  end
  ar_split_mark = split;
endtask

// Short frames, or a mix around the length limits
task automatic ar_feed(input int in_port, input int qid, input int prio, input bit mixed,
                       input bit colors);
  int short_sizes[3] = '{64, 65, 128};
  int long_sizes[5] = '{64, 576, 1032, 1518, 2047};
  while (ar_feeding) begin
    if (upstream[in_port].size() < 6) begin
      int size = mixed ? long_sizes[$urandom_range(4)] : short_sizes[$urandom_range(2)];
      send(frame_of_size(size), in_port, qid, prio, colors ? $urandom_range(3) : 0);
    end
    @(posedge clk);
  end
endtask

// WRED_MIN, WRED_SLOPE and WRED_WEIGHT of one profile, with frames of every
// color on a queue held between its minimum and maximum
task automatic ar_wred(input int writes);
  reg_write(ADM_QCFG + 4 * AR_WRED_QUEUE, 1 | (8 << 1) | (AR_PROFILE << 5) | (1 << 9));
  for (int k = 0; k < 3; k++) begin
    reg_write(ADM_WRED + 64 * AR_PROFILE + 16 * k + 0, ar_wred_min[0]);
    reg_write(ADM_WRED + 64 * AR_PROFILE + 16 * k + 4, 40 + 10 * k);
    reg_write(ADM_WRED + 64 * AR_PROFILE + 16 * k + 8, ar_wred_slope[1]);
  end
  reg_write(ADM_WRED + 64 * AR_PROFILE + 'h30, ar_wred_weight[1]);
  ar_feeding = 1;
  fork
    ar_feed(1, AR_WRED_QUEUE, 0, 0, 1);
    ar_feed(2, AR_WRED_QUEUE, 0, 0, 1);
  join_none
  repeat (3000) @(posedge clk);

  for (int n = 0; n < writes; n++) begin
    int pick  = $urandom_range(2);
    int color = $urandom_range(2);
    case (pick)
      0: race_write(ADM_WRED + 64 * AR_PROFILE + 16 * color + 0, ar_wred_min[$urandom_range(1)]);
      1: race_write(ADM_WRED + 64 * AR_PROFILE + 16 * color + 8, ar_wred_slope[$urandom_range(2)]);
      default: race_write(ADM_WRED + 64 * AR_PROFILE + 'h30, ar_wred_weight[$urandom_range(2)]);
    endcase
    repeat ($urandom_range(200)) @(posedge clk);
  end
  ar_feeding = 0;
  wait_drain();
  expect_drops(5);
  ar_phase_done("WRED fields");
  reg_write(ADM_QCFG + 4 * AR_WRED_QUEUE, 1 | (8 << 1));
endtask

// PORT_CTRL enable of a port while its express frames are decided. The MAC
// FIFO is empty before each enable, as software must ensure.
task automatic ar_port_enable(input int writes);
  bit enabled = 1;
  enable_port(AR_EXPRESS, 10000);
  ingress_mbps[3] = 12000;
  ar_feeding = 1;
  fork
    ar_feed(3, EXPRESS_BASE + AR_EXPRESS, 7, 0, 0);
  join_none
  repeat (1000) @(posedge clk);

  for (int n = 0; n < writes; n++) begin
    if (enabled) begin
      race_write(DEQ_PORT_CTRL + 4 * AR_EXPRESS, 32 << 8);
      port_enabled[AR_EXPRESS] = 0;
    end else begin
      while (mac_held[AR_EXPRESS] != 0 || egress_in_frame[AR_EXPRESS]) @(posedge clk);
      race_write(DEQ_PORT_CTRL + 4 * AR_EXPRESS, (32 << 8) | 1);
      port_enabled[AR_EXPRESS] = 1;
    end
    enabled = !enabled;
    repeat ($urandom_range(100, 600)) @(posedge clk);
  end
  if (!enabled) begin
    while (mac_held[AR_EXPRESS] != 0 || egress_in_frame[AR_EXPRESS]) @(posedge clk);
    race_write(DEQ_PORT_CTRL + 4 * AR_EXPRESS, (32 << 8) | 1);
    port_enabled[AR_EXPRESS] = 1;
  end
  ar_feeding = 0;
  wait_drain();
  expect_drops(9);
  ar_phase_done("port enable");
endtask

// LOSSLESS enables a class while frames of its priority are decided. The
// shared pool is too small for any frame, so lossy frames are dropped with
// reason 3 and lossless ones go to the headroom pool. The class is disabled
// again only once its frames have left.
task automatic ar_lossless(input int rounds);
  reg_write(ADM_SHARED_LIM, 100);
  reg_write(ADM_PAIR + 16 * AR_CLASS_PAIR + 8, 400);
  for (int n = 0; n < rounds; n++) begin
    ar_feeding = 1;
    fork
      ar_feed(AR_CLASS_PORT, AR_LOSSY_QUEUE, AR_CLASS_PRIO, 0, 0);
    join_none
    repeat ($urandom_range(100, 500)) @(posedge clk);
    race_write(ADM_LOSSLESS, 'h80 | (AR_CLASS_PRIO << 4));
    repeat ($urandom_range(50, 300)) @(posedge clk);
    ar_feeding = 0;
    wait_drain();
    reg_write(ADM_LOSSLESS, 0);
  end
  reg_write(ADM_SHARED_LIM, AR_SHARED);
  expect_drops(3);
  ar_phase_done("lossless classes");
endtask

// PORT_MAX_LEN between two limits of 16 cells while long frames arrive
task automatic ar_length_limit(input int writes);
  int current = 0;
  reg_write(ADM_PORT_MAX + 4 * AR_LIMIT_PORT, ar_limits[0]);
  ingress_mbps[AR_LIMIT_PORT] = 20000;
  ar_feeding = 1;
  fork
    ar_feed(AR_LIMIT_PORT, AR_LOSSY_QUEUE, 0, 1, 0);
  join_none
  repeat (1000) @(posedge clk);
  for (int n = 0; n < writes; n++) begin
    current = 1 - current;
    race_write(ADM_PORT_MAX + 4 * AR_LIMIT_PORT, ar_limits[current]);
    repeat ($urandom_range(0, 150)) @(posedge clk);
  end
  ar_feeding = 0;
  wait_drain();
  reg_write(ADM_PORT_MAX + 4 * AR_LIMIT_PORT, 9216);
  $display("[%0d] adm_race length limit: %0d cut frames with their SOP inside a write, %0d of them kept the old limit",
           cycle, bqt_model_limit_race_frames(0), bqt_model_limit_race_frames(1));
  if (bqt_model_limit_race_frames(0) == 0) begin
    tb_error("adm_race length limit: no cut frame had its SOP inside a write");
  end
endtask

task automatic test_adm_race();
  int writes = 150;
  void'($value$plusargs("AR_WRITES=%d", writes));
  ingress_idle_percent = 0;
  enable_port(AR_PORT, 25000);
  ar_split_mark = 0;

  ar_wred(writes);
  ar_port_enable(writes / 2);
  ar_lossless(writes / 10);
  ar_length_limit(writes);

  drain_and_check();
endtask
