// ============================================================================
// bqt_top_netlist.sv
// Netlist shell under the RTL top's name
// ============================================================================

// Stands in for the RTL top in the top-level testbench. The synthesized
// netlist (its modules renamed with the prefix bqt_gate_) runs in four states
// from unknown values, and the reference model checks it as it checks the RTL.
//
// The testbench also reads a few inter-unit signals of the top. Their net
// names are gone from the netlist, so they are taken here from the ports of
// the unit that receives them, where synthesis keeps them whole. The ingress
// port of a decision report is read by no unit, so synthesis removes it. It
// is then given as -1, which tells the model that the field was not observed.
module bqt_top
  import bqt_pkg::*;
#(
    parameter bqt_cfg_t CFG = BQT_CFG_FULL
) (
    input logic clk,
    input logic rst_n,

    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [    DATA_W-1:0] s_axis_tdata,
    input  logic [    KEEP_W-1:0] s_axis_tkeep,
    input  logic                  s_axis_tlast,
    input  logic [TUSER_IN_W-1:0] s_axis_tuser,

    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [     DATA_W-1:0] m_axis_tdata,
    output logic [     KEEP_W-1:0] m_axis_tkeep,
    output logic                   m_axis_tlast,
    output logic [     PORT_W-1:0] m_axis_tdest,
    output logic [TUSER_OUT_W-1:0] m_axis_tuser,

    input  logic [CFG.ports-1:0]                credit_return,
    input  logic [CFG.ports-1:0][NUM_PRIOS-1:0] pfc_pause,
    output logic [CFG.ports-1:0][NUM_PRIOS-1:0] pfc_xoff,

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
    output logic                  pslverr
);

  // ==========================================================================
  // Netlist
  // ==========================================================================

  bqt_gate_top u_gate (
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
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tuser (m_axis_tuser),
      .credit_return(credit_return),
      .pfc_pause    (pfc_pause),
      .pfc_xoff     (pfc_xoff),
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

  // ==========================================================================
  // Signals read by the testbench
  // ==========================================================================

  typedef struct {
    logic             valid;
    logic [QID_W-1:0] qid;
    int               in_port;
    logic             accepted;
    bqt_reason_e      reason;
  } stat_view_t;

  bqt_in_stat_t                    stat_bits;
  stat_view_t                      in_stat;
  bqt_enq_req_t                    enq_req;
  logic                            enq_ready;
  logic         [   CFG.ports-1:0] port_cir_ok;
  logic         [   CFG.ports-1:0] port_pir_ok;
  logic         [   CFG.sites-1:0] site_cir_ok;
  logic         [   CFG.sites-1:0] site_pir_ok;
  logic         [CFG.services-1:0] service_cir_ok;
  logic         [CFG.services-1:0] service_pir_ok;
  logic         [   CFG.ports-1:0] xcap_ok;

  // Decision report at the register unit's input, one line a bit that
  // synthesis kept. The bits it removed stay unknown.
  `include "bqt_gate_stat_taps.svh"

  assign in_stat.valid    = stat_bits.valid;
  assign in_stat.qid      = stat_bits.qid;
  assign in_stat.in_port  = $isunknown(stat_bits.in_port) ? -1 : int'(stat_bits.in_port);
  assign in_stat.accepted = stat_bits.accepted;
  assign in_stat.reason   = stat_bits.reason;

  // Enqueue at the queue manager's input
  assign enq_req          = u_gate.u_qm.enq_req;
  assign enq_ready        = u_gate.u_qm.enq_ready;

  // Rate flags at the shaper's outputs
  assign port_cir_ok      = u_gate.u_shp.port_cir_ok;
  assign port_pir_ok      = u_gate.u_shp.port_pir_ok;
  assign site_cir_ok      = u_gate.u_shp.site_cir_ok;
  assign site_pir_ok      = u_gate.u_shp.site_pir_ok;
  assign service_cir_ok   = u_gate.u_shp.service_cir_ok;
  assign service_pir_ok   = u_gate.u_shp.service_pir_ok;
  assign xcap_ok          = u_gate.u_shp.xcap_ok;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Each reset passes two synchronizer stages, so outputs are checked from
  // the fourth edge after its release
  localparam int unsigned SETTLE = 4;

  int unsigned core_since_reset;
  int unsigned apb_since_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_since_reset <= 0;
    end else if (core_since_reset < SETTLE) begin
      core_since_reset <= core_since_reset + 1;
    end
  end

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_since_reset <= 0;
    end else if (apb_since_reset < SETTLE) begin
      apb_since_reset <= apb_since_reset + 1;
    end
  end

  assert property (@(negedge clk) disable iff (core_since_reset < SETTLE) !$isunknown(
      {s_axis_tready, m_axis_tvalid, pfc_xoff}
  ))
  else
    $error("gate: unknown core control output (tready %b tvalid %b)", s_axis_tready, m_axis_tvalid);

  assert property (@(negedge pclk) disable iff (apb_since_reset < SETTLE) !$isunknown(
      {pready, pslverr}
  ))
  else $error("gate: unknown APB control output (pready %b pslverr %b)", pready, pslverr);

endmodule
