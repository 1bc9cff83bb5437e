// ============================================================================
// bqt_test_overhead_race.svh
// OVERHEAD written while its port is charged
// ============================================================================

localparam int OH_PORT     = 2;
localparam int OH_SERVICE  = 64 * OH_PORT + 5;
localparam int OH_NODE     = 272 + OH_SERVICE;
localparam int OH_BURST    = 900_000;
localparam int OH_ROUNDS   = 60;
localparam int OH_FRAMES   = 10;

int oh_values[5] = '{0, 20, 24, 96, 255};

// The cycle in which psel rises and the cycle in which the access completes
task automatic oh_timed_write(input int addr, input int data, output longint start,
                              output longint finish);
  longint rise = -1;
  while (apb_busy || !presetn) @(posedge pclk);
  fork
    begin
      @(posedge psel);
      rise = cycle;
    end
  join_none
  reg_write(addr, data);
  start  = rise;
  finish = cycle;
endtask

// Fill a bucket to a large burst at full rate, then leave it a rate of one
// unit so that only charges move it for the rest of the test
task automatic oh_prepare_buckets();
  reg_write(SHP_NODE + 16 * OH_NODE + 'hC, OH_BURST);
  reg_write(SHP_XCAP + 16 * OH_PORT + 4, OH_BURST);
  reg_write(SHP_NODE + 16 * OH_NODE + 8, 32'hFFFF_FFFF);
  reg_write(SHP_XCAP + 16 * OH_PORT + 0, 32'hFFFF_FFFF);
  repeat (20_000) @(posedge clk);
  reg_write(SHP_NODE + 16 * OH_NODE + 8, 1);
  reg_write(SHP_XCAP + 16 * OH_PORT + 0, 1);
  repeat (200) @(posedge clk);
endtask

task automatic test_overhead_race();
  int     overhead = 20;
  int     rounds   = OH_ROUNDS;
  longint total_ambiguous = 0;
  longint total_old       = 0;
  longint total_new       = 0;
  longint split_rounds    = 0;
  int     logged          = 0;
  longint start_of_tag[int];
  int     level_before[2];
  int     level_after[2];
  int     data;

  void'($value$plusargs("OH_ROUNDS=%d", rounds));
  enable_port(OH_PORT, 25000);
  egress_logging = 1;
  oh_prepare_buckets();

  reg_peek(SHP_LEVEL + 16 * OH_NODE + 4, level_before[0]);
  reg_peek(SHP_LEVEL + 'h6000 + 16 * OH_PORT, level_before[1]);
  if (level_before[0] != OH_BURST || level_before[1] != OH_BURST) begin
    tb_error($sformatf("overhead_race: buckets hold %0d and %0d before traffic, burst %0d",
                       level_before[0], level_before[1], OH_BURST));
  end

  for (int round = 0; round < rounds; round++) begin
    bqt_frame frames[$];
    int       next;
    longint   write_start;
    longint   write_end;
    longint   lengths[2]  = '{0, 0};
    longint   definite[2] = '{0, 0};
    int       ambiguous[2] = '{0, 0};
    int       old_value = overhead;

    do next = oh_values[$urandom_range(4)]; while (next == overhead);

    // Scheduled and express frames of one port, one at a time so that few
    // of them can be charged inside the access
    fork
      for (int n = 0; n < OH_FRAMES; n++) begin
        int       sizes[6] = '{64, 65, 128, 255, 576, 1518};
        bit       express  = $urandom_range(4) == 0;
        bqt_frame f        = frame_of_size(sizes[$urandom_range(express ? 3 : 5)]);
        send(f, $urandom_range(PORTS - 1), express ? EXPRESS_BASE + OH_PORT : 8 * OH_SERVICE + $urandom_range(7));
        frames.push_back(f);
        for (int waited = 0; !start_of_tag.exists(f.tag); waited++) begin
          if (waited == 20_000) begin
            tb_error($sformatf("overhead_race: frame %0d of queue %0d did not start within 20000 cycles", f.tag, f.qid));
            finish_test();
          end
          @(posedge clk);
          for (; logged < egress_starts.size(); logged++) begin
            if (egress_starts[logged].port == OH_PORT) start_of_tag[egress_starts[logged].tag] = egress_starts[logged].cycle;
          end
        end
        repeat ($urandom_range(0, 30)) @(posedge clk);
      end
      begin
        repeat ($urandom_range(0, 100 * OH_FRAMES)) @(posedge clk);
        oh_timed_write(SHP_OVERHEAD + 4 * OH_PORT, next, write_start, write_end);
        overhead = next;
      end
    join
    wait_drain();

    // A frame presented before the access started was charged before it, and
    // a frame whose SOP was accepted after the access was charged after it
    foreach (frames[i]) begin
      bqt_frame f = frames[i];
      int       k = f.qid >= EXPRESS_BASE;
      if (!start_of_tag.exists(f.tag)) begin
        tb_error($sformatf("overhead_race: frame %0d of queue %0d never started", f.tag, f.qid));
        continue;
      end
      lengths[k] += f.length;
      if (start_of_tag[f.tag] < write_start) begin
        definite[k] += old_value;
        total_old++;
      end else if (f.accept_cycle > write_end) begin
        definite[k] += next;
        total_new++;
      end else begin
        ambiguous[k]++;
        total_ambiguous++;
      end
    end

    reg_peek(SHP_LEVEL + 16 * OH_NODE + 4, level_after[0]);
    reg_peek(SHP_LEVEL + 'h6000 + 16 * OH_PORT, level_after[1]);
    for (int k = 0; k < 2; k++) begin
      longint charged = longint'(level_before[k]) - longint'(level_after[k]);
      longint rest    = charged - lengths[k] - definite[k] - longint'(ambiguous[k]) * old_value;
      longint step    = longint'(next) - longint'(old_value);
      longint count   = rest / step;
      if (rest % step != 0 || count < 0 || count > ambiguous[k]) begin
        tb_error($sformatf("overhead_race round %0d: %s bucket charged %0d bytes for %0d bytes of frames, OVERHEAD %0d to %0d written from cycle %0d to %0d, %0d frames in the window",
                           round, k ? "express cap" : "service PIR", charged, lengths[k], old_value,
                           next, write_start, write_end, ambiguous[k]));
      end else if (count != 0 && count != ambiguous[k]) begin
        split_rounds++;
      end
      level_before[k] = level_after[k];
    end
    if (level_after[0] < 100_000 || level_after[1] < 100_000) begin
      oh_prepare_buckets();
      reg_peek(SHP_LEVEL + 16 * OH_NODE + 4, level_before[0]);
      reg_peek(SHP_LEVEL + 'h6000 + 16 * OH_PORT, level_before[1]);
    end
  end

  $display("[%0d] overhead_race: %0d frames charged before the write, %0d after it, %0d inside its window, %0d rounds with both values inside",
           cycle, total_old, total_new, total_ambiguous, split_rounds);
  if (total_ambiguous == 0) tb_error("overhead_race: no frame was charged inside a write's window");
  drain_and_check();
endtask
