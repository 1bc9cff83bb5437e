// ============================================================================
// bqt_cls_test_resets.svh
// Core and APB resets alone in mid-traffic
// ============================================================================

localparam int SWEEP_BOUND = 2 * CLASSES * CFG.services + 256;

task automatic resets_config();
  rate_config(1'b1);
  reg_write(REG_SCRATCH, 'h1357_9BDF);
endtask

// The sweep must end within its bound, with s_axis_tready low until then
task automatic check_sweep_end();
  while (!ready_seen && cycle - release_cycle < 2 * SWEEP_BOUND) @(posedge clk);
  if (!ready_seen) begin
    tb_error($sformatf("s_axis_tready still low %0d cycles after the core reset", cycle - release_cycle));
  end else if (ready_cycle - release_cycle > SWEEP_BOUND + 4) begin
    tb_error($sformatf("post-reset sweep took %0d cycles, bound %0d", ready_cycle - release_cycle, SWEEP_BOUND));
  end
  $display("[%0d] s_axis_tready rose %0d cycles after the core reset ended", cycle, ready_cycle - release_cycle);
endtask

// A core read in the cycle the core reset ends must get pslverr with zero
// data, because the sweep has only started
task automatic check_release_read(input string when, input bit error, input bit timed_out, input int data);
  if (timed_out) tb_error($sformatf("core read %s never completed", when));
  else if (!error) tb_error($sformatf("core read %s completed without pslverr", when));
  else if (data != 0) tb_error($sformatf("core read %s with pslverr returned %08h", when, data));
endtask

// Even rounds release rst_n as the access phase of a core read is sampled,
// odd rounds place the setup phase of the read in the first pclk cycle
// after the release
task automatic release_with_read(input bit setup_after);
  int  data;
  bit  error;
  bit  timed_out;
  if (!setup_after) begin
    fork
      apb_access(1'b0, reg_port_ctrl(1), 0, data, error, timed_out);
      begin
        do @(posedge pclk); while (!(psel && penable));
        core_reset_release();
      end
    join
    check_release_read("whose access phase met the reset release", error, timed_out, data);
  end else begin
    while (apb_busy) @(posedge pclk);
    @(posedge pclk);
    core_reset_release();
    @(negedge pclk);
    apb_chain = 1;
    apb_access(1'b0, reg_port_ctrl(1), 0, data, error, timed_out);
    check_release_read("in the first pclk cycle after the reset release", error, timed_out, data);
  end
endtask

task automatic test_resets();
  int  rdata;
  bit  error;
  bit  timed_out;
  bit  flight_error;
  bit  flight_timed_out;
  int  flight_data;
  realtime flight_done;
  int  service_word_new = service_word(1'b1, TRUST_PCP, 2, 1'b0, 1'b0, 3, 4, 'h0F);
  int  rounds = 2;

  void'($value$plusargs("RESET_ROUNDS=%d", rounds));
  check_sweep_end();
  resets_config();

  for (int round = 0; round < rounds; round++) begin
    // Core reset with a frame part way out on m_axis and a core read in flight
    fork
      offer_random("ipv4_dscp", 0, PORTS, 0, 6_000 + 3_000 * round);
      begin
        repeat (3_000 + 1_000 * round) @(posedge clk);
        while (out_frame == null || out_beat < 2 || out_beat + 12 >= (out_frame.length() + 63) / 64) @(posedge clk);
        fork
          begin
            apb_access(1'b0, reg_service(301), 0, flight_data, flight_error, flight_timed_out);
            flight_done = apb_done_time;
          end
          begin
            repeat (2) @(posedge pclk);
            core_reset_assert();
            repeat (40) @(posedge clk);
          end
          begin
            @(negedge rst_n);
            reg_read(REG_ID, rdata);
            reg_read(REG_SCRATCH, rdata);
            reg_read(REG_STATUS, rdata);
            reg_write(REG_SCRATCH, 'h2468_ACE0 + round);
            reg_read(REG_SCRATCH, rdata);
            apb_access(1'b0, reg_port_ctrl(0), 0, rdata, error, timed_out);
            if (!error) tb_error("core access while the core is in reset completed without pslverr");
          end
        join
        if (flight_done > core_reset_time && !flight_timed_out && !flight_error) begin
          tb_error("core access in flight at the core reset completed without pslverr");
        end

        // Core reads at the release and right after STATUS.ready
        release_with_read(round % 2);
        fork
          check_sweep_end();
          wait_core_ready(.next_read(reg_port_ctrl(2)));
        join
        reg_read(REG_SCRATCH, rdata);
        resets_config();
      end
    join
    wait_drain();
    check_counters();

    // APB reset with traffic flowing and a core write in flight to a
    // service that carries none. The write lands once or not at all.
    fork
      offer_random("ipv4_dscp", 0, PORTS, 50000, 8_000);
      begin
        repeat (2_000) @(posedge clk);
        fork
          apb_access(1'b1, reg_service(700), service_word_new, rdata, error, timed_out);
          begin
            repeat (2) @(posedge pclk);
            apb_reset();
          end
        join
        apb_access(1'b0, REG_ID, 0, rdata, error, timed_out);
        if (error || rdata != CLS_ID_VALUE) tb_error("first access after the APB reset failed");
        reg_read(REG_SCRATCH, rdata);
        wait_core_ready();
        reg_peek(reg_service(700), rdata);
        if (rdata == service_word_new) bqt_cls_model_write(reg_service(700), rdata);
        else if (rdata != 0) tb_error($sformatf("SERVICE[700] reads %08h after a cut-off write", rdata));
        reg_check(reg_service(700));
        reg_write(REG_SCRATCH, 'h0BAD_CAFE);
        reg_read(REG_SCRATCH, rdata);

        // APB reset with nothing in flight, a core read in the first pclk
        // cycle after it and another right after STATUS.ready
        apb_reset();
        apb_chain = 1;
        reg_read(reg_port_ctrl(3), rdata);
        wait_core_ready(.next_read(reg_port_ctrl(4)));
      end
    join
    wait_drain();
    check_counters();
  end
  $display("[%0d] %0d frames cut on m_axis by core resets", cycle, cut_frames);
  if (cut_frames == 0) tb_error("no core reset cut a frame on m_axis");
  check_capacity(0);
endtask
