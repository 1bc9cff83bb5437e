// ============================================================================
// bqt_test_sched_work.svh
// Site work after shaped commits, and excess turns
// ============================================================================

int work_prefilled[int];

// Frames sent ahead of the interval, so that no enqueue sets a site's work
task automatic work_prefill(input int queue, input int in_port, input int frames);
  reg_write(ADM_QCFG + 4 * queue, 1 | (12 << 1));
  shape_lengths[queue]  = 64;
  work_prefilled[queue] = frames;
  repeat (frames) track_send(make_frame(64), in_port, queue, 0, 0);
endtask

task automatic test_sched_work();
  int     span   = 36_000;
  int     settle = 8_000;
  int     shaped[$];

  void'($value$plusargs("WORK_SPAN=%d", span));
  void'($value$plusargs("WORK_SETTLE=%d", settle));
  topology_defaults();
  shape_defaults();
  feed_reset();
  track_unique = 1;
  enable_port(0, 25000);
  enable_port(1, 25000);
  enable_port(2, 25000);

  // Port 0: sites 0 and 1 in excess at quanta 3:1
  site_quantum(0, 384);
  site_quantum(1, 128);
  shape_backlog(8 * 0 + 2, 64, 8);
  shape_backlog(8 * 4 + 2, 64, 8);
  shape_share_sites = {0, 1};

  // Port 1: site 16 holds a shaped service and an unshaped one at the same
  // priority. Both are filled ahead, so only the commit and the sweep keep
  // the site's work, and it must stay visible while the shaped one waits.
  // Short service turns keep the shaped service's wait well inside its
  // burst, so that it reaches its peak rate as in the fluid model.
  site_quantum(16, 256);
  site_quantum(17, 256);
  service_quantum(64, 256);
  service_quantum(65, 256);
  shape_set(SERVICE_NODE + 64, 1'b0, 2.0, MAX_FRAME + 20);
  work_prefill(8 * 64 + 2, 8, 480);
  work_prefill(8 * 65 + 2, 9, 2500);
  shape_backlog(8 * 68 + 2, 64, 8);
  shape_share_sites.push_back(16);
  shape_share_sites.push_back(17);

  // Port 2: site 32 has a single shaped service in sweep lane 1, filled
  // ahead, so only the sweep can find its work once it conforms again
  site_quantum(32, 256);
  site_quantum(33, 256);
  shape_set(SERVICE_NODE + 129, 1'b0, 2.0, MAX_FRAME + 20);
  work_prefill(8 * 129 + 2, 10, 480);
  shape_backlog(8 * 132 + 2, 64, 8);
  shape_share_sites.push_back(33);

  // Traffic
  shaped = {SERVICE_NODE + 64, SERVICE_NODE + 129};
  feed_start();
  repeat (settle) @(posedge clk);
  shape_interval_begin();
  repeat (span) @(posedge clk);
  shape_interval_end("steady", shaped);

  // The shares hold only if every filled queue was still backlogged
  foreach (work_prefilled[queue]) begin
    $display("[%0d] sched work: queue %0d sent %0d of %0d filled frames", cycle, queue, queue_left[queue],
             work_prefilled[queue]);
    if (queue_left[queue] >= work_prefilled[queue]) begin
      tb_error($sformatf("sched work: queue %0d ran dry within the interval", queue));
    end
  end

  feed_stop();
  fast_drain();
  drain_and_check();
endtask
