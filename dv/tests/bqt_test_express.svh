// ============================================================================
// bqt_test_express.svh
// PTP frames through saturated ports
// ============================================================================

task automatic test_express();
  int speeds[4]     = '{25000, 10000, 10000, 1000};
  int alpha_code[4] = '{4, 4, 4, 1};
  int syncs         = 8;
  bit feeding       = 1;

  void'($value$plusargs("SYNCS=%d", syncs));

  for (int p = 0; p < 4; p++) begin
    enable_port(p, speeds[p]);
    reg_write(ADM_QCFG + 4 * (512 * p + 0), 1 | (alpha_code[p] << 1));
    reg_write(ADM_QCFG + 4 * (512 * p + 2), 1 | (alpha_code[p] << 1));
  end
  bqt_model_latency_check(1);

  fork
    // Lower classes: port 1 carries jumbo frames only
    while (feeding) begin
      for (int p = 0; p < 4; p++) begin
        if (upstream[p].size() < 3) begin
          bqt_frame f;
          case (p)
            0:       f = frame_of_size(1518);
            1:       f = frame_of_size(9216);
            2:       f = new_frame(KIND_UDP, 0);
            default: f = frame_of_size($urandom_range(1) != 0 ? 64 : 1518);
          endcase
          send(f, p, 512 * p + ($urandom_range(1) != 0 ? 2 : 0), $urandom_range(5), 0);
        end
      end
      @(posedge clk);
    end

    begin
      // Let every port build a backlog first
      repeat (6000) @(posedge clk);

      for (int n = 0; n < 4 * syncs; n++) begin
        send(new_frame($urandom_range(KIND_SYNC, KIND_PDELAY_REQ)), 15, EXPRESS_BASE + n % 4, 7,
             0);
        repeat ($urandom_range(800, 2500)) @(posedge clk);
      end

      // Sync frames arriving while a jumbo frame is on the 10 Gb/s port
      for (int n = 0; n < 4; n++) begin
        int seen = egress_sops[1];
        while (egress_sops[1] == seen) @(posedge clk);
        repeat (40 + 200 * n) @(posedge clk);
        send(new_frame(KIND_SYNC), 15, EXPRESS_BASE + 1, 7, 0);
        repeat (3000) @(posedge clk);
      end
      feeding = 0;
    end
  join

  drain_and_check();
  if (bqt_model_stat(STAT_EXPRESS_COUNT, 0) != 4 * syncs + 4) begin
    tb_error($sformatf("%0d express frames left, %0d sent", bqt_model_stat(STAT_EXPRESS_COUNT, 0),
                       4 * syncs + 4));
  end
endtask
