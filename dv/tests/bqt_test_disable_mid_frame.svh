// ============================================================================
// bqt_test_disable_mid_frame.svh
// Port disabled while a jumbo frame is on the wire
// ============================================================================

task automatic test_disable_mid_frame();
  int data;

  enable_port(1, 10000);
  send(frame_of_size(9216), 2, 512, 0, 0);
  send(frame_of_size(1518), 2, 512, 0, 0);

  // Disable after the first beat of the jumbo leaves
  wait (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1 && m_axis_tdest == 1);
  disable_port(1);

  // The started frame finishes, the one behind it waits
  repeat (20_000) @(posedge clk);
  reg_read(REG_FREE_CELLS, data);
  if (data != 16384 - 24) begin
    tb_error($sformatf("%0d free cells with the port disabled, expected %0d", data, 16384 - 24));
  end

  enable_port(1, 10000);
  drain_and_check();
endtask
