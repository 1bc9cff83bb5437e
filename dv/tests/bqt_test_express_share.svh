// ============================================================================
// bqt_test_express_share.svh
// Express shares under port disables and limit writes
// ============================================================================

localparam int XS_TRIALS    = 6;
localparam int XS_PORT      = 2;
localparam int XS_LONG      = 2048;
localparam int XS_GAP       = 400;
// The decision falls within eight cycles of the SOP, and the model has
// taken it a few cycles later
localparam int XS_DECIDED   = 12;

int     xs_sent[PORTS];
int     xs_others[$] = '{0, 1, 3};
bit     xs_feeding;
bit     xs_log_on;
bit     xs_in_frame;
int     xs_ingress_tag;
longint xs_last_beat[int];

// Last ingress beat of each tagged frame
always @(posedge clk) begin
  if (rst_n && s_axis_tvalid && s_axis_tready) begin
    if (!xs_in_frame) xs_ingress_tag = int'(s_axis_tdata[8*TAG_BYTE+:32]);
    xs_in_frame = !s_axis_tlast;
    if (s_axis_tlast && xs_log_on) xs_last_beat[xs_ingress_tag] = cycle;
  end
end

function automatic bqt_frame xs_sync(input int length = 0);
  bqt_frame f;
  do f = new_frame(KIND_SYNC); while (length != 0 && f.length != length);
  return f;
endfunction

task automatic xs_send(input int port, input int length = 0);
  send(xs_sync(length), 15, EXPRESS_BASE + port, 7, 0);
  xs_sent[port]++;
endtask

// Paced sync frames to the other ports, each leaving before the next comes
task automatic xs_feed_others();
  while (xs_feeding) begin
    foreach (xs_others[i]) xs_send(xs_others[i]);
    repeat (XS_GAP) @(posedge clk);
  end
endtask

task automatic xs_expect_delivered(input string phase);
  wait_ingress_empty();
  repeat (2000) @(posedge clk);
  foreach (xs_others[i]) begin
    int     p    = xs_others[i];
    longint sent = bqt_model_stat(STAT_P_EXPRESS, p);
    if (sent != xs_sent[p]) begin
      tb_error($sformatf("express_share %s: port %0d sent %0d of %0d sync frames", phase, p, sent,
                         xs_sent[p]));
    end
  end
  $display("[%0d] express_share %s: sync frames of ports 0, 1 and 3 all delivered, drops for reasons 8 to 10: %0d %0d %0d",
           cycle, phase, bqt_model_stat(STAT_DROP_REASON, 8), bqt_model_stat(STAT_DROP_REASON, 9),
           bqt_model_stat(STAT_DROP_REASON, 10));
endtask

task automatic xs_expect_used(input string phase, input int cells);
  int data;
  reg_read(ADM_PORT_MAX + 'h40 + 4 * XS_PORT, data);
  if (data != cells) begin
    tb_error($sformatf("express_share %s: EXPRESS_PORT_USED[%0d] reads %0d, expected %0d", phase, XS_PORT,
                       data, cells));
  end

  // The other ports' frames come and go during the read
  reg_peek(ADM_EXPR_USED, data);
  if (data < cells) tb_error($sformatf("express_share %s: EXPRESS_USED reads %0d, below %0d", phase, data, cells));
endtask

task automatic xs_expect_reason(input string phase, input int reason, input longint earlier,
                                input int least, input int most);
  longint seen = bqt_model_stat(STAT_DROP_REASON, reason) - earlier;
  int     data;
  if (seen < least || seen > most) begin
    tb_error($sformatf("express_share %s: %0d drops for reason %0d, expected %0d to %0d", phase, seen, reason,
                       least, most));
  end
  reg_read(REG_DROP_COUNT + 8 * reason, data);
endtask

// ==========================================================================
// Port disabled between a decision and the last beat
// ==========================================================================

// The frame is decided while the port is enabled, and the disable lands
// while its beats still arrive. It must be stored, counted and kept until
// the port is enabled again. In the last trial the port has no credit and
// three sync frames wait ahead of it, and all four leave in order.
task automatic xs_disable_mid_frame();
  int       landed = 0;
  int       waiting;
  longint   done;
  longint   drops;
  int       sops;
  int       cells;
  bqt_frame f;

  for (int trial = 0; trial < XS_TRIALS; trial++) begin
    waiting = trial == XS_TRIALS - 1 ? 3 : 0;
    cells   = 0;
    if (waiting != 0) begin
      hold_express_port(XS_PORT);
      for (int n = 0; n < waiting; n++) begin
        bqt_frame sync = xs_sync(90);
        cells += sync.beats();
        send(sync, 15, EXPRESS_BASE + XS_PORT, 7, 0);
        xs_sent[XS_PORT]++;
      end
      wait_ingress_empty();
      repeat (200) @(posedge clk);
    end else begin
      enable_port(XS_PORT, 10000);
    end

    ingress_idle_percent = 70;
    f = frame_of_size(XS_LONG);
    cells += f.beats();
    send(f, 15, EXPRESS_BASE + XS_PORT, 7, 0);
    while (f.accept_cycle < 0) @(posedge clk);
    while (cycle < f.accept_cycle + XS_DECIDED + 4 * trial) @(posedge clk);
    disable_port(XS_PORT);
    done = cycle;
    sops = egress_sops[XS_PORT];
    wait_ingress_empty();
    ingress_idle_percent = 0;
    if (xs_last_beat.exists(f.tag) && done < xs_last_beat[f.tag]) landed++;
    else tb_error($sformatf("express_share trial %0d: the disable ended after the last beat", trial));

    repeat (1000) @(posedge clk);
    xs_expect_used($sformatf("disable trial %0d", trial), cells);
    drops = bqt_model_stat(STAT_DROP_REASON, 9);
    repeat (2) xs_send(XS_PORT);
    wait_ingress_empty();
    repeat (1000) @(posedge clk);
    xs_expect_reason($sformatf("disable trial %0d", trial), 9, drops, 2, 2);
    if (egress_sops[XS_PORT] != sops) begin
      tb_error($sformatf("express_share trial %0d: %0d frames started on disabled port %0d", trial,
                         egress_sops[XS_PORT] - sops, XS_PORT));
    end

    // The MAC FIFO is flushed before the enable
    mac_fifo[XS_PORT].delete();
    mac_held[XS_PORT]   = 0;
    mac_budget[XS_PORT] = 0;
    enable_port(XS_PORT, 10000);
    while ((egress_eops[XS_PORT] < sops + waiting + 1 || mac_held[XS_PORT] != 0) && cycle - done < 20000) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    xs_expect_used($sformatf("enable trial %0d", trial), 0);
  end
  $display("[%0d] express_share: %0d of %0d disables landed between a decision and its last beat", cycle,
           landed, XS_TRIALS);
endtask

// ==========================================================================
// Limit writes under express traffic
// ==========================================================================

// Port 2 holds its only credit, so its 2-cell frames stay and fill its share
task automatic xs_fill_held(input int frames);
  repeat (frames) xs_send(XS_PORT, 90);
  wait_ingress_empty();
  repeat (200) @(posedge clk);
endtask

// Writes a limit with frames of the held port arriving, and those of the
// other ports too when asked, and returns the held port's frames sent
// while the access was open
task automatic xs_write_racing(input int addr, input int value, input bit others, output int frames);
  int writing = 1;
  int first   = xs_sent[XS_PORT];
  fork
    begin
      bqt_model_express_race(1);
      reg_write(addr, value);
      bqt_model_express_race(0);
      writing = 0;
    end
    for (int n = 0; writing; n++) begin
      xs_send(XS_PORT, 90);
      if (others && n % 8 == 0) foreach (xs_others[i]) xs_send(xs_others[i]);
      repeat (6) @(posedge clk);
    end
  join
  frames = xs_sent[XS_PORT] - first;
  wait_ingress_empty();
  repeat (200) @(posedge clk);
endtask

// Frames of the held port raced the write, six more come after it and are
// all dropped, and the held frames stay
task automatic xs_after_write(input string phase, input longint drops, input int held, input int raced);
  int data;
  int admitted;
  reg_read(ADM_PORT_MAX + 'h40 + 4 * XS_PORT, data);
  admitted = (data - 2 * held) / 2;
  if (data < 2 * held || data > 2 * (held + raced) || data % 2 != 0) begin
    tb_error($sformatf("express_share %s: EXPRESS_PORT_USED[%0d] reads %0d, expected %0d to %0d", phase,
                       XS_PORT, data, 2 * held, 2 * (held + raced)));
    admitted = 0;
  end
  for (int n = 0; n < 6; n++) begin
    xs_send(XS_PORT, 90);
    foreach (xs_others[i]) xs_send(xs_others[i]);
    repeat (XS_GAP) @(posedge clk);
  end
  xs_expect_delivered(phase);
  xs_expect_reason(phase, 10, drops, 6 + raced - admitted, 6 + raced - admitted);
  xs_expect_used(phase, data);
  $display("[%0d] express_share %s: %0d frames of the held port raced the write, %0d admitted", cycle, phase,
           raced, admitted);
endtask

task automatic xs_limit_writes();
  int     held = 10;
  int     raced;
  longint drops;

  reg_write(ADM_EXPRESS_MAX, 128);
  hold_express_port(XS_PORT);
  xs_fill_held(held);
  xs_expect_used("held", 2 * held);

  // EXPRESS_LIMIT of 256 gives each port a share of 16 cells: the held port
  // at 20 cells stays above it, and the others, near zero, stay below
  drops = bqt_model_stat(STAT_DROP_REASON, 10);
  xs_write_racing(ADM_EXPRESS_LIM, 256, 1, raced);
  xs_after_write("after EXPRESS_LIMIT 256", drops, held, raced);

  // The held frames leave and the port's frames are admitted again
  mac_mbps[XS_PORT] = 10000;
  repeat (3000) @(posedge clk);
  xs_expect_used("released", 0);
  drops = bqt_model_stat(STAT_DROP_REASON, 10);
  for (int n = 0; n < 4; n++) begin
    xs_send(XS_PORT, 90);
    repeat (XS_GAP) @(posedge clk);
  end
  xs_expect_reason("released", 10, drops, 0, 0);
  disable_port(XS_PORT);
  mac_fifo[XS_PORT].delete();
  mac_held[XS_PORT]   = 0;
  mac_budget[XS_PORT] = 0;

  // EXPRESS_MAX_LEN of 9,216 makes N and S 144 cells, so only a port with
  // nothing held fits a frame. The other ports get no frames during the
  // write, so each has left before the next comes.
  reg_write(ADM_EXPRESS_LIM, 2048);
  hold_express_port(XS_PORT);
  xs_fill_held(held);
  xs_expect_used("held again", 2 * held);
  drops = bqt_model_stat(STAT_DROP_REASON, 10);
  xs_write_racing(ADM_EXPRESS_MAX, 9216, 0, raced);
  xs_after_write("after EXPRESS_MAX_LEN 9216", drops, held, raced);

  mac_mbps[XS_PORT] = 10000;
  repeat (3000) @(posedge clk);
  xs_expect_used("released again", 0);
  $display("[%0d] express_share: %0d express decisions fell inside a limit write", cycle,
           bqt_model_express_race_decisions());
  if (bqt_model_express_race_decisions() == 0) tb_error("express_share: no decision raced a limit write");
  reg_write(ADM_EXPRESS_MAX, 2048);
endtask

// ==========================================================================
// Limits at their edges
// ==========================================================================

// Port 2 holds 20 cells again. A pool limit below the cells in use leaves
// no free cell, an express limit above 9,216 acts as 9,216, and a limit of
// zero keeps one beat with no bytes.
task automatic xs_limit_edges();
  int     held = 10;
  longint pool_drops;
  longint share_drops;

  hold_express_port(XS_PORT);
  xs_fill_held(held);
  xs_expect_used("edges", 2 * held);

  // Every express frame fails the pool test, which comes before the share
  pool_drops = bqt_model_stat(STAT_DROP_REASON, 8);
  reg_write(ADM_EXPRESS_LIM, 8);
  for (int n = 0; n < 2; n++) begin
    foreach (xs_others[i]) send(xs_sync(), 15, EXPRESS_BASE + xs_others[i], 7, 0);
    send(xs_sync(), 15, EXPRESS_BASE + XS_PORT, 7, 0);
    repeat (XS_GAP) @(posedge clk);
  end
  wait_ingress_empty();
  repeat (200) @(posedge clk);
  xs_expect_reason("EXPRESS_LIMIT below EXPRESS_USED", 8, pool_drops, 8, 8);

  // N of 144 cells fits the 180 free cells of a 200-cell pool, and S is N,
  // so the empty ports take frames and the held port does not
  pool_drops  = bqt_model_stat(STAT_DROP_REASON, 8);
  share_drops = bqt_model_stat(STAT_DROP_REASON, 10);
  reg_write(ADM_EXPRESS_LIM, 200);
  reg_write(ADM_EXPRESS_MAX, 16383);
  for (int n = 0; n < 2; n++) begin
    foreach (xs_others[i]) xs_send(xs_others[i]);
    send(xs_sync(), 15, EXPRESS_BASE + XS_PORT, 7, 0);
    repeat (XS_GAP) @(posedge clk);
  end
  xs_expect_delivered("EXPRESS_MAX_LEN 16383");
  xs_expect_reason("EXPRESS_MAX_LEN 16383", 8, pool_drops, 0, 0);
  xs_expect_reason("EXPRESS_MAX_LEN 16383", 10, share_drops, 2, 2);

  // One beat with no bytes, flagged in error, and a share of 12 cells
  share_drops = bqt_model_stat(STAT_DROP_REASON, 10);
  reg_write(ADM_EXPRESS_MAX, 0);
  for (int n = 0; n < 2; n++) begin
    foreach (xs_others[i]) xs_send(xs_others[i], 90);
    send(xs_sync(90), 15, EXPRESS_BASE + XS_PORT, 7, 0);
    repeat (XS_GAP) @(posedge clk);
  end
  xs_expect_delivered("EXPRESS_MAX_LEN 0");
  xs_expect_reason("EXPRESS_MAX_LEN 0", 10, share_drops, 2, 2);

  reg_write(ADM_EXPRESS_MAX, 2048);
  reg_write(ADM_EXPRESS_LIM, 2048);
  mac_mbps[XS_PORT] = 10000;
  repeat (3000) @(posedge clk);
  xs_expect_used("released at the edges", 0);
endtask

task automatic test_express_share();
  xs_log_on = 1;
  foreach (xs_others[i]) enable_port(xs_others[i], 10000);
  xs_feeding = 1;
  fork
    xs_feed_others();
    begin
      xs_disable_mid_frame();
      xs_feeding = 0;
    end
  join
  xs_expect_delivered("beside disables");
  xs_limit_writes();
  xs_limit_edges();
  drain_and_check();
endtask
