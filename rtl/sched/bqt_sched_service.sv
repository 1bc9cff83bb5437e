// ============================================================================
// bqt_sched_service.sv
// Service stage and site work recompute
// ============================================================================

module bqt_sched_service
  import bqt_pkg::*;
  import bqt_sched_pkg::*;
#(
    parameter bqt_cfg_t CFG = BQT_CFG_FULL
) (
    input logic clk,
    input logic rst_n,

    // Site stage and site table data, both in V1
    input site_dec_t   site_dec,
    input site_cfg_t   site_cfg,
    input site_state_t site_state,

    // Eligibility
    input logic [cfg_queues(CFG)-1:0]                nonempty,
    input logic [   CFG.services-1:0]                service_cir_ok,
    input logic [   CFG.services-1:0]                service_pir_ok,
    input logic [      CFG.ports-1:0][NUM_PRIOS-1:0] pfc_pause,
    input logic [     SVC_QUEUES-1:0][   PRIO_W-1:0] prio_map,

    // Service turns from the commit
    input service_turn_t service_turn,

    // Service table read in V2 and the result in Q
    output logic                         service_read,
    output logic         [SERVICE_W-1:0] service_read_index,
    output service_dec_t                 service_dec,

    // Services owed a turn, for the site bitmaps
    output logic [CFG.services-1:0] service_owed,

    // Work of the other services of the site, in C1
    output logic [NUM_PRIOS-1:0] others_work,
    output logic                 others_any
);

  localparam int unsigned PIDX_W = index_width(CFG.ports);
  localparam int unsigned VIDX_W = index_width(CFG.services);
  localparam int unsigned GROUP = (CFG.services < 32) ? CFG.services : 32;
  localparam int unsigned GROUPS = (CFG.services + GROUP - 1) / GROUP;
  localparam int unsigned SHIFT = (GROUP > 1) ? $clog2(GROUP) : 0;

  // Pause read by a port index, zero past the last port
  logic [2**PIDX_W-1:0][NUM_PRIOS-1:0] pause_padded;

  assign pause_padded = (2 ** PIDX_W * NUM_PRIOS)'(pfc_pause);

  // ==========================================================================
  // Services waiting out of turn
  // ==========================================================================

  // A waiting service may take its owed turn ahead of the excess pointer of
  // its site
  logic [CFG.services-1:0] has_work;
  logic [CFG.services-1:0] searched;
  logic [CFG.services-1:0] waiting;

  always_comb begin
    for (int unsigned v = 0; v < CFG.services; v++) begin
      has_work[v] = nonempty[v*SVC_QUEUES+:SVC_QUEUES] != '0;
    end
  end

  // V1 to the mark one cycle after C2
  bqt_sched_owed #(
      .COUNT      (CFG.services),
      .INDEX_W    (SERVICE_W),
      .SEARCH_LEAD(5)
  ) u_owed (
      .clk        (clk),
      .rst_n      (rst_n),
      .mark       (service_turn.pass),
      .mark_from  (service_turn.from),
      .mark_first (service_turn.first),
      .mark_last  (service_turn.last),
      .child      (service_turn.service),
      .turn_end   (service_turn.turn_end),
      .out_of_turn(service_turn.out_of_turn),
      .empty      (service_turn.empty),
      .sample     (searched),
      .work       (has_work),
      .conforms   (service_pir_ok),
      .waiting    (waiting)
  );

  assign service_owed = waiting;

  // ==========================================================================
  // V1 eligible services of the site
  // ==========================================================================

  logic                           site_valid;
  site_cfg_t                      cfg;
  site_state_t                    state;
  logic                           skip;
  logic        [  SVC_QUEUES-1:0] queue_mask;
  logic        [CFG.services-1:0] in_range;
  logic        [CFG.services-1:0] eligible;
  logic        [CFG.services-1:0] committed;

  // The site range is decoded by group and by lane, so that no bit of the
  // table data drives a compare for every service
  always_comb begin
    logic [SERVICE_W-1:0] first_high;
    logic [SERVICE_W-1:0] first_lane;
    logic [SERVICE_W-1:0] last_high;
    logic [SERVICE_W-1:0] last_lane;
    logic [   GROUPS-1:0] after_first;
    logic [   GROUPS-1:0] at_first;
    logic [   GROUPS-1:0] before_last;
    logic [   GROUPS-1:0] at_last;
    logic [    GROUP-1:0] lane_from;
    logic [    GROUP-1:0] lane_to;
    first_high = site_cfg.first >> SHIFT;
    first_lane = site_cfg.first & SERVICE_W'(GROUP - 1);
    last_high  = site_cfg.last >> SHIFT;
    last_lane  = site_cfg.last & SERVICE_W'(GROUP - 1);
    for (int unsigned g = 0; g < GROUPS; g++) begin
      after_first[g] = SERVICE_W'(g) > first_high;
      at_first[g]    = SERVICE_W'(g) == first_high;
      before_last[g] = SERVICE_W'(g) < last_high;
      at_last[g]     = SERVICE_W'(g) == last_high;
    end
    for (int unsigned l = 0; l < GROUP; l++) begin
      lane_from[l] = SERVICE_W'(l) >= first_lane;
      lane_to[l]   = SERVICE_W'(l) <= last_lane;
    end
    for (int unsigned v = 0; v < CFG.services; v++) begin
      in_range[v] = (after_first[v/GROUP] || (at_first[v/GROUP] && lane_from[v%GROUP])) &&
          (before_last[v/GROUP] || (at_last[v/GROUP] && lane_to[v%GROUP]));
    end
  end

  // The range compares take the table data as read and the search is gated
  // by the read's valid after them, which keeps a gate off the path from the
  // table. Only the registered copies are forced to zero when no site was
  // read.
  always_comb begin
    site_valid = site_dec.valid && site_dec.found;
    cfg        = site_valid ? site_cfg : '0;
    state      = site_valid ? site_state : '0;
    skip       = site_valid && !site_dec.committed && !deficit_positive(state.deficit);
    queue_mask = prios_to_queues(~(pause_padded[PIDX_W'(site_dec.port)] | site_dec.pause),
                                 prio_map);
    for (int unsigned v = 0; v < CFG.services; v++) begin
      searched[v] = site_valid && in_range[v];
      eligible[v] = site_valid && in_range[v] && service_pir_ok[v] &&
          (nonempty[v*SVC_QUEUES+:SVC_QUEUES] & queue_mask) != '0;
    end
    committed = eligible & service_cir_ok;
  end

  site_dec_t   v1_dec;
  site_cfg_t   v1_cfg;
  site_state_t v1_state;
  logic        v1_skip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_dec   <= '0;
      v1_cfg   <= '0;
      v1_state <= '0;
      v1_skip  <= 1'b0;
    end else begin
      v1_dec   <= site_dec;
      v1_cfg   <= cfg;
      v1_state <= state;
      v1_skip  <= skip;
    end
  end

  // ==========================================================================
  // V2 pick, committed services first
  // ==========================================================================

  logic                  committed_found;
  logic [ SERVICE_W-1:0] committed_index;
  logic                  waiting_found;
  logic [ SERVICE_W-1:0] waiting_index;
  logic                  excess_found;
  logic [ SERVICE_W-1:0] excess_index;
  logic                  v1_site;
  logic                  pick_committed;
  logic [SVC_QUEUES-1:0] committed_queues;
  logic [SVC_QUEUES-1:0] waiting_queues;
  logic [SVC_QUEUES-1:0] excess_queues;
  logic                  out_of_turn;

  bqt_sched_pick #(
      .COUNT  (CFG.services),
      .GROUP  (GROUP),
      .INDEX_W(SERVICE_W),
      .DATA_W (SVC_QUEUES)
  ) u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .committed      (committed),
      .eligible       (eligible),
      .waiting        (waiting),
      .committed_ptr  (site_state.committed_ptr),
      .excess_ptr     (site_state.excess_ptr),
      .data           (nonempty),
      .committed_found(committed_found),
      .committed_index(committed_index),
      .waiting_found  (waiting_found),
      .waiting_index  (waiting_index),
      .excess_found   (excess_found),
      .excess_index   (excess_index),
      .committed_data (committed_queues),
      .waiting_data   (waiting_queues),
      .excess_data    (excess_queues)
  );

  // A waiting service that is also the first from the pointer takes its turn
  // there, so only a pick past it is out of turn. A site visited for its owed
  // services serves only those.
  assign pick_committed     = committed_found && !v1_dec.owed_visit;
  assign out_of_turn        = !pick_committed && waiting_found && waiting_index != excess_index;
  assign v1_site            = v1_dec.valid && v1_dec.found;
  assign service_read       = v1_site && (v1_dec.owed_visit ? waiting_found : excess_found);
  assign service_read_index = pick_committed ? committed_index :
      (waiting_found ? waiting_index : excess_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      service_dec <= '0;
    end else begin
      service_dec.valid          <= v1_dec.valid;
      service_dec.port           <= v1_dec.port;
      service_dec.port_committed <= v1_dec.port_committed;
      service_dec.pause          <= v1_dec.pause;
      service_dec.site_found     <= v1_site;
      service_dec.site           <= v1_dec.site;
      service_dec.site_committed <= v1_dec.committed;
      service_dec.site_out_of_turn <= v1_dec.out_of_turn;
      service_dec.site_owed_visit <= v1_dec.owed_visit;
      service_dec.site_skip      <= v1_skip;
      service_dec.site_cfg       <= v1_cfg;
      service_dec.site_state     <= v1_state;
      service_dec.found          <= service_read;
      service_dec.service        <= service_read_index;
      service_dec.committed      <= pick_committed;
      service_dec.out_of_turn    <= out_of_turn;
      service_dec.miss           <= v1_site && !v1_skip && !service_read;
      service_dec.queues         <= pick_committed ? committed_queues :
          (waiting_found ? waiting_queues : excess_queues);
    end
  end

  // ==========================================================================
  // Recompute level 1, other services by group
  // ==========================================================================

  logic [CFG.services-1:0][SVC_QUEUES-1:0] member_queues;
  logic [CFG.services-1:0]                 member_any;
  logic [      GROUPS-1:0][SVC_QUEUES-1:0] group_queues_d;
  logic [      GROUPS-1:0][SVC_QUEUES-1:0] group_queues_q;
  logic [      GROUPS-1:0]                 group_any_d;
  logic [      GROUPS-1:0]                 group_any_q;

  always_comb begin
    for (int unsigned v = 0; v < CFG.services; v++) begin
      logic member;
      logic [SVC_QUEUES-1:0] queues;
      member = SERVICE_W'(v) >= service_dec.site_cfg.first &&
          SERVICE_W'(v) <= service_dec.site_cfg.last &&
          !(service_dec.found && service_dec.service == SERVICE_W'(v));
      queues = nonempty[v*SVC_QUEUES+:SVC_QUEUES];
      member_queues[v] = (member && service_pir_ok[v]) ? queues : '0;
      member_any[v] = member && queues != '0;
    end
    group_queues_d = '0;
    group_any_d    = '0;
    for (int unsigned v = 0; v < CFG.services; v++) begin
      group_queues_d[v/GROUP] |= member_queues[v];
      group_any_d[v/GROUP] |= member_any[v];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_queues_q <= '0;
      group_any_q    <= '0;
    end else begin
      group_queues_q <= group_queues_d;
      group_any_q    <= group_any_d;
    end
  end

  // ==========================================================================
  // Recompute level 2
  // ==========================================================================

  logic [SVC_QUEUES-1:0] others_queues;

  always_comb begin
    others_queues = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      others_queues |= group_queues_q[g];
    end
    others_work = queues_to_prios(others_queues, prio_map);
    others_any  = group_any_q != '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [   CFG.services-1:0] eligible_q;
  logic [cfg_queues(CFG)-1:0] nonempty_q;
  logic [     SVC_QUEUES-1:0] picked_queues;

  always_ff @(posedge clk) begin
    eligible_q <= eligible;
    nonempty_q <= nonempty;
  end

  logic [CFG.services-1:0] waiting_q;

  always_ff @(posedge clk) begin
    waiting_q <= waiting;
  end

  assign picked_queues = pick_committed ? committed_queues :
      (waiting_found ? waiting_queues : excess_queues);

  bqt_sched_service_out_of_turn_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
                   service_read && out_of_turn |-> waiting_q[VIDX_W'(service_read_index)])
  else $error("service served out of turn without waiting");

  bqt_sched_service_queues_of_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
                   service_read |-> picked_queues ==
                   nonempty_q[32'(service_read_index)*SVC_QUEUES+:SVC_QUEUES])
  else $error("queue vector of the picked service is not its own");

  bqt_sched_service_visit_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   site_valid && site_dec.owed_visit |-> !skip)
  else $error("site visited for its owed services without credit");

  bqt_sched_service_visit_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   service_read && v1_dec.owed_visit |-> waiting_q[VIDX_W'(service_read_index)])
  else $error("site visited for a service that is not owed a turn");

  bqt_sched_service_cov_out_of_turn :
  cover property (@(posedge clk) disable iff (!rst_n) service_read && out_of_turn);

  bqt_sched_service_in_site_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   service_read |-> service_read_index >= v1_cfg.first &&
                   service_read_index <= v1_cfg.last)
  else $error("service picked outside its site range");

  bqt_sched_service_has_work :
  assert property (@(posedge clk) disable iff (!rst_n) service_read |-> eligible_q[VIDX_W'(service_read_index)])
  else $error("service picked without eligible work");

  bqt_sched_service_port_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
                   site_dec.valid |-> 32'(site_dec.port) < CFG.ports)
  else $error("decision for a port that does not exist");
`endif

endmodule
