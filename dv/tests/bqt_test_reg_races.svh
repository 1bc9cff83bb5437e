// ============================================================================
// bqt_test_reg_races.svh
// Register writes against the hardware updates they race
// ============================================================================

localparam int RR_LFSR_TRIALS  = 40;
localparam int RR_LFSR_FRAMES  = 96;
localparam int RR_HWM_TRIALS   = 16;
localparam int RR_JUMBO_CELLS  = 144;
// The 112 cells left after the 32 credits are read one every four cycles
// once the MAC returns credits, so the release falls near 450 cycles
localparam int RR_RELEASE_FROM = 380;
localparam int RR_RELEASE_STEP = 8;
localparam int RR_CE_PORT      = 6;
localparam int RR_CE_LIMIT     = 8;
localparam int RR_CL_PORT      = 8;
localparam int RR_CL_TRIALS    = 9;
// A decision lands within eight cycles of its SOP and steps the LFSR after
// it, so two more cycles cover the step
localparam int RR_STEP_REACH   = 10;

// ==========================================================================
// Ingress and credit monitors
// ==========================================================================

bit     rr_sop_log_on;
bit     rr_in_frame;
longint rr_sop_cycles[$];
longint rr_last_beat_cycle;
bit     rr_train_on;
bit     [PORTS-1:0] rr_train_mask;
longint rr_return_last[PORTS];

always @(posedge clk) begin
  if (rst_n && s_axis_tvalid && s_axis_tready) begin
    if (!rr_in_frame && rr_sop_log_on) rr_sop_cycles.push_back(cycle);
    rr_in_frame = !s_axis_tlast;
    if (s_axis_tlast) rr_last_beat_cycle = cycle;
  end
  for (int p = 0; p < PORTS; p++) begin
    if (credit_return[p]) rr_return_last[p] = cycle;
  end
end

// Returns set here at the falling edge reach credit_return at the next
// rising edge, one on every cycle while the train runs
always @(negedge clk) begin
  if (rr_train_on) credit_extra = credit_extra | rr_train_mask;
end

function automatic bit [31:0] rr_lfsr_next(bit [31:0] value);
  return (value >> 1) ^ (value[0] ? 32'h8020_0003 : 32'h0);
endfunction

// ==========================================================================
// LFSR write against the step of a decision
// ==========================================================================

// One-beat frames are accepted one a slot, so a decision steps the LFSR on
// every other cycle and the write lands on or beside a step in every trial.
// Half the frames go to a WRED queue of a disabled port, whose count stays
// near a thousand cells, so about half of their outcomes turn on the LFSR
// value and show which value each decision used. The first trial writes
// zero, which stores 1.
task automatic rr_lfsr_races();
  int     on_queue   = 2;
  int     off_queue  = 10;
  int     wred_queue = 512 * 1 + 4;
  int     profile    = 5;
  int     hits[int];
  int     first_frame;
  longint start;
  longint done;
  int     data;
  int     sure;
  int     possible;
  int     found;

  enable_port(0, 100000);
  reg_write(ADM_QCFG + 4 * off_queue, 8 << 1);
  reg_write(ADM_QCFG + 4 * wred_queue, 1 | (15 << 1) | (profile << 5));
  reg_write(ADM_WRED + 64 * profile + 'h00, 0);
  reg_write(ADM_WRED + 64 * profile + 'h04, 'h7FFF);
  reg_write(ADM_WRED + 64 * profile + 'h08, 1 << 21);
  reg_write(ADM_WRED + 64 * profile + 'h30, 0);
  ingress_idle_percent = 0;
  repeat (7) send(frame_of_size(9216), 1, wred_queue, 0, 0);
  wait_ingress_empty();
  repeat (64) @(posedge clk);
  reg_write(ADM_QCFG + 4 * wred_queue, 1 | (15 << 1) | (profile << 5) | (1 << 9));

  for (int trial = 0; trial < RR_LFSR_TRIALS; trial++) begin
    bit [31:0] written = trial == 0 ? 32'h0 : $urandom | 32'h1;
    bit [31:0] value;

    rr_sop_cycles.delete();
    rr_sop_log_on = 1;
    for (int n = 0; n < RR_LFSR_FRAMES; n++) begin
      send(frame_of_size(64), n % 16, n % 2 == 0 ? wred_queue : n % 4 == 1 ? on_queue : off_queue, 0, 0);
    end

    // The write starts a swept number of cycles after a chosen SOP
    first_frame = 8 + trial % 8;
    while (rr_sop_cycles.size() <= first_frame) @(posedge clk);
    repeat (trial % 5) @(posedge clk);
    start = cycle;
    bqt_model_lfsr_race(1);
    reg_write(ADM_LFSR, int'(written));
    bqt_model_lfsr_race(0);
    done = cycle;
    if (upstream_frames() == 0) begin
      tb_error($sformatf("reg_races LFSR trial %0d: frames ran out before the write ended", trial));
    end

    wait_ingress_empty();
    repeat (64) @(posedge clk);
    rr_sop_log_on = 0;
    reg_read(ADM_LFSR, data);
    value = data;

    // Steps after the write: every SOP after the access ended, and at most
    // every SOP whose step can fall after the access started
    sure     = 0;
    possible = 0;
    foreach (rr_sop_cycles[i]) begin
      if (rr_sop_cycles[i] > done) sure++;
      if (rr_sop_cycles[i] + RR_STEP_REACH >= start) possible++;
    end
    found = -1;
    begin
      bit [31:0] expected = written == 0 ? 32'h1 : written;
      for (int k = 0; k <= possible; k++) begin
        if (k >= sure && expected == value && found < 0) found = k;
        expected = rr_lfsr_next(expected);
      end
    end
    if (found < 0) begin
      tb_error($sformatf("reg_races LFSR trial %0d: LFSR reads %08h, expected %08h stepped %0d to %0d times",
                         trial, value, written, sure, possible));
    end else begin
      hits[possible - found]++;
    end
  end

  foreach (hits[k]) begin
    $display("[%0d] reg_races LFSR: %0d trials with %0d decisions between the access start and the write",
             cycle, hits[k], k);
  end
  $display("[%0d] reg_races LFSR: %0d WRED decisions checked against the possible landings", cycle,
           bqt_model_lfsr_race_checked());
  if (bqt_model_lfsr_race_checked() == 0) tb_error("reg_races LFSR: no WRED decision raced a write");
  expect_drops(5);
  reg_write(ADM_QCFG + 4 * off_queue, 1 | (8 << 1));
  enable_port(1, 100000);
endtask

// ==========================================================================
// HEADROOM_HWM write against headroom charges
// ==========================================================================

// Every lossless frame goes to the headroom pool while the shared pool has
// fewer than 144 cells free. Two jumbo frames raise the mark to 288 cells,
// they leave, and the write lands while a third frame charges a cell a
// cycle, so only that frame's 144 cells may remain in the mark.
task automatic rr_hwm_races();
  int     egress_port = 4;
  int     in_port     = 5;
  int     pair        = 2 * in_port;
  int     queue       = 512 * egress_port + 3;
  int     hwm_addr    = ADM_PAIR_STATS + 8 * pair + 4;
  int     ramp_hits      = 0;
  int     release_after  = 0;
  int     release_before = 0;
  int     data;
  longint start;
  longint done;
  bqt_frame ramp;

  reg_write(ADM_SHARED_LIM, 100);
  reg_write(ADM_LOSSLESS, 'h8 | 3);
  reg_write(ADM_PAIR + 16 * pair + 8, 1000);
  enable_port(egress_port, 25000);
  ingress_idle_percent = 0;

  for (int trial = 0; trial < RR_HWM_TRIALS; trial++) begin
    mac_mbps[egress_port] = 0;
    repeat (2) send(frame_of_size(9216), in_port, queue, 3, 0);
    wait_ingress_empty();
    repeat (64) @(posedge clk);
    reg_read(ADM_PAIR + 16 * pair + 'hC, data);
    mac_mbps[egress_port] = 100000;
    wait_drain();
    mac_mbps[egress_port] = 0;

    ramp = frame_of_size(9216);
    send(ramp, in_port, queue, 3, 0);
    while (ramp.accept_cycle < 0) @(posedge clk);
    repeat (3 * trial) @(posedge clk);
    reg_write(hwm_addr, 0);
    done = cycle;
    wait_ingress_empty();
    repeat (64) @(posedge clk);
    if (done < rr_last_beat_cycle) ramp_hits++;

    reg_read(hwm_addr, data);
    if (data != RR_JUMBO_CELLS) begin
      tb_error($sformatf("reg_races HWM trial %0d: HEADROOM_HWM reads %0d, expected %0d", trial, data,
                         RR_JUMBO_CELLS));
    end
    reg_read(ADM_PAIR + 16 * pair + 'hC, data);
    reg_read(ADM_HEAD_USED, data);

    // A second write around the frame's release, which takes its 144 cells
    // in one cycle. The mark keeps 144 when the write landed before the
    // release and 0 when it landed in or after it.
    mac_mbps[egress_port] = 100000;
    repeat (RR_RELEASE_FROM + RR_RELEASE_STEP * trial) @(posedge clk);
    start = cycle;
    reg_write(hwm_addr, 0);
    wait_drain();
    reg_read(hwm_addr, data);
    if (data == RR_JUMBO_CELLS) release_after++;
    else if (data == 0) release_before++;
    else begin
      tb_error($sformatf("reg_races HWM trial %0d: HEADROOM_HWM reads %0d after the release, expected 0 or %0d",
                         trial, data, RR_JUMBO_CELLS));
    end
    if (egress_eop_cycle[egress_port] < start && data != 0) begin
      tb_error($sformatf("reg_races HWM trial %0d: HEADROOM_HWM reads %0d, written after the frame left", trial,
                         data));
    end
  end
  $display("[%0d] reg_races HWM: %0d of %0d writes ended while the frame was still being charged", cycle,
           ramp_hits, RR_HWM_TRIALS);
  $display("[%0d] reg_races HWM: the release came after the write in %0d trials and before it in %0d", cycle,
           release_after, release_before);
  if (ramp_hits == 0) tb_error("reg_races HWM: no write ended during a headroom charge");
  if (release_after == 0 || release_before == 0) tb_error("reg_races HWM: writes did not straddle the release");

  reg_write(ADM_LOSSLESS, 0);
  reg_write(ADM_SHARED_LIM, 14336);
endtask

// ==========================================================================
// CREDIT_ERR write-to-clear against credit errors
// ==========================================================================

// The idle port holds its whole limit, so every return is an error. Returns
// run on every cycle from before the write until a swept cycle E. The bit
// must read set when E falls at or after the end of the access, and clear
// when E falls before its start.
task automatic rr_credit_err_races();
  int     set_at[int];
  int     clear_at[int];
  int     data;
  longint start;
  longint done;
  longint span = 0;

  enable_port(RR_CE_PORT, 10000, RR_CE_LIMIT);
  rr_train_mask = PORTS'(1) << RR_CE_PORT;

  // Access length without a race
  start = cycle;
  reg_write(DEQ_CREDIT_ERR, 0);
  span = cycle - start;

  for (int offset = -6; offset <= span + 12; offset++) begin
    longint base;
    longint last;
    rr_train_on = 1;
    base = cycle;
    fork
      begin
        while (cycle < base + 8 + offset) @(posedge clk);
        @(negedge clk);
        rr_train_on = 0;
      end
      begin
        repeat (8) @(posedge clk);
        start = cycle;
        reg_write(DEQ_CREDIT_ERR, 1 << RR_CE_PORT);
        done = cycle;
      end
    join
    repeat (8) @(posedge clk);
    last = rr_return_last[RR_CE_PORT];
    reg_peek(DEQ_CREDIT_ERR, data);
    if (data[RR_CE_PORT]) set_at[int'(last - start)]++;
    else clear_at[int'(last - start)]++;
    if (last >= done && !data[RR_CE_PORT]) begin
      tb_error($sformatf("reg_races CREDIT_ERR: bit clear with returns beyond the limit until cycle %0d, access %0d to %0d",
                         last, start, done));
    end
    if (last < start && data[RR_CE_PORT]) begin
      tb_error($sformatf("reg_races CREDIT_ERR: bit set with the last return at cycle %0d before the access at %0d",
                         last, start));
    end
    reg_expect(DEQ_CREDITS + 4 * RR_CE_PORT, RR_CE_LIMIT);
    reg_write(DEQ_CREDIT_ERR, 1 << RR_CE_PORT);
  end

  begin
    string set_list   = "";
    string clear_list = "";
    foreach (set_at[k]) set_list = {set_list, $sformatf(" %0d", k)};
    foreach (clear_at[k]) clear_list = {clear_list, $sformatf(" %0d", k)};
    $display("[%0d] reg_races CREDIT_ERR: accesses take about %0d cycles, bit set after last returns at%s, clear after%s cycles from the access start",
             cycle, span, set_list, clear_list);
  end
  reg_expect(DEQ_CREDIT_ERR, 0);
endtask

// ==========================================================================
// Lower credit limit on an enabled port
// ==========================================================================

task automatic rr_wait_held(input int port, input int beats);
  longint start = cycle;
  while (mac_held[port] != beats && cycle - start < 20000) @(posedge clk);
  if (mac_held[port] != beats) begin
    tb_error($sformatf("reg_races: port %0d holds %0d beats in its MAC FIFO, expected %0d", port,
                       mac_held[port], beats));
  end
  repeat (16) @(posedge clk);
endtask

task automatic rr_set_limit(input int port, input int limit);
  reg_write(DEQ_PORT_CTRL + 4 * port, 1 | (limit << 8));
endtask

// The count at rest is the limit less the beats held in the MAC FIFO, and a
// limit write clamps it without a credit error
task automatic rr_credit_limit_at_rest();
  int port  = RR_CL_PORT;
  int queue = 512 * port + 2;
  int held  = 20;
  int limits[4] = '{16, 12, 8, 1};
  int count;

  enable_port(port, 10000, 32);
  mac_mbps[port] = 0;
  for (int n = 0; n < held; n++) send(frame_of_size(64), 3, queue, 0, 0);
  rr_wait_held(port, held);
  count = 32 - held;
  reg_expect(DEQ_CREDITS + 4 * port, count);

  foreach (limits[i]) begin
    rr_set_limit(port, limits[i]);
    if (limits[i] < count) count = limits[i];
    reg_expect(DEQ_CREDITS + 4 * port, count);
    reg_expect(DEQ_CREDIT_ERR, 0);
  end

  // A higher limit on an enabled port loads nothing. The held beats return,
  // the count stops at the limit and the returns beyond it are errors.
  rr_set_limit(port, 16);
  reg_expect(DEQ_CREDITS + 4 * port, count);
  mac_mbps[port] = 10000;
  rr_wait_held(port, 0);
  reg_expect(DEQ_CREDITS + 4 * port, count + held > 16 ? 16 : count + held);
  reg_expect(DEQ_CREDIT_ERR, count + held > 16 ? 1 << port : 0);
  reg_write(DEQ_CREDIT_ERR, 1 << port);

  // The port now keeps at most 16 beats ahead of its MAC
  port_limit[port] = 16;
  mac_mbps[port]   = 0;
  for (int n = 0; n < 24; n++) send(frame_of_size(64), 3, queue, 0, 0);
  rr_wait_held(port, 16);
  mac_mbps[port] = 10000;
  wait_drain();
  reg_expect(DEQ_CREDITS + 4 * port, 16);
  disable_port(port);
endtask

// Under traffic the limit falls from 32 to 4 at a random point, with the MAC
// at 10, 40 or 100 Gb/s so that the count is near zero, in between or near
// the limit. Each beat out of the count at the clamp comes back, and the
// count stays at the new limit, so a return beyond it is certain when a
// beat was held in the MAC FIFO throughout the access.
task automatic rr_credit_limit_traffic();
  int port  = RR_CL_PORT;
  int queue = 512 * port + 2;
  int sizes[3] = '{64, 1518, 65};
  int rates[3] = '{10000, 40000, 100000};
  int data;

  for (int trial = 0; trial < RR_CL_TRIALS; trial++) begin
    int     least_held = 1 << 30;
    int     count_seen;
    bit     writing;
    enable_port(port, rates[trial % 3], 32);
    port_limit[port] = 32;
    for (int n = 0; n < 80; n++) send(frame_of_size(sizes[n % 3]), 7, queue + n % 3, 0, 0);
    repeat ($urandom_range(80, 300) * 100000 / rates[trial % 3]) @(posedge clk);
    reg_peek(DEQ_CREDITS + 4 * port, count_seen);
    writing = 1;
    fork
      begin
        rr_set_limit(port, 4);
        writing = 0;
      end
      while (writing) begin
        if (mac_held[port] < least_held) least_held = mac_held[port];
        @(posedge clk);
      end
    join
    wait_drain();
    reg_expect(DEQ_CREDITS + 4 * port, 4);
    reg_peek(DEQ_CREDIT_ERR, data);
    $display("[%0d] reg_races limit trial %0d: MAC at %0d Mb/s, count %0d before the write, at least %0d beats held during it, CREDIT_ERR bit %0d",
             cycle, trial, rates[trial % 3], count_seen, least_held, data[port]);
    if (least_held > 0 && !data[port]) begin
      tb_error($sformatf("reg_races limit trial %0d: no credit error after a clamp with %0d beats held",
                         trial, least_held));
    end
    reg_write(DEQ_CREDIT_ERR, 1 << port);

    // Four beats at most ahead of the MAC from now on
    port_limit[port] = 4;
    mac_mbps[port]   = 0;
    for (int n = 0; n < 6; n++) send(frame_of_size(64), 7, queue, 0, 0);
    rr_wait_held(port, 4);
    mac_mbps[port] = 10000;
    wait_drain();
    disable_port(port);
  end
endtask

task automatic test_reg_races();
  rr_lfsr_races();
  rr_hwm_races();
  rr_credit_err_races();
  rr_credit_limit_at_rest();
  rr_credit_limit_traffic();
  drain_and_check();
endtask
