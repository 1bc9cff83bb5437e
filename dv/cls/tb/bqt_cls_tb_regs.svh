// ============================================================================
// bqt_cls_tb_regs.svh
// APB master, register helpers and resets
// ============================================================================

// ============================================================================
// APB master
// ============================================================================

localparam int APB_GIVE_UP = 4000;

bit                  apb_busy;
bit                  apb_trace;
bit                  apb_unbounded;
realtime             apb_done_time;
int                  apb_bound_core = 96;
int                  apb_bound_pclk = 8;
int unsigned         scratch_value;
longint              apb_accesses;
realtime             apb_worst;
bit                  apb_random_strb;
bit                  apb_chain;

// pstrb is ignored by the design, so writes may drive any value on it
initial apb_random_strb = $test$plusargs("APB_RANDOM_STRB");

// An APB reset ends the transfer in flight, as it would in the master.
// With apb_chain set, the setup phase is driven at once, so that it follows
// the previous access or a reset release with no idle pclk cycle.
task automatic apb_access(input bit write, input int addr, input int wdata, output int rdata,
                          output bit error, output bit timed_out);
  realtime start;
  realtime bound;
  int      waited;
  while (apb_busy || !presetn) @(posedge pclk);
  apb_busy = 1;
  if (!apb_chain) @(posedge pclk);

  // A chained setup waits 1 ps for the closing writes of the access before
  // it, and still comes before the next pclk edge. Within one time step of a
  // task, the coverage simulator keeps only the first of two non-blocking
  // writes to a variable, which would leave psel low.
  if (apb_chain && apb_done_time == $realtime) #1ps;
  apb_chain = 0;
  start   = $realtime;
  psel    <= 1'b1;
  penable <= 1'b0;
  pwrite  <= write;
  paddr   <= addr[CSR_ADDR_W-1:0];
  pwdata  <= write ? wdata : $urandom;
  pstrb   <= !write ? 4'h0 : apb_random_strb ? 4'($urandom) : 4'hF;
  pprot   <= 3'($urandom);
  @(posedge pclk);
  penable <= 1'b1;
  waited = 0;
  do begin
    @(posedge pclk);
    waited++;
  end while (pready !== 1'b1 && waited < APB_GIVE_UP && presetn);
  timed_out = pready !== 1'b1 || !presetn;
  rdata     = prdata;
  error     = pslverr === 1'b1;
  if (apb_trace) begin
    $display("[%0d] APB %s %05h %08h pslverr %0b%s", cycle, write ? "write" : "read ", addr,
             write ? wdata : rdata, error, timed_out ? " cut off" : "");
  end
  apb_done_time = $realtime;
  psel          <= 1'b0;
  penable       <= 1'b0;
  bound = (apb_bound_pclk * 2 * apb_half) + apb_bound_core * CORE_PERIOD * 1ps;
  if (!timed_out) begin
    apb_accesses++;
    if ($realtime - start > apb_worst) apb_worst = $realtime - start;
    if (!apb_unbounded && $realtime - start > bound) begin
      tb_error($sformatf("APB access to %05h took %0t, bound %0t", addr, $realtime - start, bound));
    end
    apb_unbounded = 0;
  end
  if (timed_out && presetn) tb_error($sformatf("APB access to %05h never completed", addr));
  apb_busy = 0;
endtask

// Expected pslverr of a core access from what is known of the core: 1 or 0,
// or 2 while either answer is right
function automatic int core_error_expected();
  case (core_state)
    CORE_RESET:  return 1;
    CORE_UNSURE: return 2;
    default:     return 0;
  endcase
endfunction

// A completed write without pslverr goes to the model
task automatic reg_write(input int addr, input int data);
  int rdata;
  bit error;
  bit timed_out;
  int want;
  apb_access(1'b1, addr, data, rdata, error, timed_out);
  if (timed_out) return;
  if (!reg_writable(CFG, addr)) want = 1;
  else if (reg_apb_side(addr)) want = 0;
  else want = core_error_expected();
  if (want != 2 && int'(error) != want) begin
    tb_error($sformatf("APB write %05h = %08h: pslverr %0d, expected %0d", addr, data, error, want));
  end
  if (error) return;
  if (addr == REG_SCRATCH) begin
    scratch_value = data;
  end else if (branches.size() != 0) begin
    foreach (branches[i]) begin
      bqt_cls_model_restore(branches[i].handle);
      bqt_cls_model_write(addr, data);
      branches[i].handle = bqt_cls_model_save();
    end
  end else begin
    bqt_cls_model_write(addr, data);
  end
endtask

// A read is predicted by the model once it has completed. Reads without
// compare still reach the model, which follows the counters' captured words.
task automatic reg_access_read(input int addr, output int data, input bit compare);
  bit          error;
  bit          timed_out;
  int          want;
  int          known;
  int unsigned predicted;
  apb_access(1'b0, addr, 0, data, error, timed_out);
  if (timed_out) return;
  if (reg_apb_side(addr)) begin
    if (error) tb_error($sformatf("APB read %05h: pslverr", addr));
    if (addr == REG_ID && data != CLS_ID_VALUE) tb_error($sformatf("ID reads %08h", data));
    if (addr == REG_SCRATCH && data != scratch_value) begin
      tb_error($sformatf("SCRATCH reads %08h, expected %08h", data, scratch_value));
    end
    if (addr == REG_STATUS && (data >> 1) != 0) tb_error($sformatf("STATUS reads %08h", data));
    if (addr == REG_STATUS && core_state == CORE_RESET && data[0]) begin
      tb_error("STATUS.ready set while the core is in reset");
    end
    if (addr == REG_STATUS && core_state == CORE_READY && !data[0]) begin
      tb_error("STATUS.ready clear after the core was ready");
    end
    return;
  end
  want = core_error_expected();
  if (want == 1 || (want == 2 && error)) begin
    if (!error) tb_error($sformatf("APB read %05h completed without pslverr while the core is in reset", addr));
    else if (data != 0) tb_error($sformatf("APB read %05h with pslverr returned %08h", addr, data));
    return;
  end
  // While a raced write has open branches the model has no one state
  if (branches.size() != 0) compare = 0;
  known = bqt_cls_model_read(addr, predicted);
  if (known == 0) begin
    if (!error) tb_error($sformatf("APB read of unmapped %05h completed without pslverr", addr));
    return;
  end
  if (error) begin
    tb_error($sformatf("APB read %05h: pslverr", addr));
    return;
  end
  if (compare && known == 1 && data != predicted) begin
    tb_error($sformatf("register %05h reads %08h, model %08h", addr, data, predicted));
  end
  if (compare && known == 2 && unsigned'(data) < predicted) begin
    tb_error($sformatf("register %05h reads %08h, below the model's %08h", addr, data, predicted));
  end
endtask

task automatic reg_read(input int addr, output int data);
  reg_access_read(addr, data, 1'b1);
endtask

task automatic reg_peek(input int addr, output int data);
  reg_access_read(addr, data, 1'b0);
endtask

task automatic reg_check(input int addr);
  int data;
  reg_access_read(addr, data, 1'b1);
endtask

// ============================================================================
// Configuration
// ============================================================================

bit services_used[int];

task automatic set_port(input int port, input int key_mode, input bit miss_drop, input bit pfc_dscp,
                        input int default_prio, input int default_service);
  reg_write(reg_port_ctrl(port), port_ctrl_word(key_mode, miss_drop, pfc_dscp, default_prio,
                                                default_service));
  services_used[default_service] = 1;
endtask

// DSCP to priority of one port, from a 64-entry table
task automatic set_port_dscp(input int port, input int prio_of[64]);
  for (int word = 0; word < 8; word++) begin
    int value = 0;
    for (int i = 0; i < 8; i++) value |= (prio_of[8 * word + i] & 7) << (4 * i);
    reg_write(reg_port_dscp(port, word), value);
  end
endtask

task automatic set_service(input int service, input bit enable, input int trust, input int cos_map,
                           input bit color_aware, input bit red_drop, input int default_class,
                           input int express_port = 0, input int ptp_mask = 0);
  reg_write(reg_service(service), service_word(enable, trust, cos_map, color_aware, red_drop,
                                               default_class, express_port, ptp_mask));
  services_used[service] = 1;
endtask

task automatic set_cos(input int map, input int index, input int class_id, input int color);
  reg_write(reg_cos(map, index), (class_id & 7) | ((color & 3) << 3));
endtask

// Every entry of one map, class and color drawn from the entry's index
task automatic set_cos_map(input int map, input int class_shift, input bit random_colors);
  for (int i = 0; i < COS_ENTRIES; i++) begin
    int value = i;
    if (i >= COS_DSCP_BASE && i < COS_TC_BASE) value = i - COS_DSCP_BASE;
    if (i >= COS_TC_BASE) value = i - COS_TC_BASE;
    set_cos(map, i, value >> class_shift, random_colors ? $urandom_range(3) : 0);
  end
endtask

task automatic set_flow(input int entry, input bit valid, input bit [KEY_W-1:0] key, input int service);
  reg_write(reg_flow_service(entry), service);
  reg_write(reg_flow_key(entry), (int'(valid) << 31) | int'(key));
  if (valid) services_used[service] = 1;
endtask

task automatic set_profile(input int profile, input longint unsigned cir, input longint unsigned pir,
                           input int cbs, input int pbs, input int adjust = 0);
  reg_write(reg_profile(profile, 0), int'(cir));
  reg_write(reg_profile(profile, 1), int'(pir));
  reg_write(reg_profile(profile, 2), cbs);
  reg_write(reg_profile(profile, 3), (pbs & 'h1F_FFFF) | ((adjust & 'hFF) << 24));
endtask

task automatic set_profile_mbps(input int profile, input real cir_mbps, input real pir_mbps,
                                input int cbs, input int pbs, input int adjust = 0);
  set_profile(profile, rate_of_mbps(cir_mbps), rate_of_mbps(pir_mbps), cbs, pbs, adjust);
endtask

task automatic set_spolicer(input int service, input int profile);
  reg_write(reg_spolicer(service), profile);
endtask

task automatic set_cpolicer(input int queue, input int profile);
  reg_write(reg_cpolicer(queue), profile);
endtask

// ============================================================================
// Counters
// ============================================================================

task automatic check_port_counters();
  for (int p = 0; p < PORTS; p++) begin
    for (int k = 0; k < PORT_WORDS; k++) reg_check(reg_port_count(p, k));
  end
endtask

task automatic check_service_counters();
  foreach (services_used[s]) begin
    foreach (SVC_WORDS[k]) reg_check(reg_svc_count(s, SVC_WORDS[k]));
  end
endtask

task automatic check_counters();
  check_port_counters();
  check_service_counters();
endtask

// ============================================================================
// Resets
// ============================================================================

realtime core_reset_time;

// The model takes the sizes of the configuration under test
task automatic model_reset();
  if (bqt_cls_model_configure(CFG.ports, CFG.services, CFG.flow_sets, CFG.profiles, CFG.cos_maps,
                              CFG.buffer_beats, CFG.records, CFG.max_frame_bytes) != 0) begin
    $fatal(1, "the model refused the configuration");
  end
endtask
longint  release_cycle;
longint  ready_cycle;
bit      ready_seen;

// The end of the post-reset sweep shows as the first rise of s_axis_tready
always @(posedge clk) begin
  if (!rst_n) begin
    ready_seen <= 1'b0;
  end else if (!ready_seen && s_axis_tready === 1'b1) begin
    ready_seen  <= 1'b1;
    ready_cycle <= cycle;
  end
end

// Polls run back to back. A core register given as next_read is read in
// the pclk cycle after the poll that first saw STATUS.ready.
task automatic wait_core_ready(input int polls_max = 6000, input int next_read = -1);
  int status;
  int data;
  int polls = 0;
  do begin
    apb_chain = polls != 0;
    reg_peek(REG_STATUS, status);
    polls++;
  end while (status[0] !== 1'b1 && polls < polls_max);
  if (status[0] !== 1'b1) begin
    tb_error("STATUS.ready never set after reset");
    finish_test();
  end
  core_state = CORE_READY;
  if (next_read < 0) return;
  apb_chain = 1;
  reg_read(next_read, data);
endtask

// Frames in the design and the one on the wires are lost with the core. The
// frame in progress on s_axis starts again from its SOP.
int cut_frames;

task automatic flush_frames();
  if (current != null) begin
    current.offer_cycle = -1;
    upstream[current.port].push_front(current);
    current = null;
  end
  if (out_frame != null) cut_frames++;
  expected.delete();
  latency_qualified.delete();
  drops_ahead.delete();
  drops_since_kept = 0;
  drops_unknown    = 0;
  out_frame = null;
  out_beat  = 0;
  sop_seen  = 0;
endtask

task automatic core_reset_assert();
  @(negedge clk);
  rst_n           = 1'b0;
  core_state      = CORE_RESET;
  core_reset_time = $realtime;
  flush_frames();
  model_reset();
  services_used.delete();
endtask

task automatic core_reset_release();
  @(negedge clk);
  rst_n         = 1'b1;
  core_state    = CORE_UNSURE;
  release_cycle = cycle;
endtask

task automatic core_reset(input int cycles = 20);
  core_reset_assert();
  repeat (cycles) @(posedge clk);
  core_reset_release();
endtask

// The first access after an APB reset that cut one off may wait for it to
// finish in the core, so it is exempt from the access bound. STATUS.ready
// restarts from zero with the APB domain, so either answer to a core access
// is right until STATUS shows ready again.
task automatic apb_reset(input int cycles = 4);
  @(negedge pclk);
  if (apb_busy) apb_unbounded = 1;
  presetn       = 1'b0;
  scratch_value = 0;
  if (core_state == CORE_READY) core_state = CORE_UNSURE;
  bqt_cls_model_write(REG_SCRATCH, 0);
  repeat (cycles) @(posedge pclk);
  @(negedge pclk);
  presetn = 1'b1;
endtask

// Both resets fall after time zero so that asynchronous resets see an edge
task automatic power_on();
  #100ps;
  rst_n   = 1'b0;
  presetn = 1'b0;
  model_reset();
  repeat (20) @(posedge clk);
  fork
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
    begin
      @(negedge pclk);
      presetn = 1'b1;
    end
  join
  core_state    = CORE_UNSURE;
  last_progress = cycle;
  release_cycle = cycle;
endtask
