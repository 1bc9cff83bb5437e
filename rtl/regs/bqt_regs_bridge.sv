// ============================================================================
// bqt_regs_bridge.sv
// Register crossing and window decode of the five units
// ============================================================================

module bqt_regs_bridge
  import bqt_pkg::*;
#(
    // Kept for a uniform interface, nothing in this module depends on size
    /* verilator lint_off UNUSEDPARAM */
    parameter bqt_cfg_t CFG       = BQT_CFG_FULL,
    /* verilator lint_on UNUSEDPARAM */
    parameter type      csr_req_t = bqt_csr_req_t,
    parameter type      csr_rsp_t = bqt_csr_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic core_ready,

    // Bridge, driven from APB-domain flops
    input  csr_req_t                  cross_req,
    input  logic                      cross_ready_echo,
    output logic                      cross_ready,
    output logic     [           1:0] cross_state,
    output logic     [CSR_DATA_W-1:0] cross_rdata,
    output logic                      cross_error,

    // Unit register access
    output csr_req_t adm_csr_req,
    input  csr_rsp_t adm_csr_rsp,
    output csr_req_t sched_csr_req,
    input  csr_rsp_t sched_csr_rsp,
    output csr_req_t shp_csr_req,
    input  csr_rsp_t shp_csr_rsp,
    output csr_req_t deq_csr_req,
    input  csr_rsp_t deq_csr_rsp,
    output csr_req_t stats_csr_req,
    input  csr_rsp_t stats_csr_rsp
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  typedef enum logic [2:0] {
    TARGET_ADM   = 3'd0,
    TARGET_SCHED = 3'd1,
    TARGET_SHP   = 3'd2,
    TARGET_DEQ   = 3'd3,
    TARGET_STATS = 3'd4,
    TARGET_NONE  = 3'd5
  } target_e;

  localparam int unsigned NUM_TARGETS = 5;
  localparam int unsigned RESPONSE_BOUND = 64;

  // ==========================================================================
  // Window decode
  // ==========================================================================

  function automatic target_e decode(logic [3:0] window);
    if (window[3:2] == WIN_QSTAT) begin
      return TARGET_STATS;
    end
    unique case (window)
      WIN_REGS:     return TARGET_STATS;
      WIN_ADM:      return TARGET_ADM;
      WIN_ADM_QCFG: return TARGET_ADM;
      WIN_SCHED:    return TARGET_SCHED;
      WIN_SHP:      return TARGET_SHP;
      WIN_DEQ:      return TARGET_DEQ;
      default:      return TARGET_NONE;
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

  assign adm_csr_req = req_by_target[TARGET_ADM];
  assign sched_csr_req = req_by_target[TARGET_SCHED];
  assign shp_csr_req = req_by_target[TARGET_SHP];
  assign deq_csr_req = req_by_target[TARGET_DEQ];
  assign stats_csr_req = req_by_target[TARGET_STATS];

  assign rsp_by_target[TARGET_ADM] = adm_csr_rsp;
  assign rsp_by_target[TARGET_SCHED] = sched_csr_rsp;
  assign rsp_by_target[TARGET_SHP] = shp_csr_rsp;
  assign rsp_by_target[TARGET_DEQ] = deq_csr_rsp;
  assign rsp_by_target[TARGET_STATS] = stats_csr_rsp;

endmodule
