// ============================================================================
// bqt_cls_top.sv
// Classifier and two-level policer top level
// ============================================================================

module bqt_cls_top
  import bqt_pkg::DATA_W;
  import bqt_pkg::KEEP_W;
  import bqt_pkg::TUSER_IN_W;
  import bqt_pkg::CSR_ADDR_W;
  import bqt_pkg::CSR_DATA_W;
  import bqt_pkg::bqt_csr_req_t;
  import bqt_pkg::bqt_csr_rsp_t;
  import bqt_cls_pkg::*;
#(
    parameter bqt_cls_cfg_t CFG = BQT_CLS_CFG_FULL
) (
    // Core clock domain
    input  logic                   clk,
    input  logic                   rst_n,

    // Ingress stream from the MACs
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [DATA_W-1:0]      s_axis_tdata,
    input  logic [KEEP_W-1:0]      s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic [CLS_TUSER_W-1:0] s_axis_tuser,

    // Egress stream to the traffic manager
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [DATA_W-1:0]      m_axis_tdata,
    output logic [KEEP_W-1:0]      m_axis_tkeep,
    output logic                   m_axis_tlast,
    output logic [TUSER_IN_W-1:0]  m_axis_tuser,

    // APB clock domain
    input  logic                   pclk,
    input  logic                   presetn,
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  logic [CSR_ADDR_W-1:0]  paddr,
    input  logic [CSR_DATA_W-1:0]  pwdata,
    input  logic [3:0]             pstrb,
    input  logic [2:0]             pprot,
    output logic                   pready,
    output logic [CSR_DATA_W-1:0]  prdata,
    output logic                   pslverr
);

  // ==========================================================================
  // Resets
  // ==========================================================================

  logic core_rst_n;
  logic apb_rst_n;

  bqt_reset_sync u_core_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  bqt_reset_sync u_apb_reset (
      .clk      (pclk),
      .rst_n_in (presetn),
      .rst_n_out(apb_rst_n)
  );

  // ==========================================================================
  // Inter-unit signals
  // ==========================================================================

  logic               lookup_init_done;
  logic               police_init_done;
  logic               regs_init_done;
  logic               core_ready;

  logic [TIME_W-1:0]  now;
  bqt_cls_hdr_t       hdr;
  bqt_cls_parsed_t    parsed;
  bqt_cls_class_t     classified;
  bqt_cls_decision_t  decision;
  bqt_cls_rd_req_t    rd_req;
  bqt_cls_rd_rsp_t    rd_rsp;
  bqt_cls_free_t      frame_free;
  bqt_cls_port_stat_t port_stat;
  bqt_cls_svc_stat_t  svc_stat;

  bqt_csr_req_t       lookup_csr_req;
  bqt_csr_rsp_t       lookup_csr_rsp;
  bqt_csr_req_t       police_csr_req;
  bqt_csr_rsp_t       police_csr_rsp;

  // Traffic starts once every table has been swept
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_ready <= 1'b0;
    end else begin
      core_ready <= lookup_init_done && police_init_done && regs_init_done;
    end
  end

  // ==========================================================================
  // Ingress and frame buffer
  // ==========================================================================

  bqt_cls_buf #(
      .CFG     (CFG),
      .hdr_t   (bqt_cls_hdr_t),
      .rd_req_t(bqt_cls_rd_req_t),
      .rd_rsp_t(bqt_cls_rd_rsp_t),
      .free_t  (bqt_cls_free_t)
  ) u_buf (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .core_ready   (core_ready),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .now          (now),
      .hdr          (hdr),
      .rd_req       (rd_req),
      .rd_rsp       (rd_rsp),
      .frame_free   (frame_free)
  );

  // ==========================================================================
  // Parser
  // ==========================================================================

  bqt_cls_parse #(
      .CFG     (CFG),
      .hdr_t   (bqt_cls_hdr_t),
      .parsed_t(bqt_cls_parsed_t)
  ) u_parse (
      .clk   (clk),
      .rst_n (core_rst_n),
      .hdr   (hdr),
      .parsed(parsed)
  );

  // ==========================================================================
  // Lookup
  // ==========================================================================

  bqt_cls_lookup #(
      .CFG      (CFG),
      .parsed_t (bqt_cls_parsed_t),
      .class_t  (bqt_cls_class_t),
      .csr_req_t(bqt_csr_req_t),
      .csr_rsp_t(bqt_csr_rsp_t)
  ) u_lookup (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .init_done (lookup_init_done),
      .parsed    (parsed),
      .classified(classified),
      .csr_req   (lookup_csr_req),
      .csr_rsp   (lookup_csr_rsp)
  );

  // ==========================================================================
  // Policer
  // ==========================================================================

  bqt_cls_police #(
      .CFG        (CFG),
      .class_t    (bqt_cls_class_t),
      .decision_t (bqt_cls_decision_t),
      .port_stat_t(bqt_cls_port_stat_t),
      .svc_stat_t (bqt_cls_svc_stat_t),
      .csr_req_t  (bqt_csr_req_t),
      .csr_rsp_t  (bqt_csr_rsp_t)
  ) u_police (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .init_done (police_init_done),
      .now       (now),
      .classified(classified),
      .decision  (decision),
      .port_stat (port_stat),
      .svc_stat  (svc_stat),
      .csr_req   (police_csr_req),
      .csr_rsp   (police_csr_rsp)
  );

  // ==========================================================================
  // Egress
  // ==========================================================================

  bqt_cls_egress #(
      .CFG       (CFG),
      .decision_t(bqt_cls_decision_t),
      .rd_req_t  (bqt_cls_rd_req_t),
      .rd_rsp_t  (bqt_cls_rd_rsp_t),
      .free_t    (bqt_cls_free_t)
  ) u_egress (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .decision     (decision),
      .rd_req       (rd_req),
      .rd_rsp       (rd_rsp),
      .frame_free   (frame_free),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser)
  );

  // ==========================================================================
  // Registers and statistics
  // ==========================================================================

  bqt_cls_regs #(
      .CFG        (CFG),
      .csr_req_t  (bqt_csr_req_t),
      .csr_rsp_t  (bqt_csr_rsp_t),
      .port_stat_t(bqt_cls_port_stat_t),
      .svc_stat_t (bqt_cls_svc_stat_t)
  ) u_regs (
      .pclk          (pclk),
      .presetn       (apb_rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .clk           (clk),
      .rst_n         (core_rst_n),
      .core_ready    (core_ready),
      .init_done     (regs_init_done),
      .lookup_csr_req(lookup_csr_req),
      .lookup_csr_rsp(lookup_csr_rsp),
      .police_csr_req(police_csr_req),
      .police_csr_rsp(police_csr_rsp),
      .port_stat     (port_stat),
      .svc_stat      (svc_stat)
  );

endmodule
