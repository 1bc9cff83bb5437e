// ============================================================================
// bqt_test_smoke.svh
// Few frames of each size through four ports
// ============================================================================

task automatic test_smoke();
  int speeds[4] = '{25000, 10000, 25000, 10000};
  int sizes[5]  = '{64, 65, 1518, 9216, 64};
  int slots[5]  = '{0, 2, 5, 7, 0};
  int data;

  // Register basics
  reg_read(REG_ID, data);
  reg_write(REG_SCRATCH, 'h5A5A_1234);
  reg_read(REG_SCRATCH, data);
  reg_read('h6_0000, data);
  reg_write(ADM_SHARED_USED, 1);
  reg_read(SCH_PRIO_MAP, data);
  reg_read(DEQ_PORT_CTRL, data);

  for (int p = 0; p < 4; p++) enable_port(p, speeds[p]);

  // Regular frames to three queues of each port, then one sync frame each
  for (int p = 0; p < 4; p++) begin
    for (int i = 0; i < 5; i++) begin
      send(frame_of_size(sizes[i]), (p + 4 * i) % PORTS, 512 * p + slots[i], i % 8, 0);
    end
    send(new_frame(KIND_SYNC), 15, EXPRESS_BASE + p, 7, 0);
  end

  drain_and_check();
endtask
