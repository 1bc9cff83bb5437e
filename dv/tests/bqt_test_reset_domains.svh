// ============================================================================
// bqt_test_reset_domains.svh
// Core and APB resets alone under traffic
// ============================================================================

typedef struct {
  int    addr;
  int    value;
  int    initial_value;
  string name;
} reset_entry_t;

reset_entry_t reset_table[$];
bit           reset_traffic_on;

task automatic reset_entry(input int addr, input int value, input int reset_value, input string name);
  reset_entry_t entry;
  entry.addr  = addr;
  entry.value = value;
  entry.initial_value = reset_value;
  entry.name  = name;
  reset_table.push_back(entry);
endtask

// Registers given other values before the resets, with their reset values
task automatic reset_table_fill();
  reset_table.delete();
  reset_entry(ADM_LOSSLESS, 'h55, 0, "LOSSLESS");
  reset_entry(ADM_SHARED_LIM, 13000, 14336, "SHARED_LIMIT");
  reset_entry(ADM_EXPRESS_LIM, 1800, 2048, "EXPRESS_LIMIT");
  reset_entry(ADM_EXPRESS_MAX, 1600, 2048, "EXPRESS_MAX_LEN");
  reset_entry(ADM_PORT_MAX + 4 * 9, 4000, 9216, "PORT_MAX_LEN[9]");
  reset_entry(ADM_PAIR + 16 * 21 + 'h0, 300, 'h7FFF, "XOFF_THRESH[21]");
  reset_entry(ADM_PAIR + 16 * 21 + 'h4, 200, 0, "XON_THRESH[21]");
  reset_entry(ADM_PAIR + 16 * 21 + 'h8, 400, 0, "HEADROOM[21]");
  reset_entry(ADM_WRED + 64 * 2 + 16 * 1 + 'h0, 100, 'h7FFF, "WRED_MIN[2][1]");
  reset_entry(ADM_WRED + 64 * 2 + 16 * 1 + 'h4, 900, 'h7FFF, "WRED_MAX[2][1]");
  reset_entry(ADM_WRED + 64 * 2 + 16 * 1 + 'h8, 'h0123_4567, 0, "WRED_SLOPE[2][1]");
  reset_entry(ADM_WRED + 64 * 2 + 'h30, 5, 0, "WRED_WEIGHT[2]");
  reset_entry(ADM_QCFG + 4 * 8100, 1 | (3 << 1) | (2 << 5) | (1 << 9), 'h11, "QCFG[8100]");
  reset_entry(SCH_PRIO_MAP, 'hFA_C681, 'hFA_C688, "PRIO_MAP");
  reset_entry(SCH_PORT_SITES + 4 * 15, 240 | (254 << 8), 240 | (255 << 8), "PORT_SITES[15]");
  reset_entry(SCH_SITE_SVCS + 4 * 250, 1000 | (1002 << 16), 1000 | (1003 << 16), "SITE_SERVICES[250]");
  reset_entry(SCH_SITE_QUANT + 4 * 250, 3000, 9216, "SITE_QUANTUM[250]");
  reset_entry(SCH_SVC_PARENT + 4 * 1003, 251, 250, "SERVICE_PARENT[1003]");
  reset_entry(SCH_SVC_QUANT + 4 * 1001, 5000, 9216, "SERVICE_QUANTUM[1001]");
  reset_entry(SCH_QUEUE_QUANT + 4 * (8 * 1001 + 3), 7000, 9216, "QUEUE_QUANTUM[8011]");
  reset_entry(SHP_NODE + 16 * 1290 + 'h0, 12345678, 0, "CIR_RATE[1290]");
  reset_entry(SHP_NODE + 16 * 1290 + 'h4, 2000, 0, "CIR_BURST[1290]");
  reset_entry(SHP_NODE + 16 * 1290 + 'h8, 23456789, -1, "PIR_RATE[1290]");
  reset_entry(SHP_NODE + 16 * 1290 + 'hC, 3000, 16383, "PIR_BURST[1290]");
  reset_entry(SHP_XCAP + 16 * 14, 1000000, -1, "XCAP_RATE[14]");
  reset_entry(SHP_XCAP + 16 * 14 + 4, 5000, 16383, "XCAP_BURST[14]");
  reset_entry(SHP_OVERHEAD + 4 * 14, 24, 20, "OVERHEAD[14]");
  reset_entry(DEQ_PORT_CTRL + 4 * 14, 1 | (40 << 8), 'h2000, "PORT_CTRL[14]");
endtask

// Read-only state that a core reset returns to its reset value
localparam int RESET_STATE_COUNT = 20;

int reset_state_addr[RESET_STATE_COUNT] = '{
    REG_FREE_CELLS, ADM_SHARED_USED, ADM_HEAD_USED, ADM_EXPR_USED, SCH_VMISS, DEQ_CREDIT_ERR,
    ADM_LFSR, REG_DROP_COUNT + 8 * 3, REG_PORT_STATS, REG_PORT_STATS + 8, REG_PORT_STATS + 32 + 16,
    QSTAT + 32 * 2, QSTAT + 32 * 2 + 16, ADM_PAIR + 'hC, ADM_PAIR_STATS, ADM_PAIR_STATS + 4,
    SHP_LEVEL + 4, SHP_LEVEL, SHP_LEVEL + 16 * 300 + 4, SHP_LEVEL + 'h6000};
int reset_state_value[RESET_STATE_COUNT] = '{
    16384, 0, 0, 0, 0, 0,
    1, 0, 0, 0, 0,
    0, 0, 0, 0, 0,
    16383, 0, 16383, 16383};

task automatic reset_state_check(input string when);
  int data;
  for (int i = 0; i < RESET_STATE_COUNT; i++) begin
    reg_peek(reset_state_addr[i], data);
    if (data != reset_state_value[i]) begin
      tb_error($sformatf("%s: register %05h reads %0d, reset value %0d", when, reset_state_addr[i],
                         data, reset_state_value[i]));
    end
  end
  for (int p = 0; p < PORTS; p++) begin
    reg_peek(DEQ_PORT_CTRL + 4 * p, data);
    if (data != 'h2000) tb_error($sformatf("%s: PORT_CTRL[%0d] reads %08h, port not disabled", when, p, data));
    reg_peek(DEQ_CREDITS + 4 * p, data);
    if (data != 0) tb_error($sformatf("%s: CREDITS[%0d] reads %0d", when, p, data));
  end
endtask

task automatic reset_config_check(input string when, input bit expect_reset);
  int data;
  foreach (reset_table[i]) begin
    int want = expect_reset ? reset_table[i].initial_value : reset_table[i].value;
    reg_peek(reset_table[i].addr, data);
    if (data != want) begin
      tb_error($sformatf("%s: %s reads %08h, expected %08h", when, reset_table[i].name, data, want));
    end
  end
endtask

// ==========================================================================
// APB accesses placed against a reset edge
// ==========================================================================

// Called between pclk edges, so the setup phase is sampled at the next edge
task automatic apb_now(input bit write, input int addr, input int wdata, output int rdata,
                       output bit error);
  int waited = 0;
  apb_busy = 1;
  psel     = 1'b1;
  penable  = 1'b0;
  pwrite   = write;
  paddr    = addr[CSR_ADDR_W-1:0];
  pwdata   = wdata;
  @(posedge pclk);
  penable <= 1'b1;
  do begin
    @(posedge pclk);
    waited++;
  end while (pready !== 1'b1 && waited < APB_GIVE_UP);
  if (pready !== 1'b1) tb_error($sformatf("APB access to %05h never completed", addr));
  rdata   = prdata;
  error   = pslverr === 1'b1;
  psel    <= 1'b0;
  penable <= 1'b0;
  apb_busy = 0;
endtask

// The master drops a write in flight as presetn asserts, holds another access
// open through the reset and starts a read in the first cycle after it
task automatic apb_reset_in_flight(input int addr, input int wdata, input int cycles,
                                   output int rdata, output bit error);
  int accepted = 0;
  while (apb_busy) @(posedge pclk);
  apb_busy = 1;
  @(posedge pclk);
  psel    <= 1'b1;
  penable <= 1'b0;
  pwrite  <= 1'b1;
  paddr   <= addr[CSR_ADDR_W-1:0];
  pwdata  <= wdata;
  @(posedge pclk);
  penable <= 1'b1;
  @(posedge pclk);
  if (pready === 1'b1) tb_error("core write completed in its first access cycle, nothing was in flight");

  @(negedge pclk);
  presetn = 1'b0;
  psel    = 1'b0;
  penable = 1'b0;
  @(negedge pclk);
  psel    = 1'b1;
  pwrite  = 1'b0;
  paddr   = REG_ID;
  @(posedge pclk);
  penable <= 1'b1;
  repeat (cycles) begin
    @(posedge pclk);
    if (pready === 1'b1) accepted++;
  end
  if (accepted != 0) tb_error($sformatf("APB completed %0d transfers while presetn was asserted", accepted));
  @(negedge pclk);
  psel    = 1'b0;
  penable = 1'b0;
  @(negedge pclk);

  presetn = 1'b1;
  apb_now(1'b0, REG_ID, 0, rdata, error);
endtask

// ==========================================================================
// Traffic
// ==========================================================================

task automatic reset_domains_traffic();
  while (reset_traffic_on) begin
    if (upstream_frames() < 16) begin
      int port = $urandom_range(3);
      if ($urandom_range(24) == 0) send(make_frame(0, 1518), 15, EXPRESS_BASE + port, 7, 0);
      send(make_frame(0, 1518), $urandom_range(14), 512 * port + 8 * $urandom_range(63) + $urandom_range(7),
           $urandom_range(7), $urandom_range(2));
    end
    @(posedge clk);
  end
endtask

function automatic longint egress_beats_total();
  longint total = 0;
  for (int p = 0; p < PORTS; p++) total += port_bytes_out[p];
  return total;
endfunction

// ==========================================================================
// Test
// ==========================================================================

task automatic test_reset_domains();
  int     speeds[4] = '{25000, 10000, 10000, 25000};
  int     data;
  bit     error;
  bit     timed_out;
  longint earlier;
  longint release_cycle;
  longint ready_cycle;
  longint last_not_ready;
  longint first_tready;
  int     polls;
  int     sweep_errors;

  track_on = 1;
  reset_table_fill();
  foreach (reset_table[i]) reg_write(reset_table[i].addr, reset_table[i].value);
  reg_write(REG_SCRATCH, 'h1357_9BDF);
  for (int p = 0; p < 4; p++) enable_port(p, speeds[p]);
  reset_traffic_on = 1;
  fork
    reset_domains_traffic();
  join_none
  repeat (5000) @(posedge clk);

  // APB reset with a core write in flight
  earlier = egress_beats_total();
  apb_reset_in_flight(ADM_QCFG + 4 * 8001, 1 | (4 << 1), 6, data, error);
  if (error || data != 'h4251_5415) begin
    tb_error($sformatf("first access after the APB reset: ID %08h, pslverr %0d", data, error));
  end
  reg_peek(ADM_QCFG + 4 * 8001, data);
  if (data != 'h11 && data != (1 | (4 << 1))) begin
    tb_error($sformatf("QCFG[8001] written across the APB reset reads %08h", data));
  end
  reg_write(ADM_QCFG + 4 * 8001, data);
  reg_peek(REG_SCRATCH, data);
  if (data != 0) tb_error($sformatf("SCRATCH reads %08h after the APB reset", data));
  reg_write(REG_SCRATCH, 'h2468_ACE0);
  reset_config_check("after the APB reset", 1'b0);
  repeat (2000) @(posedge clk);
  if (egress_beats_total() == earlier) tb_error("no traffic left the block across the APB reset");
  $display("[%0d] resets: APB reset done, %0d bytes left meanwhile", cycle, egress_beats_total() - earlier);

  // Core reset with a core read in flight, then checks while it is held
  ingress_hold = 1;
  fork
    begin
      bit in_flight_error;
      int in_flight_data;
      apb_access(1'b0, REG_FREE_CELLS, 0, in_flight_data, in_flight_error, timed_out);
      if (rst_n == 1'b0 && !in_flight_error) begin
        tb_error("core access in flight at the core reset completed without pslverr");
      end
    end
    begin
      repeat (2) @(posedge pclk);
      core_reset(3000);
      release_cycle = cycle;
    end
    begin
      wait (rst_n == 1'b0);
      while (apb_busy) @(posedge pclk);
      apb_access(1'b0, REG_STATUS, 0, data, error, timed_out);
      if (error || data[0] !== 1'b0) tb_error($sformatf("STATUS %08h while the core is in reset", data));
      apb_access(1'b0, REG_ID, 0, data, error, timed_out);
      if (error || data != 'h4251_5415) tb_error("ID not readable while the core is in reset");
      apb_access(1'b0, REG_SCRATCH, 0, data, error, timed_out);
      if (error || data != 'h2468_ACE0) tb_error($sformatf("SCRATCH %08h while the core is in reset", data));
      apb_access(1'b0, ADM_SHARED_LIM, 0, data, error, timed_out);
      if (!error) tb_error("core read while the core is in reset completed without pslverr");
      apb_access(1'b1, ADM_SHARED_LIM, 5000, data, error, timed_out);
      if (!error) tb_error("core write while the core is in reset completed without pslverr");

      // First cycle after the core reset ends
      wait (rst_n == 1'b1);
      if (apb_busy) tb_error("the accesses inside the core reset outlasted it");
      while (apb_busy) @(negedge pclk);
      apb_now(1'b0, ADM_SHARED_LIM, 0, data, error);
      if (!error) tb_error("core access in the first cycle after the core reset completed without pslverr");
    end
  join

  // The model clears SCRATCH with the core, while the block keeps it in the
  // APB domain, so the model is told the value again
  void'(bqt_model_reg_write(REG_SCRATCH, 'h2468_ACE0));

  // Sweep: core accesses fail until STATUS.ready
  polls = 0;
  sweep_errors = 0;
  last_not_ready = cycle;
  first_tready = -1;
  fork
    begin
      while (first_tready < 0) begin
        @(posedge clk);
        if (s_axis_tready === 1'b1) first_tready = cycle;
      end
    end
  join_none
  do begin
    longint asked = cycle;
    apb_access(1'b0, REG_STATUS, 0, data, error, timed_out);
    if (data[0] !== 1'b1) begin
      bit core_error;
      int core_data;
      last_not_ready = asked;
      apb_access(1'b0, ADM_EXPRESS_LIM, 0, core_data, core_error, timed_out);
      apb_access(1'b0, REG_STATUS, 0, data, error, timed_out);
      if (data[0] !== 1'b1 && !core_error) sweep_errors++;
    end
    polls++;
  end while (data[0] !== 1'b1 && polls < 4000);
  ready_cycle = cycle;
  @(negedge pclk);
  apb_now(1'b0, ADM_SHARED_LIM, 0, data, error);
  if (error || data != 14336) begin
    tb_error($sformatf("first access after the sweep: SHARED_LIMIT %0d, pslverr %0d", data, error));
  end
  if (sweep_errors != 0) tb_error($sformatf("%0d core accesses during the sweep completed without pslverr", sweep_errors));
  if (first_tready >= 0 && first_tready < last_not_ready - 16) begin
    tb_error($sformatf("s_axis_tready rose at cycle %0d while STATUS.ready read clear at %0d", first_tready,
                       last_not_ready));
  end
  $display("[%0d] resets: core reset released at cycle %0d, STATUS.ready seen after %0d cycles",
           cycle, release_cycle, ready_cycle - release_cycle);

  // Configuration and state back to reset values, ports disabled
  reset_config_check("after the core reset", 1'b1);
  reset_state_check("after the core reset");
  reg_peek(REG_SCRATCH, data);
  if (data != 'h2468_ACE0) tb_error($sformatf("SCRATCH %08h changed by the core reset", data));

  // Buffered traffic was discarded and disabled ports start nothing
  for (int p = 0; p < PORTS; p++) open_frame[p] = 0;
  earlier = egress_beats_total();
  ingress_hold = 0;
  repeat (4000) @(posedge clk);
  if (m_axis_tvalid === 1'b1 || egress_beats_total() != earlier) begin
    tb_error("egress carried a frame with every port disabled after the core reset");
  end
  for (int p = 0; p < 4; p++) enable_port(p, speeds[p]);
  repeat (20_000) @(posedge clk);

  reset_traffic_on = 0;
  drain_and_check();
endtask
