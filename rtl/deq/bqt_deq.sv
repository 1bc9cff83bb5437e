// ============================================================================
// bqt_deq.sv
// Dequeue engine, express queues, egress and credits
// ============================================================================

module bqt_deq
  import bqt_pkg::*;
#(
    parameter bqt_cfg_t CFG           = BQT_CFG_FULL,
    parameter type      desc_t        = bqt_desc_t,
    parameter type      xdesc_t       = bqt_xdesc_t,
    parameter type      xfree_t       = bqt_xfree_t,
    parameter type      desc_pop_t    = bqt_desc_pop_t,
    parameter type      read_bank_t   = bqt_read_bank_t,
    parameter type      cell_rd_req_t = bqt_cell_rd_req_t,
    parameter type      cell_rd_rsp_t = bqt_cell_rd_rsp_t,
    parameter type      link_rd_req_t = bqt_link_rd_req_t,
    parameter type      link_rd_rsp_t = bqt_link_rd_rsp_t,
    parameter type      free_t        = bqt_free_t,
    parameter type      release_t     = bqt_release_t,
    parameter type      out_stat_t    = bqt_out_stat_t,
    parameter type      xcharge_t     = bqt_xcharge_t,
    parameter type      csr_req_t     = bqt_csr_req_t,
    parameter type      csr_rsp_t     = bqt_csr_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Descriptors
    input  desc_t     desc,
    input  xdesc_t    xdesc,
    output xfree_t    xfree,
    output desc_pop_t desc_pop,

    // Cell and link reads, cell return
    output read_bank_t   read_bank,
    output cell_rd_req_t rd_req,
    input  cell_rd_rsp_t rd_rsp,
    output link_rd_req_t link_rd_req,
    input  link_rd_rsp_t link_rd_rsp,
    output free_t        free_out,

    // Releases, statistics and express charging
    output release_t                  release_out,
    output out_stat_t                 out_stat,
    output xcharge_t                  xcharge,
    input  logic      [CFG.ports-1:0] xcap_ok,

    // Ports
    output logic [CFG.ports-1:0]                port_enable,
    input  logic [CFG.ports-1:0][NUM_PRIOS-1:0] pfc_pause,
    input  logic [CFG.ports-1:0]                credit_return,

    // Egress stream
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [     DATA_W-1:0] m_axis_tdata,
    output logic [     KEEP_W-1:0] m_axis_tkeep,
    output logic                   m_axis_tlast,
    output logic [     PORT_W-1:0] m_axis_tdest,
    output logic [TUSER_OUT_W-1:0] m_axis_tuser,

    // Register access
    input  csr_req_t csr_req,
    output csr_rsp_t csr_rsp
);

  // ==========================================================================
  // Internal signals
  // ==========================================================================

  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned LIST_INDEX_W = $clog2(NUM_PRIOS * CFG.desc_depth);

  logic           [       PORTS-1:0]                   express_ready;
  logic           [       PORTS-1:0][      CELL_W-1:0] express_packet;
  logic           [       PORTS-1:0]                   express_single;
  logic           [       PORTS-1:0]                   sched_ready;
  logic           [       PORTS-1:0][      PRIO_W-1:0] sched_prio;
  logic           [       PORTS-1:0][LIST_INDEX_W-1:0] sched_index;
  logic           [       PORTS-1:0][      CELL_W-1:0] sched_packet;
  logic           [       PORTS-1:0]                   sched_single;

  logic                                                issue_valid;
  logic                                                pop_valid;
  logic           [PORT_INDEX_W-1:0]                   issue_port;
  logic                                                issue_start;
  logic                                                issue_express;
  logic           [      PRIO_W-1:0]                   issue_prio;
  logic           [LIST_INDEX_W-1:0]                   issue_index;
  logic           [     QUEUE_W-1:0]                   head_queue;
  bqt_attr_t                                           head_attr;
  logic           [        TS_W-1:0]                   head_timestamp;

  logic           [       PORTS-1:0]                   credit_ok;
  logic           [       PORTS-1:0]                   credit_hungry;
  logic                                                space_ok;
  logic                                                grant_valid;

  logic                                                beat_valid;
  logic           [PORT_INDEX_W-1:0]                   beat_port;
  logic                                                beat_last;
  logic           [      LAST_W-1:0]                   beat_last_bytes;
  bqt_tuser_out_t                                      beat_user;

  // ==========================================================================
  // Descriptor FIFOs
  // ==========================================================================

  assign pop_valid = issue_valid && issue_start;

  bqt_deq_queues #(
      .CFG    (CFG),
      .desc_t (desc_t),
      .xdesc_t(xdesc_t)
  ) u_queues (
      .clk           (clk),
      .rst_n         (rst_n),
      .desc          (desc),
      .xdesc         (xdesc),
      .pfc_pause     (pfc_pause),
      .pop_valid     (pop_valid),
      .pop_express   (issue_express),
      .pop_port      (issue_port),
      .pop_prio      (issue_prio),
      .pop_index     (issue_index),
      .express_ready (express_ready),
      .express_packet(express_packet),
      .express_single(express_single),
      .sched_ready   (sched_ready),
      .sched_prio    (sched_prio),
      .sched_index   (sched_index),
      .sched_packet  (sched_packet),
      .sched_single  (sched_single),
      .head_queue    (head_queue),
      .head_attr     (head_attr),
      .head_timestamp(head_timestamp)
  );

  // ==========================================================================
  // Read arbiter and pipeline
  // ==========================================================================

  logic [PORTS-1:0] frame_open;

  bqt_deq_read #(
      .CFG          (CFG),
      .xfree_t      (xfree_t),
      .desc_pop_t   (desc_pop_t),
      .read_bank_t  (read_bank_t),
      .cell_rd_req_t(cell_rd_req_t),
      .link_rd_req_t(link_rd_req_t),
      .link_rd_rsp_t(link_rd_rsp_t),
      .free_t       (free_t),
      .release_t    (release_t),
      .out_stat_t   (out_stat_t),
      .xcharge_t    (xcharge_t)
  ) u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .express_ready  (express_ready),
      .express_packet (express_packet),
      .express_single (express_single),
      .sched_ready    (sched_ready),
      .sched_prio     (sched_prio),
      .sched_index    (sched_index),
      .sched_packet   (sched_packet),
      .sched_single   (sched_single),
      .issue_valid    (issue_valid),
      .issue_port     (issue_port),
      .issue_start    (issue_start),
      .issue_express  (issue_express),
      .issue_prio     (issue_prio),
      .issue_index    (issue_index),
      .head_queue     (head_queue),
      .head_attr      (head_attr),
      .head_timestamp (head_timestamp),
      .port_enable    (port_enable),
      .credit_ok      (credit_ok),
      .credit_hungry  (credit_hungry),
      .xcap_ok        (xcap_ok),
      .space_ok       (space_ok),
      .grant_valid    (grant_valid),
      .read_bank      (read_bank),
      .rd_req         (rd_req),
      .link_rd_req    (link_rd_req),
      .link_rd_rsp    (link_rd_rsp),
      .free_out       (free_out),
      .beat_valid     (beat_valid),
      .beat_port      (beat_port),
      .beat_last      (beat_last),
      .beat_last_bytes(beat_last_bytes),
      .beat_user      (beat_user),
      .desc_pop       (desc_pop),
      .xfree          (xfree),
      .release_out    (release_out),
      .out_stat       (out_stat),
      .xcharge        (xcharge),
      .frame_open     (frame_open)
  );

  // ==========================================================================
  // Egress
  // ==========================================================================

  bqt_deq_egress #(
      .CFG(CFG)
  ) u_egress (
      .clk            (clk),
      .rst_n          (rst_n),
      .reserve        (grant_valid),
      .space_ok       (space_ok),
      .beat_valid     (beat_valid),
      .beat_data      (rd_rsp.data),
      .beat_port      (beat_port),
      .beat_last      (beat_last),
      .beat_last_bytes(beat_last_bytes),
      .beat_user      (beat_user),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tdest   (m_axis_tdest),
      .m_axis_tuser   (m_axis_tuser)
  );

  // ==========================================================================
  // Registers and credits
  // ==========================================================================

  bqt_deq_csr #(
      .CFG      (CFG),
      .csr_req_t(csr_req_t),
      .csr_rsp_t(csr_rsp_t)
  ) u_csr (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .csr_req      (csr_req),
      .csr_rsp      (csr_rsp),
      .credit_return(credit_return),
      .frame_open   (frame_open),
      .take_valid   (issue_valid),
      .take_port    (issue_port),
      .credit_ok    (credit_ok),
      .credit_hungry(credit_hungry),
      .port_enable  (port_enable)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_deq_read_response :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid == rd_rsp.valid)
  else $error("cell read data out of step with the read pipeline");
`endif

endmodule
