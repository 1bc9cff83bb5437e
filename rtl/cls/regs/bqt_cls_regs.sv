// ============================================================================
// bqt_cls_regs.sv
// Classifier APB slave, clock crossing and statistics
// ============================================================================

module bqt_cls_regs
  import bqt_pkg::CSR_ADDR_W;
  import bqt_pkg::CSR_DATA_W;
  import bqt_cls_pkg::*;
#(
    parameter bqt_cls_cfg_t CFG         = BQT_CLS_CFG_FULL,
    parameter type          csr_req_t   = bqt_pkg::bqt_csr_req_t,
    parameter type          csr_rsp_t   = bqt_pkg::bqt_csr_rsp_t,
    parameter type          port_stat_t = bqt_cls_port_stat_t,
    parameter type          svc_stat_t  = bqt_cls_svc_stat_t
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
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    // Unit register access
    output csr_req_t lookup_csr_req,
    input  csr_rsp_t lookup_csr_rsp,
    output csr_req_t police_csr_req,
    input  csr_rsp_t police_csr_rsp,

    // Statistics events
    input port_stat_t port_stat,
    input svc_stat_t  svc_stat
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  typedef enum logic [2:0] {
    TARGET_PORT   = 3'd0,
    TARGET_LOOKUP = 3'd1,
    TARGET_POLICE = 3'd2,
    TARGET_SVC    = 3'd3,
    TARGET_NONE   = 3'd4
  } target_e;

  localparam int unsigned NUM_TARGETS = 4;
  localparam int unsigned RESPONSE_BOUND = 64;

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
      .csr_req_t(csr_req_t),
      .ID_VALUE (CLS_ID_VALUE)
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
  // Window decode
  // ==========================================================================

  function automatic target_e decode(logic [3:0] window);
    unique case (window)
      CLS_WIN_GLOBAL:  return TARGET_PORT;
      CLS_WIN_LOOKUP:  return TARGET_LOOKUP;
      CLS_WIN_POLICE:  return TARGET_POLICE;
      CLS_WIN_SVCSTAT: return TARGET_SVC;
      default:         return TARGET_NONE;
    endcase
  endfunction

  // ==========================================================================
  // Clock crossing
  // ==========================================================================

  logic     [            3:0] held_window;
  target_e                    held_target;
  csr_req_t [NUM_TARGETS-1:0] req_by_target;
  csr_rsp_t [NUM_TARGETS-1:0] rsp_by_target;

  // Unmapped windows are answered by the crossing with an error
  assign held_target = decode(held_window);

  bqt_regs_cross #(
      .csr_req_t     (csr_req_t),
      .csr_rsp_t     (csr_rsp_t),
      .UNITS         (NUM_TARGETS),
      .RESPONSE_BOUND(RESPONSE_BOUND)
  ) u_cross (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_ready      (core_ready),
      .cross_req       (cross_req),
      .cross_ready_echo(cross_ready_echo),
      .cross_ready     (cross_ready),
      .cross_state     (cross_state),
      .cross_rdata     (cross_rdata),
      .cross_error     (cross_error),
      .held_window     (held_window),
      .held_unit       (held_target),
      .unit_req        (req_by_target),
      .unit_rsp        (rsp_by_target)
  );

  assign lookup_csr_req = req_by_target[TARGET_LOOKUP];
  assign police_csr_req = req_by_target[TARGET_POLICE];

  csr_rsp_t port_csr_rsp;
  csr_rsp_t svc_csr_rsp;
  csr_rsp_t lookup_rsp;
  csr_rsp_t police_rsp;

  // A refused access reads zero whatever the unit left on its data
  always_comb begin
    lookup_rsp = lookup_csr_rsp;
    police_rsp = police_csr_rsp;
    if (lookup_csr_rsp.error) begin
      lookup_rsp.rdata = '0;
    end
    if (police_csr_rsp.error) begin
      police_rsp.rdata = '0;
    end
  end

  assign rsp_by_target[TARGET_PORT]   = port_csr_rsp;
  assign rsp_by_target[TARGET_LOOKUP] = lookup_rsp;
  assign rsp_by_target[TARGET_POLICE] = police_rsp;
  assign rsp_by_target[TARGET_SVC]    = svc_csr_rsp;

  // ==========================================================================
  // Counters
  // ==========================================================================

  bqt_cls_regs_port #(
      .CFG        (CFG),
      .csr_req_t  (csr_req_t),
      .csr_rsp_t  (csr_rsp_t),
      .port_stat_t(port_stat_t)
  ) u_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_stat(port_stat),
      .csr_req  (req_by_target[TARGET_PORT]),
      .csr_rsp  (port_csr_rsp)
  );

  bqt_cls_regs_svc #(
      .CFG       (CFG),
      .csr_req_t (csr_req_t),
      .csr_rsp_t (csr_rsp_t),
      .svc_stat_t(svc_stat_t)
  ) u_svc (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .svc_stat (svc_stat),
      .csr_req  (req_by_target[TARGET_SVC]),
      .csr_rsp  (svc_csr_rsp)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_cls_regs_id_local :
  assert property (@(posedge pclk) disable iff (!presetn)
      pready && !pslverr && paddr == CSR_ADDR_W'(CLS_ID) |-> !pwrite)
  else $error("write to ID accepted");
`endif

endmodule
