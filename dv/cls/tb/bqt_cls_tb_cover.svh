// ============================================================================
// bqt_cls_tb_cover.svh
// Classifier cover points of the test plan
// ============================================================================

// Every cover property is a single-cycle expression over flags that the
// blocks below register, because Verilator counts no hit of a property that
// spans cycles. A flag is set in the cycle after its event.

localparam int COVER_WIRE_PORTS  = 1 << PORT_W;
localparam int COVER_TABLE_SPAN  = HDR_LATENCY + PARSE_LATENCY + LOOKUP_LATENCY;
localparam int COVER_POLICE_SPAN = 16;
localparam int COVER_BYPASS_SPAN = 10;

// ============================================================================
// Decisions
// ============================================================================

int cover_reason;
int cover_color;
bit cover_express;

covergroup bqt_cls_cov_reason;
  cp_reason: coverpoint cover_reason {
    bins kept    = {0};
    bins error   = {1};
    bins long    = {2};
    bins keep    = {3};
    bins runt    = {4};
    bins miss    = {5};
    bins service = {6};
    bins red     = {7};
  }
endgroup

covergroup bqt_cls_cov_kept;
  cp_color: coverpoint cover_color {
    bins green  = {0};
    bins yellow = {1};
    bins red    = {2};
  }
  cp_queue: coverpoint cover_express {
    bins regular = {0};
    bins express = {1};
  }
endgroup

bqt_cls_cov_reason cover_reasons = new();
bqt_cls_cov_kept   cover_kept    = new();

always @(posedge clk) begin
  if (rst_n && u_dut.port_stat.valid === 1'b1) begin
    cover_reason = int'(u_dut.port_stat.reason);
    cover_reasons.sample();
  end
  if (rst_n && u_dut.decision.valid === 1'b1 && u_dut.decision.keep === 1'b1) begin
    automatic bqt_pkg::bqt_tuser_in_t tuser = u_dut.decision.tuser;
    cover_color   = int'(tuser.color);
    cover_express = int'(tuser.qid) >= QID_EXPRESS;
    cover_kept.sample();
  end
end

// ============================================================================
// Lookup tables
// ============================================================================

// Frames of each port between the header and the lookup result, which is
// when a frame reads PORT_CTRL and PORT_DSCP
int cover_in_lookup[COVER_WIRE_PORTS];

// Last lookup read and last write of each table: flow, service, CoS
typedef struct {
  longint read_cycle;
  int     read_addr;
  longint write_cycle;
  int     write_addr;
} cover_table_t;

cover_table_t cover_tables[3];

bit cover_port_ctrl_write;
bit cover_port_dscp_write;
bit cover_table_write[3];
bit cover_flow_write_beside_lookup;
bit cover_flow_service_staged;
bit cover_table_access_waits;

function automatic bit cover_in_range(int addr, int base, int bytes);
  return addr >= base && addr < base + bytes;
endfunction

// A lookup read and a write of one entry within the window of a frame, in
// either order
function automatic bit cover_table_race(inout cover_table_t state, input bit read, input int read_addr,
                                        input bit write, input int write_addr);
  bit hit = 0;
  if (read && state.write_cycle >= 0 && read_addr == state.write_addr &&
      cycle - state.write_cycle <= COVER_TABLE_SPAN) begin
    hit = 1;
  end
  if (write && state.read_cycle >= 0 && write_addr == state.read_addr &&
      cycle - state.read_cycle <= COVER_TABLE_SPAN) begin
    hit = 1;
  end
  if (read) begin
    state.read_cycle = cycle;
    state.read_addr  = read_addr;
  end
  if (write) begin
    state.write_cycle = cycle;
    state.write_addr  = write_addr;
  end
  return hit;
endfunction

initial foreach (cover_tables[i]) cover_tables[i] = '{-1, 0, -1, 0};

always @(posedge clk) begin
  bit                 write_done;
  int                 addr;
  bit                 frames_in_lookup;
  logic               lookup_reads[3];
  automatic bit       ctrl_write     = 0;
  automatic bit       dscp_write     = 0;
  automatic bit       table_write[3] = '{default: 1'b0};
  automatic bit       beside         = 0;
  automatic bit       staged         = 0;
  automatic bit       waits          = 0;
  automatic int       ctrl_base      = reg_port_ctrl(0);
  automatic int       dscp_base      = reg_port_dscp(0, 0);
  automatic int       cos_base       = reg_cos(0, 0);
  automatic int       service_base   = reg_service(0);
  automatic int       flow_base      = reg_flow_service(0);

  if (!rst_n) begin
    foreach (cover_in_lookup[p]) cover_in_lookup[p] = 0;
  end else begin
    if (u_dut.hdr.valid === 1'b1) cover_in_lookup[u_dut.hdr.frame.port]++;
    if (u_dut.classified.valid === 1'b1) cover_in_lookup[u_dut.classified.frame.port]--;
    frames_in_lookup = 0;
    foreach (cover_in_lookup[p]) if (cover_in_lookup[p] != 0) frames_in_lookup = 1;

    // Port settings are flops, read as a frame enters the lookup
    write_done = u_dut.lookup_csr_rsp.done === 1'b1 && u_dut.lookup_csr_req.write === 1'b1;
    addr       = int'(u_dut.lookup_csr_req.addr);
    if (write_done && cover_in_range(addr, ctrl_base, 4 * COVER_WIRE_PORTS)) begin
      ctrl_write = cover_in_lookup[(addr - ctrl_base) / 4] != 0;
    end
    if (write_done && cover_in_range(addr, dscp_base, 32 * COVER_WIRE_PORTS)) begin
      dscp_write = cover_in_lookup[(addr - dscp_base) / 32] != 0;
    end
    staged = write_done && frames_in_lookup && addr >= flow_base && addr % 8 == 0;

    // Tables in RAM
    table_write[0] = cover_table_race(cover_tables[0], u_dut.u_lookup.u_flow.lookup_read,
                                      int'(u_dut.u_lookup.u_flow.lookup_addr),
                                      u_dut.u_lookup.u_flow.access_write,
                                      int'(u_dut.u_lookup.u_flow.access_addr));
    table_write[1] = cover_table_race(cover_tables[1], u_dut.u_lookup.u_service.lookup_read,
                                      int'(u_dut.u_lookup.u_service.lookup_addr),
                                      u_dut.u_lookup.u_service.access_write,
                                      int'(u_dut.u_lookup.u_service.access_addr));
    table_write[2] = cover_table_race(cover_tables[2], u_dut.u_lookup.u_cos.lookup_read,
                                      int'(u_dut.u_lookup.u_cos.lookup_addr),
                                      u_dut.u_lookup.u_cos.access_write,
                                      int'(u_dut.u_lookup.u_cos.access_addr));

    // The table cycle that a set's lookup leaves free takes a write of
    // that set
    beside = u_dut.u_lookup.u_flow.access_write && cover_tables[0].read_cycle == cycle - 1 &&
        cover_tables[0].read_addr == int'(u_dut.u_lookup.u_flow.access_addr);

    // A register access to a table held back by a lookup read of it
    lookup_reads = '{u_dut.u_lookup.u_flow.lookup_read, u_dut.u_lookup.u_service.lookup_read,
                     u_dut.u_lookup.u_cos.lookup_read};
    if (u_dut.lookup_csr_req.valid === 1'b1 && u_dut.lookup_csr_rsp.done !== 1'b1) begin
      waits = (addr >= flow_base && lookup_reads[0] === 1'b1) ||
          (cover_in_range(addr, service_base, 4 * CFG.services) && lookup_reads[1] === 1'b1) ||
          (cover_in_range(addr, cos_base, 4 * COS_ENTRIES * CFG.cos_maps) && lookup_reads[2] === 1'b1);
    end
  end

  cover_port_ctrl_write          <= ctrl_write;
  cover_port_dscp_write          <= dscp_write;
  cover_table_write              <= table_write;
  cover_flow_write_beside_lookup <= beside;
  cover_flow_service_staged      <= staged;
  cover_table_access_waits       <= waits;
end

bqt_cls_tb_cov_port_ctrl_write_in_window :
cover property (@(posedge clk) disable iff (!rst_n) cover_port_ctrl_write);

bqt_cls_tb_cov_port_dscp_write_in_window :
cover property (@(posedge clk) disable iff (!rst_n) cover_port_dscp_write);

bqt_cls_tb_cov_flow_write_in_window :
cover property (@(posedge clk) disable iff (!rst_n) cover_table_write[0]);

bqt_cls_tb_cov_service_write_in_window :
cover property (@(posedge clk) disable iff (!rst_n) cover_table_write[1]);

bqt_cls_tb_cov_cos_write_in_window :
cover property (@(posedge clk) disable iff (!rst_n) cover_table_write[2]);

bqt_cls_tb_cov_flow_write_beside_lookup :
cover property (@(posedge clk) disable iff (!rst_n) cover_flow_write_beside_lookup);

bqt_cls_tb_cov_flow_service_staged_in_traffic :
cover property (@(posedge clk) disable iff (!rst_n) cover_flow_service_staged);

bqt_cls_tb_cov_table_access_waits :
cover property (@(posedge clk) disable iff (!rst_n) cover_table_access_waits);

// ============================================================================
// Policers and profiles
// ============================================================================

// Last frame, sweep fill and software write of each policer, and last
// write and frame read of each profile, keyed by level (0 class, 1 service)
// and index, and each level's issues of the last two cycles
localparam int COVER_FRAME = 0;
localparam int COVER_SWEEP = 1;
localparam int COVER_WRITE = 2;

longint cover_events[3][int];
longint cover_profile_write_cycle[int];
longint cover_profile_frame_cycle[int];
bit     cover_charge_past[2][2];
int     cover_index_past[2][2];

bit cover_back_to_back[2];
bit cover_policer_write[2];
bit cover_sweep_frame[2];
bit cover_sweep_write;
bit cover_profile_frame;
bit cover_profile_sweep;
bit cover_profile_staged;

// Flags of this cycle, registered into the ones above at its end
bit cover_next_back_to_back[2];
bit cover_next_policer_write[2];
bit cover_next_sweep_frame[2];
bit cover_next_sweep_write;
bit cover_next_profile_frame;
bit cover_next_profile_sweep;

function automatic bit cover_recent(int kind, int key, int span);
  return cover_events[kind].exists(key) && cycle - cover_events[kind][key] <= span;
endfunction

function automatic bit cover_profile_recent(bit write, int key);
  if (write) return cover_profile_write_cycle.exists(key) && cycle - cover_profile_write_cycle[key] <= COVER_POLICE_SPAN;
  return cover_profile_frame_cycle.exists(key) && cycle - cover_profile_frame_cycle[key] <= COVER_POLICE_SPAN;
endfunction

// One level's frame, sweep and write events of this cycle
function automatic void cover_level(input int level, input bit slot_start, input bit issue,
                                    input bit charge, input int index, input bit sw_write,
                                    input int sw_index);
  int key       = (level << 16) | index;
  int write_key = (level << 16) | sw_index;
  if (slot_start && issue && charge) begin
    if (cover_recent(COVER_FRAME, key, 2)) cover_next_back_to_back[level] = 1;
    if (cover_recent(COVER_WRITE, key, COVER_POLICE_SPAN)) cover_next_policer_write[level] = 1;
    if (cover_recent(COVER_SWEEP, key, COVER_BYPASS_SPAN)) cover_next_sweep_frame[level] = 1;
    cover_events[COVER_FRAME][key] = cycle;
  end
  if (slot_start && issue && !charge) begin
    if (cover_recent(COVER_FRAME, key, COVER_BYPASS_SPAN)) cover_next_sweep_frame[level] = 1;
    if (cover_recent(COVER_WRITE, key, COVER_BYPASS_SPAN)) cover_next_sweep_write = 1;
    cover_events[COVER_SWEEP][key] = cycle;
  end
  if (sw_write) begin
    if (cover_recent(COVER_FRAME, write_key, COVER_POLICE_SPAN)) cover_next_policer_write[level] = 1;
    if (cover_recent(COVER_SWEEP, write_key, COVER_BYPASS_SPAN)) cover_next_sweep_write = 1;
    cover_events[COVER_WRITE][write_key] = cycle;
  end
endfunction

// One level's profile reads and writes of this cycle. A level reads the
// profile of an operation two cycles after its issue. A sweep fill after a
// write of its policer's profile and before the policer's next frame fills
// at the new values.
function automatic void cover_profiles(input int level, input bit read, input bit sw_read,
                                       input int read_profile, input bit write, input int write_profile,
                                       input bit issue, input bit charge, input int index);
  int  read_key  = (level << 16) | read_profile;
  int  write_key = (level << 16) | write_profile;
  int  policer   = (level << 16) | cover_index_past[level][1];
  if (read && !sw_read && cover_charge_past[level][1]) begin
    if (cover_profile_recent(1, read_key)) cover_next_profile_frame = 1;
    cover_profile_frame_cycle[read_key] = cycle;
  end else if (read && !sw_read && cover_profile_write_cycle.exists(read_key) &&
               cover_events[COVER_FRAME].exists(policer) &&
               cover_profile_write_cycle[read_key] > cover_events[COVER_FRAME][policer]) begin
    cover_next_profile_sweep = 1;
  end
  if (write) begin
    if (cover_profile_recent(0, write_key)) cover_next_profile_frame = 1;
    cover_profile_write_cycle[write_key] = cycle;
  end
  cover_charge_past[level][1] = cover_charge_past[level][0];
  cover_index_past[level][1]  = cover_index_past[level][0];
  cover_charge_past[level][0] = issue && charge;
  cover_index_past[level][0]  = index;
endfunction

always @(posedge clk) begin
  automatic bit profile_staged = 0;
  automatic int profile_base   = reg_profile(0, 0);
  automatic int addr           = int'(u_dut.police_csr_req.addr);

  cover_next_back_to_back  = '{default: 1'b0};
  cover_next_policer_write = '{default: 1'b0};
  cover_next_sweep_frame   = '{default: 1'b0};
  cover_next_sweep_write   = 0;
  cover_next_profile_frame = 0;
  cover_next_profile_sweep = 0;

  if (!rst_n) begin
    foreach (cover_events[kind]) cover_events[kind].delete();
    cover_profile_write_cycle.delete();
    cover_profile_frame_cycle.delete();
    cover_charge_past = '{default: '{default: 1'b0}};
  end else begin
    cover_level(0, u_dut.u_police.u_class.slot_start, u_dut.u_police.u_class.issue_valid,
                u_dut.u_police.u_class.issue_charge, int'(u_dut.u_police.u_class.issue_index),
                u_dut.u_police.u_class.sw_write, int'(u_dut.u_police.u_class.sw_index));
    cover_level(1, u_dut.u_police.u_service.slot_start, u_dut.u_police.u_service.issue_valid,
                u_dut.u_police.u_service.issue_charge, int'(u_dut.u_police.u_service.issue_index),
                u_dut.u_police.u_service.sw_write, int'(u_dut.u_police.u_service.sw_index));
    cover_profiles(0, u_dut.u_police.u_class.u_profile.re, u_dut.u_police.u_class.profile_read,
                   int'(u_dut.u_police.u_class.u_profile.raddr), u_dut.u_police.u_class.profile_write,
                   int'(u_dut.u_police.u_class.profile_index), u_dut.u_police.u_class.issue_valid,
                   u_dut.u_police.u_class.issue_charge, int'(u_dut.u_police.u_class.issue_index));
    cover_profiles(1, u_dut.u_police.u_service.u_profile.re, u_dut.u_police.u_service.profile_read,
                   int'(u_dut.u_police.u_service.u_profile.raddr), u_dut.u_police.u_service.profile_write,
                   int'(u_dut.u_police.u_service.profile_index), u_dut.u_police.u_service.issue_valid,
                   u_dut.u_police.u_service.issue_charge, int'(u_dut.u_police.u_service.issue_index));

    // Profile words before PBS only stage
    profile_staged = u_dut.police_csr_rsp.done === 1'b1 && u_dut.police_csr_req.write === 1'b1 &&
        cover_in_range(addr, profile_base, 16 * CFG.profiles) && addr % 16 != 12 &&
        u_dut.u_police.stage_valid != '0;
  end

  cover_back_to_back   <= cover_next_back_to_back;
  cover_policer_write  <= cover_next_policer_write;
  cover_sweep_frame    <= cover_next_sweep_frame;
  cover_sweep_write    <= cover_next_sweep_write;
  cover_profile_frame  <= cover_next_profile_frame;
  cover_profile_sweep  <= cover_next_profile_sweep;
  cover_profile_staged <= profile_staged;
end

bqt_cls_tb_cov_class_frames_back_to_back :
cover property (@(posedge clk) disable iff (!rst_n) cover_back_to_back[0]);

bqt_cls_tb_cov_service_frames_back_to_back :
cover property (@(posedge clk) disable iff (!rst_n) cover_back_to_back[1]);

bqt_cls_tb_cov_cpolicer_write_beside_frame :
cover property (@(posedge clk) disable iff (!rst_n) cover_policer_write[0]);

bqt_cls_tb_cov_spolicer_write_beside_frame :
cover property (@(posedge clk) disable iff (!rst_n) cover_policer_write[1]);

bqt_cls_tb_cov_class_sweep_beside_frame :
cover property (@(posedge clk) disable iff (!rst_n) cover_sweep_frame[0]);

bqt_cls_tb_cov_service_sweep_beside_frame :
cover property (@(posedge clk) disable iff (!rst_n) cover_sweep_frame[1]);

bqt_cls_tb_cov_sweep_beside_policer_write :
cover property (@(posedge clk) disable iff (!rst_n) cover_sweep_write);

bqt_cls_tb_cov_profile_write_beside_frame :
cover property (@(posedge clk) disable iff (!rst_n) cover_profile_frame);

bqt_cls_tb_cov_profile_write_then_sweep_fill :
cover property (@(posedge clk) disable iff (!rst_n) cover_profile_sweep);

bqt_cls_tb_cov_profile_staged_in_traffic :
cover property (@(posedge clk) disable iff (!rst_n) cover_profile_staged);

// ============================================================================
// Counters
// ============================================================================

bit cover_port_count_read;
bit cover_port_count_clear;
bit cover_service_count_read;
bit cover_service_count_clear;

// Offset in a service's block of the frame or low byte word that a color
// counts in
function automatic bit cover_service_word(int offset, int color);
  return offset == 4 * color || offset == 'h10 + 8 * color;
endfunction

always @(posedge clk) begin
  int           word;
  automatic int port_addr     = int'(u_dut.u_regs.u_port.csr_req.addr);
  automatic int service_addr  = int'(u_dut.u_regs.u_svc.csr_req.addr);
  automatic int port_base     = reg_port_count(0, 0);
  automatic int service_base  = reg_svc_count(0, 0);
  automatic bit port_match    = 0;
  automatic bit service_match = 0;

  // An access is open from its request to its answer
  if (rst_n && u_dut.u_regs.u_port.csr_req.valid === 1'b1 && u_dut.u_regs.u_port.port_stat.valid === 1'b1 &&
      port_addr >= port_base && (port_addr - port_base) / 64 == int'(u_dut.u_regs.u_port.port_stat.port)) begin
    word       = ((port_addr - port_base) % 64) / 4;
    port_match = word == 0 || word == 1 + int'(u_dut.u_regs.u_port.port_stat.reason);
  end
  if (rst_n && u_dut.u_regs.u_svc.csr_req.valid === 1'b1 && u_dut.u_regs.u_svc.svc_stat.valid === 1'b1 &&
      service_addr >= service_base &&
      (service_addr - service_base) / 64 == int'(u_dut.u_regs.u_svc.svc_stat.service)) begin
    service_match = cover_service_word((service_addr - service_base) % 64,
                                       int'(u_dut.u_regs.u_svc.svc_stat.color));
  end

  cover_port_count_read     <= port_match && !u_dut.u_regs.u_port.csr_req.write;
  cover_port_count_clear    <= port_match && u_dut.u_regs.u_port.csr_req.write;
  cover_service_count_read  <= service_match && !u_dut.u_regs.u_svc.csr_req.write;
  cover_service_count_clear <= service_match && u_dut.u_regs.u_svc.csr_req.write;
end

bqt_cls_tb_cov_port_count_read_at_increment :
cover property (@(posedge clk) disable iff (!rst_n) cover_port_count_read);

bqt_cls_tb_cov_port_count_clear_at_increment :
cover property (@(posedge clk) disable iff (!rst_n) cover_port_count_clear);

bqt_cls_tb_cov_service_count_read_at_increment :
cover property (@(posedge clk) disable iff (!rst_n) cover_service_count_read);

bqt_cls_tb_cov_service_count_clear_at_increment :
cover property (@(posedge clk) disable iff (!rst_n) cover_service_count_clear);

// ============================================================================
// Frame buffer
// ============================================================================

// Egress hands back a frame's record in the cycle that ingress writes a beat
bqt_cls_tb_cov_free_beside_beat_write :
cover property (@(posedge clk) disable iff (!rst_n)
    u_dut.frame_free.valid && u_dut.frame_free.last && s_axis_tvalid && s_axis_tready);

// ============================================================================
// Resets under traffic
// ============================================================================

bit cover_ingress_open;
bit cover_egress_open;
bit cover_core_was_out;
bit cover_apb_was_out;
bit cover_core_out_at_pclk;
int cover_apb_edges;

always @(posedge clk) begin
  cover_core_was_out <= rst_n;
  if (!rst_n) begin
    cover_ingress_open <= 1'b0;
    cover_egress_open  <= 1'b0;
  end else begin
    if (s_axis_tvalid && s_axis_tready === 1'b1) cover_ingress_open <= !s_axis_tlast;
    if (m_axis_tvalid === 1'b1 && m_axis_tready) cover_egress_open <= m_axis_tlast !== 1'b1;
  end
end

// Each flag holds the reset level of the previous edge of its clock
always @(posedge pclk) begin
  cover_apb_was_out      <= presetn;
  cover_core_out_at_pclk <= rst_n;
  cover_apb_edges        <= !presetn ? 0 : cover_apb_edges < 8 ? cover_apb_edges + 1 : cover_apb_edges;
end

bqt_cls_tb_cov_core_reset_ingress_frame :
cover property (@(posedge clk) !rst_n && cover_core_was_out && cover_ingress_open);

bqt_cls_tb_cov_core_reset_egress_frame :
cover property (@(posedge clk) !rst_n && cover_core_was_out && cover_egress_open);

bqt_cls_tb_cov_core_reset_apb_access :
cover property (@(posedge clk) !rst_n && cover_core_was_out && psel);

// A core access open at the first pclk edge after the core reset ends
bqt_cls_tb_cov_core_access_at_core_release :
cover property (@(posedge pclk) presetn && rst_n && !cover_core_out_at_pclk && psel);

bqt_cls_tb_cov_apb_reset_apb_access :
cover property (@(posedge pclk) !presetn && cover_apb_was_out && psel);

bqt_cls_tb_cov_apb_reset_egress_frame :
cover property (@(posedge pclk) !presetn && cover_apb_was_out && rst_n && cover_egress_open);

// A setup phase in the first pclk cycle after the APB reset ends
bqt_cls_tb_cov_access_after_apb_reset :
cover property (@(posedge pclk) presetn && psel && !penable && cover_apb_edges == 1);
