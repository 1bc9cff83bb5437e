// ============================================================================
// bqt_test_express_full.svh
// One-beat express frames into a full express FIFO and pool
// ============================================================================

// Frames to disabled ports stay queued, so every decision here is exact
task automatic send_express_burst(input int ports[$], input int frames);
  for (int n = 0; n < frames; n++) begin
    send(new_frame(n % 2 != 0 ? KIND_DELAY_REQ : KIND_SYNC, 64), 12, EXPRESS_BASE + ports[n % ports.size()], 7, 0);
  end
  wait_ingress_empty();
  repeat (64) @(posedge clk);
endtask

task automatic expect_express_drops(input string phase, input int fifo, input int pool);
  int data;
  if (bqt_model_stat(STAT_DROP_REASON, 7) != fifo || bqt_model_stat(STAT_DROP_REASON, 8) != pool) begin
    tb_error($sformatf("express_full %s: %0d and %0d drops for reasons 7 and 8, expected %0d and %0d",
                       phase, bqt_model_stat(STAT_DROP_REASON, 7), bqt_model_stat(STAT_DROP_REASON, 8),
                       fifo, pool));
  end
  reg_read(REG_DROP_COUNT + 8 * 7, data);
  reg_read(REG_DROP_COUNT + 8 * 8, data);
  reg_read(ADM_EXPR_USED, data);
endtask

task automatic test_express_full();
  int data;

  // Fifteen entries reserved, then four back to back: one fits
  send_express_burst('{7}, 15);
  reg_expect(ADM_EXPR_USED, 15);
  send_express_burst('{7}, 4);
  expect_express_drops("FIFO", 3, 0);

  // Pool with room for three more frames of the longest express length,
  // frames to the full FIFO still dropped for the FIFO
  reg_write(ADM_EXPRESS_LIM, 16 + 32 + 3);
  send_express_burst('{8, 9, 10, 7}, 12);
  expect_express_drops("pool", 6, 5);

  // A short express limit needs two free cells
  reg_write(ADM_EXPRESS_MAX, 100);
  reg_write(ADM_EXPRESS_LIM, 16 + 6 + 4);
  send_express_burst('{11, 11, 9}, 8);
  expect_express_drops("short limit", 6, 8);
  reg_read(ADM_EXPR_USED, data);

  // Every admitted frame leaves once
  reg_write(ADM_EXPRESS_LIM, 2048);
  reg_write(ADM_EXPRESS_MAX, 2048);
  for (int p = 7; p <= 11; p++) enable_port(p, 10000);
  drain_and_check();
  if (bqt_model_stat(STAT_AMBIGUOUS, 0) != 0) tb_error("express_full: admission decisions were ambiguous");
  if (bqt_model_stat(STAT_EXPRESS_COUNT, 0) != bqt_model_stat(STAT_ADMITTED, 0)) begin
    tb_error($sformatf("express_full: %0d express frames left, %0d admitted",
                       bqt_model_stat(STAT_EXPRESS_COUNT, 0), bqt_model_stat(STAT_ADMITTED, 0)));
  end
endtask
