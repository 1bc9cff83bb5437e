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
  int      rdata;
  bit      error;
  bit      timed_out;
  int      flight_data;
  bit      flight_error;
  bit      flight_timed_out;
  realtime flight_done;

  for (int p = 0; p < 4; p++) enable_port(p, speeds[p]);
  reg_write(REG_SCRATCH, 'h1357_9BDF);

  fork
    reset_traffic(400);
    begin
      // Core reset with a core access in flight, and the APB registers used
      // while the core is held in reset
      repeat (5000) @(posedge clk);
      ingress_hold = 1;
      fork
        begin
          apb_access(1'b0, REG_FREE_CELLS, 0, flight_data, flight_error, flight_timed_out);
          flight_done = apb_done_time;
        end
        begin
          repeat (2) @(posedge pclk);
          core_reset(600);
        end
        begin
          @(negedge rst_n);
          reg_read(REG_SCRATCH, rdata);
          reg_read(REG_ID, rdata);
          reg_read(REG_STATUS, rdata);
          if (rdata[0] !== 1'b0) tb_error("STATUS.ready set while the core is in reset");
          reg_write(REG_SCRATCH, 'h2468_ACE0);
          reg_read(REG_SCRATCH, rdata);
          apb_access(1'b0, DEQ_PORT_CTRL, 0, rdata, error, timed_out);
          if (!error) tb_error("core access while the core is in reset completed without pslverr");
          if (rst_n) tb_error("APB registers took longer than the core reset to answer");
        end
      join
      if (flight_done > core_reset_time && !flight_timed_out && !flight_error) begin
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
