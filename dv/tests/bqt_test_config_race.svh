// ============================================================================
// bqt_test_config_race.svh
// Admission configuration written under traffic
// ============================================================================

import "DPI-C" function void bqt_model_race_begin(input int addr, input int data, input longint cycle);
import "DPI-C" function void bqt_model_race_end(input int addr, input longint cycle);

localparam int STAT_RACE_DECISIONS = 21;
localparam int STAT_RACE_SPLIT     = 22;
localparam int STAT_RACE_OLD       = 23;
localparam int STAT_RACE_NEW       = 24;

localparam int RACE_PORT     = 0;
localparam int RACE_QUEUES   = 5;
localparam int RACE_BACKLOG  = 16;
localparam int RACE_LIMIT    = 14336;
localparam int RACE_TIGHT    = 400;
localparam int RACE_LOSSLESS = 4;
localparam int RACE_PRIO     = 3;
localparam int RACE_IN_PORT  = 5;
localparam int RACE_PAIR     = 2 * RACE_IN_PORT;
localparam int RACE_WRED     = 3;
localparam int RACE_PROFILE  = 1;

// The fourth queue applies WRED profile 1 and the last queue carries
// lossless frames of one pair
int race_queue[RACE_QUEUES] = '{2, 10, 18, 26, 34};
int race_wred_max[2]        = '{30, 'h7FFF};
int race_xoff[3]            = '{30, 40, 60};
int race_headroom[3]        = '{40, 60, 90};
int race_qcfg[RACE_QUEUES];
bit race_feeding;
int race_writes;

function automatic int race_wred_bits();
  return (RACE_PROFILE << 5) | (1 << 9);
endfunction

// The model learns of the write when psel rises, because the core cannot
// see it earlier, and of its end when pready is sampled, by which time the
// core has applied it
task automatic race_write(input int addr, input int data);
  int rdata;
  bit error;
  bit timed_out;
  while (apb_busy || !presetn) @(posedge pclk);
  fork
    begin
      @(posedge psel);
      bqt_model_race_begin(addr, data, cycle);
    end
  join_none
  apb_access(1'b1, addr, data, rdata, error, timed_out);
  bqt_model_race_end(addr, cycle);
  race_writes++;
  if (timed_out || error) tb_error($sformatf("racing write to %05h: pslverr %0d", addr, error));
endtask

// Short frames to the raced queues, far above the port's rate, so that
// every queue sits at its threshold
task automatic race_feed();
  int sizes[3] = '{64, 64, 128};
  while (race_feeding) begin
    while (upstream_frames() < RACE_BACKLOG) begin
      int i = $urandom_range(RACE_QUEUES - 1);
      if (i == RACE_LOSSLESS) begin
        send(frame_of_size(sizes[$urandom_range(2)]), RACE_IN_PORT, race_queue[i], RACE_PRIO, 0);
      end else begin
        send(frame_of_size(sizes[$urandom_range(2)]), $urandom_range(PORTS - 1), race_queue[i], 0, 0);
      end
    end
    @(posedge clk);
  end
endtask

task automatic test_config_race();
  int writes = 400;
  int shared = RACE_LIMIT;

  void'($value$plusargs("RACE_WRITES=%d", writes));
  ingress_idle_percent = 0;
  enable_port(RACE_PORT, 10000);
  for (int i = 0; i < RACE_QUEUES; i++) begin
    race_qcfg[i] = 1 | (2 << 1) | (i == RACE_WRED ? race_wred_bits() : 0);
    reg_write(ADM_QCFG + 4 * race_queue[i], race_qcfg[i]);
  end

  // Green frames of the WRED queue pass below its maximum and drop at it
  reg_write(ADM_WRED + 64 * RACE_PROFILE + 'h30, 0);
  reg_write(ADM_WRED + 64 * RACE_PROFILE + 'h00, 10);
  reg_write(ADM_WRED + 64 * RACE_PROFILE + 'h04, race_wred_max[1]);
  reg_write(ADM_WRED + 64 * RACE_PROFILE + 'h08, 0);
  reg_write(ADM_LOSSLESS, 'h8 | RACE_PRIO);
  reg_write(ADM_PAIR + 16 * RACE_PAIR + 0, race_xoff[1]);
  reg_write(ADM_PAIR + 16 * RACE_PAIR + 4, 10);
  reg_write(ADM_PAIR + 16 * RACE_PAIR + 8, race_headroom[1]);

  race_feeding = 1;
  fork
    race_feed();
  join_none
  repeat (5000) @(posedge clk);

  // Enables, alpha codes, a WRED maximum, the pair's thresholds and the
  // shared pool size, each written while frames of the raced queues are
  // being decided
  for (int n = 0; n < writes; n++) begin
    int pick = $urandom_range(99);
    if (pick < 55) begin
      int i = $urandom_range(RACE_QUEUES - 1);
      race_qcfg[i] = ($urandom_range(9) != 0) | ($urandom_range(3) << 1) |
                     (i == RACE_WRED ? race_wred_bits() : 0);
      race_write(ADM_QCFG + 4 * race_queue[i], race_qcfg[i]);
    end else if (pick < 60) begin
      race_write(ADM_WRED + 64 * RACE_PROFILE + 'h04, race_wred_max[$urandom_range(1)]);
    end else if (pick < 65) begin
      race_write(ADM_PAIR + 16 * RACE_PAIR + 0, race_xoff[$urandom_range(2)]);
    end else if (pick < 75) begin
      race_write(ADM_PAIR + 16 * RACE_PAIR + 8, race_headroom[$urandom_range(2)]);
    end else begin
      shared = shared == RACE_LIMIT ? RACE_TIGHT : RACE_LIMIT;
      race_write(ADM_SHARED_LIM, shared);
    end
    if ($urandom_range(3) != 0) repeat ($urandom_range(300)) @(posedge clk);
  end

  race_feeding = 0;
  wait_ingress_empty();
  repeat (64) @(posedge clk);
  $display("[%0d] config_race: %0d writes, %0d decisions, %0d inside a write's window, %0d of them with outcomes that differ between the values, %0d matched only the old value and %0d only the new",
           cycle, race_writes, bqt_model_stat(STAT_DECISIONS, 0), bqt_model_stat(STAT_RACE_DECISIONS, 0),
           bqt_model_stat(STAT_RACE_SPLIT, 0), bqt_model_stat(STAT_RACE_OLD, 0),
           bqt_model_stat(STAT_RACE_NEW, 0));
  if (bqt_model_stat(STAT_RACE_SPLIT, 0) == 0) begin
    tb_error("config_race: no decision inside a write's window depended on the written value");
  end
  if (bqt_model_stat(STAT_RACE_OLD, 0) == 0 || bqt_model_stat(STAT_RACE_NEW, 0) == 0) begin
    tb_error("config_race: the windows were not seen to hold decisions of both values");
  end
  expect_drops(2);
  expect_drops(3);
  expect_drops(4);
  expect_drops(5);
  expect_drops(6);

  reg_write(ADM_SHARED_LIM, RACE_LIMIT);
  reg_write(ADM_WRED + 64 * RACE_PROFILE + 'h04, 'h7FFF);
  for (int i = 0; i < RACE_QUEUES; i++) reg_write(ADM_QCFG + 4 * race_queue[i], 1 | (8 << 1));
  drain_and_check();
endtask
