// ============================================================================
// bqt_test_vmiss.svh
// No lost decisions beside a shaped service
// ============================================================================

task automatic test_vmiss();
  int data;

  // Service 0 of site 0 at 1 Gb/s with a small burst, site 1 unshaped
  enable_port(0, 25000);
  reg_write(SHP_NODE + 16 * 272 + 8, 23_301_689);
  reg_write(SHP_NODE + 16 * 272 + 12, 128);
  for (int i = 0; i < 600; i++) begin
    send(frame_of_size(64), 0, 2, 0, 0);
    send(frame_of_size(64), 1, 35, 0, 0);
  end
  drain_and_check();

  reg_read(SCH_VMISS, data);
  if (data != 0) tb_error($sformatf("VMISS reads %0d in a steady configuration", data));
endtask
