// ============================================================================
// bqt_test_express_disabled.svh
// Sync frames to disabled ports beside enabled ones
// ============================================================================

// A small express pool with short express frames gives each port a share of
// 16 cells, so seven disabled ports holding 16 two-cell frames each would
// fill the pool if their frames were admitted
localparam int XD_LIMIT    = 256;
localparam int XD_MAX_LEN  = 128;
localparam int XD_HELD     = 2;
localparam int XD_CREDITS  = 4;
localparam int XD_GAP      = 300;

int xd_sent[PORTS];

function automatic bqt_frame xd_sync();
  bqt_frame f;
  do f = new_frame(KIND_SYNC); while (f.beats() != 2 || f.length > XD_MAX_LEN);
  return f;
endfunction

task automatic xd_send(input int port);
  send(xd_sync(), 15, EXPRESS_BASE + port, 7, 0);
  xd_sent[port]++;
endtask

// Every sync frame sent to an enabled port must have left on it
task automatic xd_expect_delivered(input string phase, input int ports[$]);
  wait_ingress_empty();
  repeat (2000) @(posedge clk);
  foreach (ports[i]) begin
    int     p    = ports[i];
    longint sent = bqt_model_stat(STAT_P_EXPRESS, p);
    $display("[%0d] express_disabled %s: port %0d sent %0d of %0d sync frames", cycle, phase, p, sent,
             xd_sent[p]);
    if (sent != xd_sent[p]) begin
      tb_error($sformatf("express_disabled %s: port %0d sent %0d of %0d sync frames", phase, p, sent,
                         xd_sent[p]));
    end
  end
endtask

task automatic test_express_disabled();
  int enabled[$]  = '{0, 1, 3};
  int disabled[$] = '{4, 5, 6, 7, 8, 9, 10};
  int data;

  reg_write(ADM_EXPRESS_LIM, XD_LIMIT);
  reg_write(ADM_EXPRESS_MAX, XD_MAX_LEN);
  foreach (enabled[i]) enable_port(enabled[i], 10000);
  enable_port(2, 10000, XD_CREDITS);

  // Sixteen frames for each disabled port, interleaved with paced sync
  // traffic on the enabled ports
  for (int n = 0; n < 16; n++) begin
    foreach (disabled[i]) xd_send(disabled[i]);
    foreach (enabled[i]) xd_send(enabled[i]);
    xd_send(2);
    repeat (XD_GAP) @(posedge clk);
  end
  xd_expect_delivered("beside disabled ports", '{0, 1, 2, 3});
  reg_read(ADM_EXPR_USED, data);
  for (int p = 0; p < PORTS; p++) reg_read(ADM_PORT_MAX + 'h40 + 4 * p, data);

  // Port 2 stops returning credits, so its frames wait, and it is disabled
  // with them waiting
  mac_mbps[2] = 0;
  for (int n = 0; n < 12; n++) begin
    xd_send(2);
    repeat (40) @(posedge clk);
  end
  wait_ingress_empty();
  repeat (500) @(posedge clk);
  for (int p = 0; p < PORTS; p++) reg_read(ADM_PORT_MAX + 'h40 + 4 * p, data);
  disable_port(2);
  repeat (100) @(posedge clk);

  // Sync traffic goes on to the enabled ports, and to the disabled one
  for (int n = 0; n < 24; n++) begin
    foreach (enabled[i]) xd_send(enabled[i]);
    xd_send(2);
    if (n % 4 == 0) foreach (disabled[i]) xd_send(disabled[i]);
    repeat (XD_GAP) @(posedge clk);
  end
  xd_expect_delivered("beside a port disabled with frames waiting", enabled);
  reg_read(ADM_EXPR_USED, data);
  for (int p = 0; p < PORTS; p++) reg_read(ADM_PORT_MAX + 'h40 + 4 * p, data);
  $display("[%0d] express_disabled: drops for a disabled port %0d, for the share %0d, for the pool %0d",
           cycle, bqt_model_stat(STAT_DROP_REASON, 9), bqt_model_stat(STAT_DROP_REASON, 10),
           bqt_model_stat(STAT_DROP_REASON, 8));
  if (bqt_model_stat(STAT_DROP_REASON, 9) == 0) tb_error("express_disabled: no frame dropped for a disabled port");

  // The MAC FIFO is flushed, the port enabled again, and its waiting frames
  // leave in order
  mac_fifo[2].delete();
  mac_held[2]   = 0;
  mac_budget[2] = 0;
  mac_mbps[2]   = 10000;
  enable_port(2, 10000, XD_CREDITS);
  reg_write(ADM_EXPRESS_LIM, 2048);
  reg_write(ADM_EXPRESS_MAX, 2048);
  drain_and_check();
endtask
