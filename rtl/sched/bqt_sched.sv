// ============================================================================
// bqt_sched.sv
// Four-level hierarchical scheduler
// ============================================================================

module bqt_sched
  import bqt_pkg::*;
  import bqt_sched_pkg::*;
#(
    parameter bqt_cfg_t CFG        = BQT_CFG_FULL,
    parameter type      enq_note_t = bqt_enq_note_t,
    parameter type      head_req_t = bqt_head_req_t,
    parameter type      head_rsp_t = bqt_head_rsp_t,
    parameter type      pop_req_t  = bqt_pop_req_t,
    parameter type      charge_t   = bqt_charge_t,
    parameter type      desc_pop_t = bqt_desc_pop_t,
    parameter type      csr_req_t  = bqt_csr_req_t,
    parameter type      csr_rsp_t  = bqt_csr_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Queue manager
    input  logic      [cfg_queues(CFG)-1:0] nonempty,
    input  enq_note_t                       enq_note,
    output head_req_t                       head_req,
    input  head_rsp_t                       head_rsp,
    output pop_req_t                        pop_req,

    // Shaper
    output charge_t                    charge,
    input  logic    [   CFG.ports-1:0] port_cir_ok,
    input  logic    [   CFG.ports-1:0] port_pir_ok,
    input  logic    [   CFG.sites-1:0] site_cir_ok,
    input  logic    [   CFG.sites-1:0] site_pir_ok,
    input  logic    [CFG.services-1:0] service_cir_ok,
    input  logic    [CFG.services-1:0] service_pir_ok,

    // Dequeue engine and ports
    input desc_pop_t                                desc_pop,
    input logic      [CFG.ports-1:0]                port_enable,
    input logic      [CFG.ports-1:0][NUM_PRIOS-1:0] pfc_pause,
    input logic      [CFG.ports-1:0]                credit_return,

    // Register access
    input  csr_req_t csr_req,
    output csr_rsp_t csr_rsp
);

  localparam int unsigned LANES = sweep_lanes(CFG);
  localparam int unsigned WORDS = sweep_words(CFG);
  localparam int unsigned WORD_W = index_width(WORDS);
  localparam int unsigned QIDX_W = index_width(cfg_queues(CFG));
  localparam int unsigned SVC_IDX_W = $clog2(SVC_QUEUES);

  // ==========================================================================
  // Internal signals
  // ==========================================================================

  logic             [  SVC_QUEUES-1:0][   PRIO_W-1:0] prio_map;
  logic             [   CFG.ports-1:0][   SITE_W-1:0] port_first;
  logic             [   CFG.ports-1:0][   SITE_W-1:0] port_last;
  logic             [   CFG.ports-1:0][NUM_PRIOS-1:0] port_others;
  logic             [   CFG.ports-1:0][NUM_PRIOS-1:0] port_held_keep;
  logic             [   CFG.ports-1:0][NUM_PRIOS-1:0] port_held_clear;
  logic                                               held_site_ok;
  logic                                               held_service_ok;
  logic             [   CFG.sites-1:0][NUM_PRIOS-1:0] site_work;
  logic             [   CFG.sites-1:0]                site_frames;
  logic             [   CFG.sites-1:0][NUM_PRIOS-1:0] site_owed_work;
  logic             [CFG.services-1:0]                service_owed;

  port_dec_t                                          port_dec;
  site_dec_t                                          site_dec;
  service_dec_t                                       service_dec;
  queue_dec_t                                         queue_dec;
  logic             [   CFG.ports-1:0][NUM_PRIOS-1:0] queue_select;

  logic                                               site_read;
  logic             [      SITE_W-1:0]                site_read_index;
  site_cfg_t                                          site_cfg;
  site_state_t                                        site_state;
  logic                                               service_read;
  logic             [   SERVICE_W-1:0]                service_read_index;
  service_cfg_t                                       service_cfg;
  service_state_t                                     service_state;

  logic                                               parent_read;
  logic             [   SERVICE_W-1:0]                parent_read_addr;
  logic             [      SITE_W-1:0]                parent_rdata;
  logic             [      WORD_W-1:0]                sweep_addr;
  logic                                               sweep_stall;
  logic             [       LANES-1:0][   SITE_W-1:0] sweep_rdata;

  logic             [   NUM_PRIOS-1:0]                others_work;
  logic                                               others_any;
  logic             [ POP_HISTORY-1:0]                recent_pop_valid;
  logic             [ POP_HISTORY-1:0][SERVICE_W-1:0] recent_pop_service;

  logic                                               issue_valid;
  logic             [      PORT_W-1:0]                issue_port;
  logic             [      PRIO_W-1:0]                issue_prio;
  logic             [       LEN_W-1:0]                issue_length;
  logic                                               vmiss;
  site_rewrite_t                                      site_rewrite;
  logic                                               site_state_we;
  logic             [      SITE_W-1:0]                site_state_addr;
  site_state_t                                        site_state_wdata;
  logic                                               service_state_we;
  logic             [   SERVICE_W-1:0]                service_state_addr;
  service_state_t                                     service_state_wdata;
  service_state_t                                     service_state_wmask;
  site_ptr_update_t                                   site_ptr_update;
  service_turn_t                                      service_turn;
  logic                                               done_valid;
  logic             [      PORT_W-1:0]                done_port;

  // ==========================================================================
  // Registers and tables
  // ==========================================================================

  bqt_sched_tables #(
      .CFG      (CFG),
      .csr_req_t(csr_req_t),
      .csr_rsp_t(csr_rsp_t)
  ) u_tables (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .csr_req            (csr_req),
      .csr_rsp            (csr_rsp),
      .prio_map           (prio_map),
      .port_first         (port_first),
      .port_last          (port_last),
      .vmiss              (vmiss),
      .site_read          (site_read),
      .site_read_index    (site_read_index),
      .site_cfg           (site_cfg),
      .site_state         (site_state),
      .site_state_we      (site_state_we),
      .site_state_addr    (site_state_addr),
      .site_state_wdata   (site_state_wdata),
      .service_read       (service_read),
      .service_read_index (service_read_index),
      .service_cfg        (service_cfg),
      .service_state      (service_state),
      .service_state_we   (service_state_we),
      .service_state_addr (service_state_addr),
      .service_state_wdata(service_state_wdata),
      .service_state_wmask(service_state_wmask),
      .parent_read        (parent_read),
      .parent_read_addr   (parent_read_addr),
      .parent_rdata       (parent_rdata),
      .sweep_addr         (sweep_addr),
      .sweep_stall        (sweep_stall),
      .sweep_rdata        (sweep_rdata)
  );

  // ==========================================================================
  // Eligibility bitmaps
  // ==========================================================================

  bqt_sched_elig #(
      .CFG       (CFG),
      .enq_note_t(enq_note_t)
  ) u_elig (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .nonempty            (nonempty),
      .service_pir_ok      (service_pir_ok),
      .service_owed        (service_owed),
      .site_pir_ok         (site_pir_ok),
      .prio_map            (prio_map),
      .port_first          (port_first),
      .port_last           (port_last),
      .enq_note            (enq_note),
      .parent_read         (parent_read),
      .parent_read_addr    (parent_read_addr),
      .parent_rdata        (parent_rdata),
      .sweep_addr          (sweep_addr),
      .sweep_stall         (sweep_stall),
      .sweep_rdata         (sweep_rdata),
      .queue_stage_valid   (service_dec.valid && service_dec.found),
      .queue_stage_service (service_dec.service),
      .commit_stage_valid  (queue_dec.valid && queue_dec.service_found),
      .commit_stage_service(queue_dec.service),
      .commit_stage_visit  (queue_dec.site_owed_visit),
      .site_rewrite        (site_rewrite),
      .site_work           (site_work),
      .site_frames         (site_frames),
      .site_owed_work      (site_owed_work),
      .port_others         (port_others),
      .port_held_keep      (port_held_keep),
      .port_held_clear     (port_held_clear),
      .held_site_ok        (held_site_ok),
      .held_service_ok     (held_service_ok)
  );

  // ==========================================================================
  // Decision pipeline
  // ==========================================================================

  bqt_sched_port #(
      .CFG       (CFG),
      .desc_pop_t(desc_pop_t)
  ) u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .port_enable    (port_enable),
      .port_cir_ok    (port_cir_ok),
      .port_pir_ok    (port_pir_ok),
      .pfc_pause      (pfc_pause),
      .credit_return  (credit_return),
      .desc_pop       (desc_pop),
      .port_others    (port_others),
      .port_held_keep (port_held_keep),
      .port_held_clear(port_held_clear),
      .held_site_ok   (held_site_ok),
      .held_service_ok(held_service_ok),
      .issue_valid    (issue_valid),
      .issue_port     (issue_port),
      .issue_prio     (issue_prio),
      .issue_length   (issue_length),
      .done_valid     (done_valid),
      .done_port      (done_port),
      .port_dec       (port_dec)
  );

  bqt_sched_site #(
      .CFG(CFG)
  ) u_site (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_dec       (port_dec),
      .port_first     (port_first),
      .port_last      (port_last),
      .pfc_pause      (pfc_pause),
      .site_work      (site_work),
      .site_frames    (site_frames),
      .site_owed_work (site_owed_work),
      .site_cir_ok    (site_cir_ok),
      .site_pir_ok    (site_pir_ok),
      .ptr_update     (site_ptr_update),
      .site_read      (site_read),
      .site_read_index(site_read_index),
      .site_dec       (site_dec)
  );

  bqt_sched_service #(
      .CFG(CFG)
  ) u_service (
      .clk               (clk),
      .rst_n             (rst_n),
      .site_dec          (site_dec),
      .site_cfg          (site_cfg),
      .site_state        (site_state),
      .nonempty          (nonempty),
      .service_cir_ok    (service_cir_ok),
      .service_pir_ok    (service_pir_ok),
      .pfc_pause         (pfc_pause),
      .prio_map          (prio_map),
      .service_turn      (service_turn),
      .service_read      (service_read),
      .service_read_index(service_read_index),
      .service_dec       (service_dec),
      .service_owed      (service_owed),
      .others_work       (others_work),
      .others_any        (others_any)
  );

  // The head lookup leaves straight from the V2 search rather than from a
  // flop. A registered request would put the commit one cycle later, and the
  // service conformance that reflects it would then miss the next S1 of the
  // port.
  always_comb begin
    head_req         = '0;
    head_req.valid   = service_read;
    head_req.service = service_read_index;
  end

  bqt_sched_queue #(
      .CFG       (CFG),
      .head_rsp_t(head_rsp_t)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .service_dec       (service_dec),
      .service_cfg       (service_cfg),
      .service_state     (service_state),
      .head_rsp          (head_rsp),
      .pfc_pause         (pfc_pause),
      .prio_map          (prio_map),
      .recent_pop_valid  (recent_pop_valid),
      .recent_pop_service(recent_pop_service),
      .queue_dec         (queue_dec),
      .queue_select      (queue_select)
  );

  bqt_sched_commit #(
      .CFG      (CFG),
      .pop_req_t(pop_req_t),
      .charge_t (charge_t)
  ) u_commit (
      .clk                (clk),
      .rst_n              (rst_n),
      .queue_dec          (queue_dec),
      .queue_select       (queue_select),
      .pfc_pause          (pfc_pause),
      .others_work        (others_work),
      .others_any         (others_any),
      .service_pir_ok     (service_pir_ok),
      .prio_map           (prio_map),
      .pop_req            (pop_req),
      .charge             (charge),
      .issue_valid        (issue_valid),
      .issue_port         (issue_port),
      .issue_prio         (issue_prio),
      .issue_length       (issue_length),
      .vmiss              (vmiss),
      .site_rewrite       (site_rewrite),
      .recent_pop_valid   (recent_pop_valid),
      .recent_pop_service (recent_pop_service),
      .site_state_we      (site_state_we),
      .site_state_addr    (site_state_addr),
      .site_state_wdata   (site_state_wdata),
      .service_state_we   (service_state_we),
      .service_state_addr (service_state_addr),
      .service_state_wdata(service_state_wdata),
      .service_state_wmask(service_state_wmask),
      .site_ptr_update    (site_ptr_update),
      .service_turn       (service_turn),
      .done_valid         (done_valid),
      .done_port          (done_port)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_sched_pop_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pop_req.valid |-> nonempty[QIDX_W'(pop_req.queue)])
  else $error("pop of an empty queue");

  bqt_sched_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pop_req.valid |-> init_done)
  else $error("pop before the reset sweep ended");

  logic [          1:0]                pop_head_valid;
  logic [          1:0][SERVICE_W-1:0] pop_head_service;
  logic [SERVICE_W-1:0]                pop_service;

  assign pop_service = pop_req.queue[QUEUE_W-1:SVC_IDX_W];

  always_ff @(posedge clk) begin
    pop_head_valid   <= {pop_head_valid[0], head_req.valid};
    pop_head_service <= {pop_head_service[0], head_req.service};
  end

  bqt_sched_head_then_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pop_req.valid |-> pop_head_valid[1] && pop_head_service[1] == pop_service)
  else $error("pop without the head lookup two cycles earlier");
`endif

endmodule
