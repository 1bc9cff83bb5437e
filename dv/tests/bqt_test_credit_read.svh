// ============================================================================
// bqt_test_credit_read.svh
// Credit returns at a fixed delay after each egress beat
// ============================================================================

localparam int CR_FRAMES = 30;

int cr_ports[4] = '{6, 7, 9, 12};

// Delay from an accepted egress beat to its credit return, per port, with
// zero for the testbench's own MAC model
int     cr_delay[PORTS];
longint cr_due[PORTS][$];
longint cr_last_beat[PORTS];
int     cr_gaps[PORTS][9];

always @(posedge clk) begin
  if (rst_n && m_axis_tvalid === 1'b1 && m_axis_tready && int'(m_axis_tdest) < PORTS) begin
    automatic int port = int'(m_axis_tdest);
    if (cr_delay[port] != 0) begin
      automatic longint gap = cycle - cr_last_beat[port];
      cr_due[port].push_back(cycle + cr_delay[port]);
      cr_gaps[port][gap > 8 ? 8 : int'(gap)]++;
      cr_last_beat[port] = cycle;
    end
  end
  for (int p = 0; p < PORTS; p++) begin
    if (cr_due[p].size() != 0 && cr_due[p][0] <= cycle && mac_fifo[p].size() != 0) begin
      void'(cr_due[p].pop_front());
      void'(mac_fifo[p].pop_front());
      mac_held[p]--;
      credit_extra[p] = 1'b1;
    end
  end
end

task automatic cr_phase(input int ports[$], input int limit, input int delay);
  foreach (ports[i]) begin
    if (port_enabled[ports[i]]) disable_port(ports[i]);
    enable_port(ports[i], 0, limit);
    cr_delay[ports[i]] = delay == 0 ? $urandom_range(1, 12) : delay;
    for (int g = 0; g < 9; g++) cr_gaps[ports[i]][g] = 0;
  end
  for (int n = 0; n < CR_FRAMES; n++) begin
    int sizes[5] = '{64, 65, 128, 576, 1518};
    int port     = ports[$urandom_range(ports.size() - 1)];
    send(frame_of_size(sizes[$urandom_range(4)]), $urandom_range(PORTS - 1), 512 * port + $urandom_range(63) * 8 + 2);
  end
  wait_drain();

  // At rest every beat has come back, so each count is at its limit
  foreach (ports[i]) begin
    int credits;
    reg_peek(DEQ_CREDITS + 4 * ports[i], credits);
    if (credits != limit) begin
      tb_error($sformatf("credit_read: port %0d holds %0d credits at rest, limit %0d, returns %0d cycles after each beat",
                         ports[i], credits, limit, cr_delay[ports[i]]));
    end
  end
  reg_expect(DEQ_CREDIT_ERR, 0);
  foreach (ports[i]) cr_delay[ports[i]] = 0;
endtask

task automatic test_credit_read();
  int limits[4] = '{2, 3, 5, 32};
  int paced     = 0;
  int beats     = 0;

  // One port at a time, so that its reads are at most one every four cycles
  // and the return delays from 1 to 8 cover every phase against them
  foreach (limits[l]) begin
    for (int delay = 1; delay <= 8; delay++) begin
      int ports[$] = '{cr_ports[(l + delay) % 4]};
      tready_low_percent = delay == 8 ? 10 : 0;
      cr_phase(ports, limits[l], delay);
      paced += cr_gaps[ports[0]][4];
      for (int g = 1; g <= 8; g++) beats += cr_gaps[ports[0]][g];
    end
  end

  // Four ports together, with delays drawn per port
  tready_low_percent = 0;
  for (int n = 0; n < 4; n++) begin
    int ports[$] = '{cr_ports[0], cr_ports[1], cr_ports[2], cr_ports[3]};
    cr_phase(ports, limits[n], 0);
  end

  $display("[%0d] credit_read: %0d of %0d single-port beats followed the previous one by exactly four cycles",
           cycle, paced, beats);
  drain_and_check();
endtask
