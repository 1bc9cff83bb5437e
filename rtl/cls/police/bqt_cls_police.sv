// ============================================================================
// bqt_cls_police.sv
// Two-level two-rate three-color policer
// ============================================================================

module bqt_cls_police
  import bqt_pkg::TS_W;
  import bqt_pkg::COLOR_W;
  import bqt_pkg::PRIO_W;
  import bqt_pkg::PORT_W;
  import bqt_pkg::QID_W;
  import bqt_pkg::COLOR_GREEN;
  import bqt_pkg::COLOR_RED;
  import bqt_pkg::COLOR_RSVD;
  import bqt_pkg::bqt_tuser_in_t;
  import bqt_cls_pkg::*;
#(
    parameter bqt_cls_cfg_t CFG         = BQT_CLS_CFG_FULL,
    parameter type          class_t     = bqt_cls_class_t,
    parameter type          decision_t  = bqt_cls_decision_t,
    parameter type          port_stat_t = bqt_cls_port_stat_t,
    parameter type          svc_stat_t  = bqt_cls_svc_stat_t,
    parameter type          csr_req_t   = bqt_pkg::bqt_csr_req_t,
    parameter type          csr_rsp_t   = bqt_pkg::bqt_csr_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Core cycle count
    input logic [TIME_W-1:0] now,

    // Frames from the lookup, decisions to egress
    input  class_t    classified,
    output decision_t decision,

    // Statistics events
    output port_stat_t port_stat,
    output svc_stat_t  svc_stat,

    // Register access
    input  csr_req_t csr_req,
    output csr_rsp_t csr_rsp
);

  // ==========================================================================
  // Sizes and formats
  // ==========================================================================

  localparam int unsigned POLICERS = cfg_policers(CFG);
  localparam int unsigned SERVICES = CFG.services;
  localparam int unsigned CLASS_INDEX_W = index_w(POLICERS);
  localparam int unsigned SERVICE_INDEX_W = index_w(SERVICES);
  localparam int unsigned PROFILE_INDEX_W = index_w(CFG.profiles);
  localparam int unsigned TAG_W = index_w(CFG.records);
  localparam int unsigned SLOT_W = 4;
  localparam logic [SLOT_W-1:0] SWEEP_SLOT = '1;

  // Cycles from a frame's last beat to its record at this unit
  localparam logic [TIME_W-1:0] ARRIVAL_LATENCY =
      TIME_W'(HDR_LATENCY + PARSE_LATENCY + LOOKUP_LATENCY);

  // Stages from the issue to the decision register
  localparam int unsigned DECIDE = 8;
  localparam int unsigned RELEASE = DECIDE - 1;

  typedef struct packed {
    logic [ADJUST_W-1:0] adjust;
    logic [BURST_W-1:0]  pbs;
    logic [BURST_W-1:0]  cbs;
    logic [RATE_W-1:0]   pir;
    logic [RATE_W-1:0]   cir;
  } profile_t;

  typedef struct packed {
    logic [PROFILE_INDEX_W-1:0] profile;
    logic [TIME_W-1:0]          stamp;
    logic [TOKEN_W-1:0]         peak;
    logic [TOKEN_W-1:0]         committed;
  } policer_t;

  // Record fields that policing reads, and those only passed to egress
  typedef struct packed {
    bqt_cls_reason_e      reason;
    logic                 express;
    logic                 color_aware;
    logic                 red_drop;
    logic [COLOR_W-1:0]   color;
    logic [SERVICE_W-1:0] service;
    logic [CLASS_W-1:0]   class_id;
    logic [TIME_W-1:0]    time_stamp;
    logic [LEN_W-1:0]     length;
  } police_t;

  typedef struct packed {
    logic [TS_W-1:0]         timestamp;
    logic [PRIO_W-1:0]       prio;
    logic [PORT_W-1:0]       port;
    logic [QID_W-1:0]        qid;
    logic [BEATS_W-1:0]      beats;
    logic [LAST_BYTES_W-1:0] last_bytes;
  } record_t;

  // A frame between its issue and its decision
  typedef struct packed {
    logic                 policed;
    logic [TAG_W-1:0]     tag;
    bqt_cls_reason_e      reason;
    logic                 red_drop;
    logic [COLOR_W-1:0]   color;
    logic [SERVICE_W-1:0] service;
    logic [LEN_W-1:0]     length;
  } slot_t;

  // ==========================================================================
  // Slots and sweep walk
  // ==========================================================================

  logic                       class_init_done;
  logic                       service_init_done;
  logic                       second_cycle;
  logic [         SLOT_W-1:0] slot;
  logic                       slot_start;
  logic                       sweep;
  logic [  CLASS_INDEX_W-1:0] sweep_class;
  logic [SERVICE_INDEX_W-1:0] sweep_service;

  assign init_done  = class_init_done && service_init_done;
  assign slot_start = init_done && !second_cycle;
  assign sweep      = slot_start && slot == SWEEP_SLOT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_cycle  <= 1'b0;
      slot          <= '0;
      sweep_class   <= '0;
      sweep_service <= '0;
    end else if (init_done) begin
      second_cycle <= !second_cycle;
      if (second_cycle) begin
        slot <= slot + 1'b1;
      end
      if (sweep) begin
        sweep_class   <= (int'(sweep_class) == POLICERS - 1) ? '0 : sweep_class + 1'b1;
        sweep_service <= (int'(sweep_service) == SERVICES - 1) ? '0 : sweep_service + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Record FIFO
  // ==========================================================================

  police_t             push_police;
  record_t             push_record;
  logic                head_valid;
  police_t             head;
  logic    [TAG_W-1:0] head_tag;
  logic                issue;
  logic                waiting;
  logic    [ DECIDE:1] stage_valid;
  slot_t   [ DECIDE:1] stage;
  record_t             release_record;

  always_comb begin
    push_police = '{
        reason: CLS_KEPT,
        express: classified.express,
        color_aware: classified.color_aware,
        red_drop: classified.red_drop,
        color: classified.color,
        service: classified.service,
        class_id: classified.class_id,
        time_stamp: classified.frame.time_stamp,
        length: classified.frame.length
    };
    if (classified.frame.mac_error) begin
      push_police.reason = CLS_DROP_ERROR;
    end else if (classified.frame.too_long) begin
      push_police.reason = CLS_DROP_LONG;
    end else if (classified.frame.keep_error) begin
      push_police.reason = CLS_DROP_KEEP;
    end else if (classified.frame.runt) begin
      push_police.reason = CLS_DROP_RUNT;
    end else if (classified.miss_drop) begin
      push_police.reason = CLS_DROP_MISS;
    end else if (classified.service_off) begin
      push_police.reason = CLS_DROP_SERVICE;
    end
  end

  assign push_record = '{
          timestamp: classified.frame.timestamp,
          prio: classified.prio,
          port: classified.frame.port,
          qid: classified.qid,
          beats: classified.frame.beats,
          last_bytes: classified.frame.last_bytes
      };

  bqt_cls_police_fifo #(
      .CFG     (CFG),
      .police_t(police_t),
      .record_t(record_t)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (classified.valid),
      .push_police   (push_police),
      .push_record   (push_record),
      .head_valid    (head_valid),
      .head          (head),
      .head_tag      (head_tag),
      .pop           (issue),
      .waiting       (waiting),
      .release_valid (stage_valid[RELEASE]),
      .release_tag   (stage[RELEASE].tag),
      .release_record(release_record)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic                       head_policed;
  logic [  CLASS_INDEX_W-1:0] head_class;
  logic [SERVICE_INDEX_W-1:0] head_service;
  logic [         TIME_W-1:0] bound;
  logic [         TIME_W-1:0] slot_bound;
  logic                       level_issue;
  logic [  CLASS_INDEX_W-1:0] issue_class;
  logic [SERVICE_INDEX_W-1:0] issue_service;
  logic [         TIME_W-1:0] issue_time;

  // Policers by the low bits of the service
  assign head_service  = SERVICE_INDEX_W'(head.service);
  assign head_class    = CLASS_INDEX_W'({head_service, head.class_id});

  assign head_policed  = head.reason == CLS_KEPT && !head.express;
  assign issue         = slot_start && !sweep && head_valid;
  assign level_issue   = sweep || (issue && head_policed);
  assign issue_class   = sweep ? sweep_class : head_class;
  assign issue_service = sweep ? sweep_service : head_service;
  assign issue_time    = sweep ? bound : head.time_stamp;

  // The sweep stamps with the policing time of the oldest frame not yet
  // issued, or with the time that a frame arriving now carries. At a slot
  // start the head register holds the oldest frame whenever one waits. A
  // policer write in the second cycle takes the bound of its slot's start,
  // because the head register may be refilling then.
  assign bound         = head_valid ? head.time_stamp : now - ARRIVAL_LATENCY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_bound <= '0;
    end else if (slot_start) begin
      slot_bound <= bound;
    end
  end

  // ==========================================================================
  // Policer levels
  // ==========================================================================

  logic     [        COLOR_W-1:0] class_color;
  logic     [        COLOR_W-1:0] service_color;
  logic     [        COLOR_W-1:0] final_color;
  logic                           class_read;
  logic                           class_write;
  logic     [  CLASS_INDEX_W-1:0] class_index;
  policer_t                       class_rdata;
  logic                           service_read;
  logic                           service_write;
  logic     [SERVICE_INDEX_W-1:0] service_index;
  policer_t                       service_rdata;
  policer_t                       policer_wdata;
  logic                           profile_read;
  logic                           profile_write;
  logic     [PROFILE_INDEX_W-1:0] profile_index;
  profile_t                       profile_wdata;
  profile_t                       profile_rdata;
  profile_t                       unused_profile_rdata;

  bqt_cls_police_level #(
      .CFG      (CFG),
      .ENTRIES  (POLICERS),
      .profile_t(profile_t),
      .policer_t(policer_t)
  ) u_class (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (class_init_done),
      .slot_start   (slot_start),
      .issue_valid  (level_issue),
      .issue_index  (issue_class),
      .issue_time   (issue_time),
      .issue_charge (!sweep),
      .issue_length (head.length),
      .level_color  (class_color),
      .final_color  (final_color),
      .sw_read      (class_read),
      .sw_write     (class_write),
      .sw_index     (class_index),
      .sw_wdata     (policer_wdata),
      .sw_rdata     (class_rdata),
      .profile_read (profile_read),
      .profile_write(profile_write),
      .profile_index(profile_index),
      .profile_wdata(profile_wdata),
      .profile_rdata(profile_rdata)
  );

  // The service level keeps its own copy of the profiles, written together
  // with the class copy, so that each level reads one profile per slot.
  bqt_cls_police_level #(
      .CFG      (CFG),
      .ENTRIES  (SERVICES),
      .profile_t(profile_t),
      .policer_t(policer_t)
  ) u_service (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (service_init_done),
      .slot_start   (slot_start),
      .issue_valid  (level_issue),
      .issue_index  (issue_service),
      .issue_time   (issue_time),
      .issue_charge (!sweep),
      .issue_length (head.length),
      .level_color  (service_color),
      .final_color  (final_color),
      .sw_read      (service_read),
      .sw_write     (service_write),
      .sw_index     (service_index),
      .sw_wdata     (policer_wdata),
      .sw_rdata     (service_rdata),
      .profile_read (1'b0),
      .profile_write(profile_write),
      .profile_index(profile_index),
      .profile_wdata(profile_wdata),
      .profile_rdata(unused_profile_rdata)
  );

  // ==========================================================================
  // Frames in flight
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[DECIDE-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    stage[1].policed <= head_policed;
    stage[1].tag <= head_tag;
    stage[1].reason <= head.reason;
    stage[1].red_drop <= head.red_drop;
    stage[1].color    <= (!head.color_aware) ? COLOR_GREEN :
        (head.color == COLOR_RSVD) ? COLOR_RED : head.color;
    stage[1].service <= head.service;
    stage[1].length <= head.length;
    stage[DECIDE:2] <= stage[DECIDE-1:1];
  end

  // ==========================================================================
  // Decision and statistics
  // ==========================================================================

  slot_t                         last;
  logic                          red_dropped;
  bqt_cls_reason_e               reason;
  logic            [COLOR_W-1:0] color;
  bqt_tuser_in_t                 tuser;

  logic                          unused_tag;

  // Egress fields were read by tag a cycle before the decision
  assign last       = stage[DECIDE];
  assign unused_tag = ^last.tag;

  // Worst of the initial color (green unless color-aware) and both levels
  always_comb begin
    final_color = last.color;
    if (class_color > final_color) begin
      final_color = class_color;
    end
    if (service_color > final_color) begin
      final_color = service_color;
    end
  end

  assign red_dropped = last.policed && last.red_drop && final_color == COLOR_RED;
  assign reason = red_dropped ? CLS_DROP_RED : last.reason;
  assign color = last.policed ? final_color : COLOR_GREEN;
  assign tuser = '{
          timestamp: release_record.timestamp,
          color: color,
          prio: release_record.prio,
          port: release_record.port,
          qid: release_record.qid
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision  <= '0;
      port_stat <= '0;
      svc_stat  <= '0;
    end else begin
      decision.valid  <= stage_valid[DECIDE];
      port_stat.valid <= stage_valid[DECIDE];
      svc_stat.valid  <= stage_valid[DECIDE] && last.reason == CLS_KEPT;
      if (stage_valid[DECIDE]) begin
        decision.keep       <= reason == CLS_KEPT;
        decision.beats      <= release_record.beats;
        decision.last_bytes <= release_record.last_bytes;
        decision.tuser      <= tuser;
        port_stat.port      <= release_record.port;
        port_stat.reason    <= reason;
        svc_stat.service    <= last.service;
        svc_stat.color      <= color;
        svc_stat.length     <= last.length;
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  bqt_cls_police_csr #(
      .CFG      (CFG),
      .csr_req_t(csr_req_t),
      .csr_rsp_t(csr_rsp_t),
      .profile_t(profile_t),
      .policer_t(policer_t)
  ) u_csr (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .slot_start   (slot_start),
      .bound        (slot_bound),
      .csr_req      (csr_req),
      .csr_rsp      (csr_rsp),
      .class_read   (class_read),
      .class_write  (class_write),
      .class_index  (class_index),
      .class_rdata  (class_rdata),
      .service_read (service_read),
      .service_write(service_write),
      .service_index(service_index),
      .service_rdata(service_rdata),
      .policer_wdata(policer_wdata),
      .profile_read (profile_read),
      .profile_write(profile_write),
      .profile_index(profile_index),
      .profile_wdata(profile_wdata),
      .profile_rdata(profile_rdata)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  logic [  SLOT_W:0] slots_since_sweep;
  logic              swept;
  logic [TIME_W-1:0] bound_before;
  logic [TIME_W-1:0] bound_step;
  logic              bound_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_seen <= 1'b0;
    end else if (slot_start) begin
      bound_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_start) begin
      bound_before <= bound;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_since_sweep <= '0;
      swept             <= 1'b0;
    end else if (sweep) begin
      slots_since_sweep <= '0;
      swept             <= 1'b1;
    end else if (slot_start && slots_since_sweep != '1) begin
      slots_since_sweep <= slots_since_sweep + 1'b1;
    end
  end

  assign bound_step = bound - bound_before;

  bqt_cls_police_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !classified.valid)
  else $error("bqt_cls_police: frame before the post-reset sweep ended");

  bqt_cls_police_sweep_share :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep && swept |-> slots_since_sweep >= (SLOT_W + 1)'(2 ** SLOT_W - 1))
  else $error("bqt_cls_police: two sweeps within 16 slots");

  bqt_cls_police_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) decision.valid |=> !decision.valid)
  else $error("bqt_cls_police: two decisions in one slot");

  bqt_cls_police_issue_slot :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[1] |-> !slot_start)
  else $error("bqt_cls_police: frame issued outside the first cycle of a slot");

  // The bound moves forward only, so no stamp ends up after a later frame
  bqt_cls_police_bound_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_start && bound_seen |-> !bound_step[TIME_W-1])
  else $error("bqt_cls_police: sweep bound moved back from %0d to %0d", bound_before, bound);

  bqt_cls_police_bound_head :
  assert property (@(posedge clk) disable iff (!rst_n) slot_start && !head_valid |-> !waiting)
  else $error("bqt_cls_police: head register empty at a slot start with frames waiting");

  bqt_cls_police_service_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      classified.valid |-> int'(classified.service) < SERVICES)
  else $error("bqt_cls_police: service %0d beyond %0d", classified.service, SERVICES);

`endif

endmodule
