// ============================================================================
// bqt_regs.sv
// APB slave, clock crossing, register map and statistics
// ============================================================================

module bqt_regs
  import bqt_pkg::*;
#(
    parameter bqt_cfg_t CFG        = BQT_CFG_FULL,
    parameter type      csr_req_t  = bqt_csr_req_t,
    parameter type      csr_rsp_t  = bqt_csr_rsp_t,
    parameter type      in_stat_t  = bqt_in_stat_t,
    parameter type      out_stat_t = bqt_out_stat_t
) (
    // APB domain
    input  logic                  pclk,
    input  logic                  presetn,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [CSR_ADDR_W-1:0] paddr,
    input  logic [CSR_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [CSR_DATA_W-1:0] prdata,
    output logic                  pslverr,

    // Core domain
    input  logic               clk,
    input  logic               rst_n,
    input  logic               core_ready,
    output logic               init_done,
    input  logic [COUNT_W-1:0] free_cells,

    // Unit register access
    output csr_req_t adm_csr_req,
    input  csr_rsp_t adm_csr_rsp,
    output csr_req_t sched_csr_req,
    input  csr_rsp_t sched_csr_rsp,
    output csr_req_t shp_csr_req,
    input  csr_rsp_t shp_csr_rsp,
    output csr_req_t deq_csr_req,
    input  csr_rsp_t deq_csr_rsp,

    // Statistics events
    input in_stat_t  in_stat,
    input out_stat_t out_stat
);

  // ==========================================================================
  // APB domain
  // ==========================================================================

  csr_req_t                  cross_req;
  logic     [           1:0] cross_state;
  logic     [CSR_DATA_W-1:0] cross_rdata;
  logic                      cross_error;
  logic                      cross_ready;
  logic                      cross_ready_echo;
  logic                      unused_apb;

  // Every write writes the whole word, and protection is not checked
  assign unused_apb = ^{pstrb, pprot};

  bqt_regs_apb #(
      .CFG      (CFG),
      .csr_req_t(csr_req_t)
  ) u_apb (
      .pclk            (pclk),
      .presetn         (presetn),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .cross_req       (cross_req),
      .cross_state     (cross_state),
      .cross_rdata     (cross_rdata),
      .cross_error     (cross_error),
      .cross_ready     (cross_ready),
      .cross_ready_echo(cross_ready_echo)
  );

  // ==========================================================================
  // Core domain
  // ==========================================================================

  csr_req_t stats_csr_req;
  csr_rsp_t stats_csr_rsp;

  bqt_regs_bridge #(
      .CFG      (CFG),
      .csr_req_t(csr_req_t),
      .csr_rsp_t(csr_rsp_t)
  ) u_bridge (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_ready      (core_ready),
      .cross_req       (cross_req),
      .cross_ready_echo(cross_ready_echo),
      .cross_ready     (cross_ready),
      .cross_state     (cross_state),
      .cross_rdata     (cross_rdata),
      .cross_error     (cross_error),
      .adm_csr_req     (adm_csr_req),
      .adm_csr_rsp     (adm_csr_rsp),
      .sched_csr_req   (sched_csr_req),
      .sched_csr_rsp   (sched_csr_rsp),
      .shp_csr_req     (shp_csr_req),
      .shp_csr_rsp     (shp_csr_rsp),
      .deq_csr_req     (deq_csr_req),
      .deq_csr_rsp     (deq_csr_rsp),
      .stats_csr_req   (stats_csr_req),
      .stats_csr_rsp   (stats_csr_rsp)
  );

  bqt_regs_stats #(
      .CFG       (CFG),
      .csr_req_t (csr_req_t),
      .csr_rsp_t (csr_rsp_t),
      .in_stat_t (in_stat_t),
      .out_stat_t(out_stat_t)
  ) u_stats (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .free_cells(free_cells),
      .in_stat   (in_stat),
      .out_stat  (out_stat),
      .csr_req   (stats_csr_req),
      .csr_rsp   (stats_csr_rsp)
  );

endmodule
