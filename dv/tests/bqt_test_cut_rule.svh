// ============================================================================
// bqt_test_cut_rule.svh
// Frame length limits in bytes and in beats
// ============================================================================

task automatic test_cut_rule();
  bqt_frame f;

  for (int p = 0; p < 4; p++) enable_port(p, 10000);

  // A zero limit keeps one beat with no bytes
  reg_write(ADM_PORT_MAX + 4 * 12, 0);
  send(frame_of_size(1518), 12, 48, 0, 0);
  send(frame_of_size(64), 12, 48, 0, 0);

  // Frames over the limit in bytes are cut within their last kept beat
  reg_write(ADM_PORT_MAX + 4 * 13, 1490);
  send(frame_of_size(1500), 13, 512 + 24, 0, 0);
  send(frame_of_size(1518), 13, 512 + 24, 0, 0);
  send(frame_of_size(2047), 13, 512 + 24, 0, 0);
  reg_write(ADM_PORT_MAX + 4 * 14, 1);
  send(frame_of_size(64), 14, 1024 + 8, 0, 0);
  send(frame_of_size(65), 14, 1024 + 8, 0, 0);

  // Empty beats past the limit are discarded too
  reg_write(ADM_PORT_MAX + 4 * 11, 128);
  f = frame_of_size(128);
  f.extra_beats = 2;
  send(f, 11, 1536 + 16, 0, 0);
  f = frame_of_size(127);
  f.extra_beats = 1;
  send(f, 11, 1536 + 16, 0, 0);

  // Express frames go by EXPRESS_MAX_LEN the same way
  reg_write(ADM_EXPRESS_MAX, 64);
  send(new_frame(KIND_SYNC, 90), 10, EXPRESS_BASE + 1, 7, 0);
  send(new_frame(KIND_SYNC, 64), 10, EXPRESS_BASE + 1, 7, 0);
  wait_ingress_empty();
  repeat (200) @(posedge clk);
  reg_write(ADM_EXPRESS_MAX, 2048);

  drain_and_check();
endtask
