// ============================================================================
// bqt_test_express_full.svh
// One-beat express frames into a full express FIFO, pool and port share
// ============================================================================

task automatic send_express_burst(input int ports[$], input int frames);
  for (int n = 0; n < frames; n++) begin
    send(new_frame(n % 2 != 0 ? KIND_DELAY_REQ : KIND_SYNC, 64), 12, EXPRESS_BASE + ports[n % ports.size()], 7, 0);
  end
  wait_ingress_empty();
  repeat (64) @(posedge clk);
endtask

task automatic expect_express_drops(input string phase, input int fifo, input int pool, input int share,
                                    input int disabled);
  int data;
  if (bqt_model_stat(STAT_DROP_REASON, 7) != fifo || bqt_model_stat(STAT_DROP_REASON, 8) != pool ||
      bqt_model_stat(STAT_DROP_REASON, 10) != share || bqt_model_stat(STAT_DROP_REASON, 9) != disabled) begin
    tb_error($sformatf("express_full %s: %0d, %0d, %0d and %0d drops for reasons 7, 8, 10 and 9, expected %0d, %0d, %0d and %0d",
                       phase, bqt_model_stat(STAT_DROP_REASON, 7), bqt_model_stat(STAT_DROP_REASON, 8),
                       bqt_model_stat(STAT_DROP_REASON, 10), bqt_model_stat(STAT_DROP_REASON, 9), fifo, pool,
                       share, disabled));
  end
  for (int r = 7; r <= 10; r++) reg_read(REG_DROP_COUNT + 8 * r, data);
  reg_read(ADM_EXPR_USED, data);
endtask

// Expected counts follow from the rules of admission step 3 and its port
// shares, worked by hand from the configured limits
task automatic test_express_full();
  int held[$] = '{7, 8, 9, 10, 11, 12, 13};
  int regular = 0;
  int raced;
  int data;

  foreach (held[i]) begin
    hold_express_port(held[i]);
    regular++;
  end

  // Fifteen entries reserved, then four back to back: one fits. The share
  // is 128 cells and the longest express frame 32 cells
  send_express_burst('{7}, 15);
  reg_expect(ADM_EXPR_USED, 15);
  send_express_burst('{7}, 4);
  expect_express_drops("FIFO", 3, 0, 0, 0);

  // A pool of 51 cells with 16 used: four ports fit one frame each, then the
  // pool has 31 cells free, below the longest frame
  reg_write(ADM_EXPRESS_LIM, 16 + 32 + 3);
  send_express_burst('{8, 9, 10, 11, 12, 13, 8}, 7);
  expect_express_drops("pool", 3, 3, 0, 0);
  reg_expect(ADM_EXPR_USED, 20);

  // A short express limit makes the longest frame two cells and, with a
  // pool of 64, each share four cells: port 8 holds one cell and fits two
  // more frames
  reg_write(ADM_EXPRESS_MAX, 100);
  reg_write(ADM_EXPRESS_LIM, 64);
  send_express_burst('{8}, 4);
  expect_express_drops("share", 3, 3, 2, 0);
  reg_expect(ADM_EXPR_USED, 22);

  // A disabled port drops its express frames
  send_express_burst('{14}, 2);
  expect_express_drops("disabled port", 3, 3, 2, 2);

  // No held port has a credit, so no entry or cell was freed and every
  // decision so far was exact
  if (bqt_model_stat(STAT_AMBIGUOUS, 0) != 0) tb_error("express_full: admission decisions were ambiguous");

  // Port 7 sends its 16 frames while new ones arrive, so entries are freed
  // by frame starts inside decision windows. Either outcome of such a race is
  // allowed, and the model checks each against its range.
  reg_write(ADM_EXPRESS_LIM, 2048);
  reg_write(ADM_EXPRESS_MAX, 2048);
  raced = bqt_model_stat(STAT_AMBIGUOUS, 0);
  mac_mbps[7] = 10000;
  send_express_burst('{7}, 24);
  raced = bqt_model_stat(STAT_AMBIGUOUS, 0) - raced;
  $display("[%0d] express_full: %0d decisions raced a frame start, %0d more FIFO drops", cycle, raced,
           bqt_model_stat(STAT_DROP_REASON, 7) - 3);
  if (raced == 0) tb_error("express_full: no decision raced a frame start on port 7");

  // Every admitted frame leaves once
  foreach (held[i]) mac_mbps[held[i]] = 10000;
  drain_and_check();
  if (bqt_model_stat(STAT_EXPRESS_COUNT, 0) != bqt_model_stat(STAT_ADMITTED, 0) - regular) begin
    tb_error($sformatf("express_full: %0d express frames left, %0d admitted",
                       bqt_model_stat(STAT_EXPRESS_COUNT, 0), bqt_model_stat(STAT_ADMITTED, 0) - regular));
  end
endtask
