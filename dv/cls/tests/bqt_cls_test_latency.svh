// ============================================================================
// bqt_cls_test_latency.svh
// Last beat to SOP with the path clear, at every slot phase
// ============================================================================

task automatic test_latency();
  int frames = 400;
  int previous_beats = 0;

  void'($value$plusargs("LATENCY_FRAMES=%d", frames));
  rate_config(1'b1);
  set_service(RATE_SERVICE + 3, 1'b0, TRUST_DEFAULT, 0, 1'b0, 1'b0, 0);

  // Lone frames far enough apart for the one ahead to have left, then short
  // runs of back-to-back frames
  measure_start();
  for (int n = 0; n < frames; n++) begin
    bqt_cls_frame f = sized_frame("ipv4_dscp", $urandom_range(9) == 0 ? mixed_length() : 64 + $urandom_range(200));
    f.gap_before   = previous_beats + LATENCY_BOUND + 8 + $urandom_range(31);
    previous_beats = f.beats();
    send(f, $urandom_range(PORTS - 1));
    if (n % 8 == 7) begin
      for (int k = 0; k < 6; k++) send(sized_frame("ipv4_dscp", 64 + $urandom_range(100)), $urandom_range(PORTS - 1));
      previous_beats = 20;
    end
    wait_upstream_below(2);
  end
  wait_drain();

  // Worst-case delay: a full buffer ahead of a frame offered just after
  // egress is released
  for (int round = 0; round < 4; round++) begin
    int frames_taken;
    int beats_taken;
    int second = round % 2 && CFG.max_frame_bytes > 4096 ? 4096 : CFG.max_frame_bytes;
    tready_hold = 1;
    send(sized_frame("ipv4_dscp", CFG.max_frame_bytes), 0);
    send(sized_frame("ipv4_dscp", second), 1);
    stalled_intake(frames_taken, beats_taken);
    tready_hold = 0;
    send(sized_frame("ipv4_dscp", round < 2 ? CFG.max_frame_bytes : 64), 2);
    wait_drain();
  end

  if (offer_delay_max > WORST_DELAY) begin
    tb_error($sformatf("first offer to SOP took %0d cycles, worst case %0d", offer_delay_max, WORST_DELAY));
  end
  if (latency_frames < frames / 2) begin
    tb_error($sformatf("only %0d of %0d frames had the path clear", latency_frames, frames));
  end
  if (latency_max > LATENCY_BOUND) begin
    tb_error($sformatf("last beat to SOP took %0d cycles, bound %0d", latency_max, LATENCY_BOUND));
  end
  check_counters();
endtask
