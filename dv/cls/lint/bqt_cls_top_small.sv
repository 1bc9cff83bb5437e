// ============================================================================
// bqt_cls_top_small.sv
// Classifier top in its reduced configuration
// ============================================================================

module bqt_cls_top_small
  import bqt_pkg::DATA_W;
  import bqt_pkg::KEEP_W;
  import bqt_pkg::TUSER_IN_W;
  import bqt_pkg::CSR_ADDR_W;
  import bqt_pkg::CSR_DATA_W;
  import bqt_cls_pkg::CLS_TUSER_W;
  import bqt_cls_pkg::BQT_CLS_CFG_SMALL;
(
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

  bqt_cls_top #(
      .CFG(BQT_CLS_CFG_SMALL)
  ) u_cls (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .pclk         (pclk),
      .presetn      (presetn),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr)
  );

endmodule
