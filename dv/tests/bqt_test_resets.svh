// ============================================================================
// bqt_test_resets.svh
// Core and APB resets alone in mid-traffic
// ============================================================================

task automatic reset_traffic(input int frames);
  int sizes[4] = '{64, 65, 1518, 9216};
  for (int n = 0; n < frames; n++) begin
    int port = $urandom_range(3);
    if ($urandom_range(19) == 0) begin
      send(new_frame(KIND_SYNC), 15, EXPRESS_BASE + port, 7, 0);
    end
    send(frame_of_size(sizes[$urandom_range(3)]), $urandom_range(14), 512 * port + $urandom_range(15),
         $urandom_range(7), $urandom_range(2));
    while (upstream_frames() > 16) @(posedge clk);
  end
endtask

task automatic test_resets();
  int speeds[4] = '{25000, 10000, 10000, 25000};
  int rdata;
  bit error;
  bit timed_out;

  for (int p = 0; p < 4; p++) enable_port(p, speeds[p]);

  fork
    reset_traffic(400);
    begin
      // Core reset with a core access in flight
      repeat (5000) @(posedge clk);
      ingress_hold = 1;
      fork
        apb_access(1'b0, REG_FREE_CELLS, 0, rdata, error, timed_out);
        begin
          repeat (2) @(posedge pclk);
          core_reset();
        end
      join
      if (apb_done_time > core_reset_time && !timed_out && !error) begin
        tb_error("core access in flight at the core reset completed without pslverr");
      end

      // First accesses after the core reset
      reg_read(REG_ID, rdata);
      apb_access(1'b0, REG_FREE_CELLS, 0, rdata, error, timed_out);
      if (!error) tb_error("core access during the sweep completed without pslverr");
      wait_core_ready();
      reg_read(REG_FREE_CELLS, rdata);
      reg_read(REG_SCRATCH, rdata);
      reg_read(DEQ_PORT_CTRL, rdata);
      for (int p = 0; p < 4; p++) enable_port(p, speeds[p]);
      ingress_hold = 0;

      // APB reset with a core write in flight to a queue that carries no traffic
      repeat (5000) @(posedge clk);
      fork
        apb_access(1'b1, ADM_QCFG + 4 * 8000, 1 | (3 << 1), rdata, error, timed_out);
        begin
          repeat (2) @(posedge pclk);
          apb_reset();
        end
      join

      // First accesses after the APB reset, with traffic still flowing
      reg_read(REG_SCRATCH, rdata);
      reg_peek(REG_FREE_CELLS, rdata);
      reg_write(REG_SCRATCH, 'h0BAD_CAFE);
      reg_read(REG_SCRATCH, rdata);
    end
  join

  drain_and_check();
endtask
