// ============================================================================
// bqt_test_release_burst.svh
// Sixteen ports released at once after a held egress
// ============================================================================

task automatic test_release_burst();
  localparam int ROUNDS   = 3;
  localparam int PER_PORT = 6;
  localparam int PRIO     = 2;
  int slots[4] = '{0, 2, 5, 7};
  int prios[3] = '{0, PRIO, 4};
  int speed;
  int data;

  // Lossless priority 2 with a low XOFF threshold, so some frames use headroom
  reg_write(ADM_LOSSLESS, 'h8 | PRIO);
  for (int port = 0; port < 4; port++) begin
    reg_write(ADM_PAIR + 16 * (2 * port) + 0, 3);
    reg_write(ADM_PAIR + 16 * (2 * port) + 4, 1);
    reg_write(ADM_PAIR + 16 * (2 * port) + 8, 200);
  end
  for (int p = 0; p < PORTS; p++) begin
    speed = p < 2 ? 25000 : (p < 6 ? 10000 : 1000);
    enable_port(p, speed);
  end

  for (int round = 0; round < ROUNDS; round++) begin
    tready_hold = 1;

    // One-cell frames and one express frame for every port
    for (int n = 0; n < PER_PORT; n++) begin
      for (int p = 0; p < PORTS; p++) begin
        int prio = prios[$urandom_range(2)];
        send(frame_of_size(64), $urandom_range(3), 512 * p + 64 * n + slots[$urandom_range(3)], prio,
             $urandom_range(2));
      end
    end
    for (int p = 0; p < PORTS; p++) send(new_frame(KIND_SYNC, 64), 4 + p % 8, EXPRESS_BASE + p, 7, 0);
    wait_ingress_empty();
    repeat (600) @(posedge clk);
    reg_peek(REG_FREE_CELLS, data);
    $display("[%0d] release_burst: round %0d held with %0d cells free, %0d frames buffered", cycle,
             round, data, bqt_model_outstanding());
    if (m_axis_tvalid !== 1'b1) tb_error("release_burst: no egress beat waiting while held");

    // Every port drains at once
    tready_hold = 0;
    wait_drain();
    check_idle();
  end

  check_statistics();
endtask
