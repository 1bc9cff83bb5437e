// ============================================================================
// bqt_tb_gate.sv
// Netlist beside the RTL, compared port by port
// ============================================================================

// Bound into the top-level testbench. The synthesized netlist (its modules
// renamed with the prefix bqt_gate_) gets the same inputs as the RTL and
// starts from unknown state. From a few cycles after each reset is released,
// every control output must be known and every output must equal the RTL's.
module bqt_tb_gate
  import bqt_pkg::*;
#(
    parameter bqt_cfg_t CFG = BQT_CFG_FULL
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                pclk,
    input logic                                presetn,

    input logic                                s_axis_tvalid,
    input logic [DATA_W-1:0]                   s_axis_tdata,
    input logic [KEEP_W-1:0]                   s_axis_tkeep,
    input logic                                s_axis_tlast,
    input logic [TUSER_IN_W-1:0]               s_axis_tuser,
    input logic                                m_axis_tready,
    input logic [CFG.ports-1:0]                credit_return,
    input logic [CFG.ports-1:0][NUM_PRIOS-1:0] pfc_pause,
    input logic                                psel,
    input logic                                penable,
    input logic                                pwrite,
    input logic [CSR_ADDR_W-1:0]               paddr,
    input logic [CSR_DATA_W-1:0]               pwdata,
    input logic [3:0]                          pstrb,
    input logic [2:0]                          pprot,

    input logic                                s_axis_tready,
    input logic                                m_axis_tvalid,
    input logic [DATA_W-1:0]                   m_axis_tdata,
    input logic [KEEP_W-1:0]                   m_axis_tkeep,
    input logic                                m_axis_tlast,
    input logic [PORT_W-1:0]                   m_axis_tdest,
    input logic [TUSER_OUT_W-1:0]              m_axis_tuser,
    input logic [CFG.ports-1:0][NUM_PRIOS-1:0] pfc_xoff,
    input logic                                pready,
    input logic [CSR_DATA_W-1:0]               prdata,
    input logic                                pslverr
);

  // ==========================================================================
  // Netlist
  // ==========================================================================

  logic                                gate_s_axis_tready;
  logic                                gate_m_axis_tvalid;
  logic [DATA_W-1:0]                   gate_m_axis_tdata;
  logic [KEEP_W-1:0]                   gate_m_axis_tkeep;
  logic                                gate_m_axis_tlast;
  logic [PORT_W-1:0]                   gate_m_axis_tdest;
  logic [TUSER_OUT_W-1:0]              gate_m_axis_tuser;
  logic [CFG.ports-1:0][NUM_PRIOS-1:0] gate_pfc_xoff;
  logic                                gate_pready;
  logic [CSR_DATA_W-1:0]               gate_prdata;
  logic                                gate_pslverr;

  bqt_gate_top u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(gate_s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(gate_m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (gate_m_axis_tdata),
      .m_axis_tkeep (gate_m_axis_tkeep),
      .m_axis_tlast (gate_m_axis_tlast),
      .m_axis_tdest (gate_m_axis_tdest),
      .m_axis_tuser (gate_m_axis_tuser),
      .credit_return(credit_return),
      .pfc_pause    (pfc_pause),
      .pfc_xoff     (gate_pfc_xoff),
      .pclk         (pclk),
      .presetn      (presetn),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (gate_pready),
      .prdata       (gate_prdata),
      .pslverr      (gate_pslverr)
  );

  // ==========================================================================
  // Reset exit
  // ==========================================================================

  // The reset synchronizers take two edges, so compare from the fourth
  localparam int unsigned SETTLE = 4;

  int unsigned core_since_reset;
  int unsigned apb_since_reset;
  bit          core_seen_reset;
  bit          apb_seen_reset;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      core_since_reset <= 0;
      core_seen_reset  <= 1'b1;
    end else if (core_since_reset < SETTLE) begin
      core_since_reset <= core_since_reset + 1;
    end
  end

  always @(posedge pclk) begin
    if (presetn !== 1'b1) begin
      apb_since_reset <= 0;
      apb_seen_reset  <= 1'b1;
    end else if (apb_since_reset < SETTLE) begin
      apb_since_reset <= apb_since_reset + 1;
    end
  end

  // ==========================================================================
  // Core clock outputs
  // ==========================================================================

  longint unsigned core_compared;
  longint unsigned beats_compared;
  longint unsigned apb_compared;
  longint unsigned reads_compared;
  int unsigned     mismatches;

  task automatic differ(string name, string clock_name);
    mismatches++;
    if (mismatches <= 20) begin
      $error("gate: %s differs from the RTL at %0t (%s)", name, $time, clock_name);
    end
  endtask

  // Sampled just before the edge, as the testbench's own checks do
  always @(negedge clk) begin
    if (core_seen_reset && core_since_reset >= SETTLE && rst_n === 1'b1) begin
      core_compared++;
      if ($isunknown(gate_s_axis_tready) || gate_s_axis_tready !== s_axis_tready) begin
        differ("s_axis_tready", "clk");
      end
      if ($isunknown(gate_m_axis_tvalid) || gate_m_axis_tvalid !== m_axis_tvalid) begin
        differ("m_axis_tvalid", "clk");
      end
      if ($isunknown(gate_pfc_xoff) || gate_pfc_xoff !== pfc_xoff) begin
        differ("pfc_xoff", "clk");
      end
      if (m_axis_tvalid === 1'b1) begin
        beats_compared++;
        if (gate_m_axis_tdata !== m_axis_tdata || gate_m_axis_tkeep !== m_axis_tkeep ||
            gate_m_axis_tlast !== m_axis_tlast || gate_m_axis_tdest !== m_axis_tdest ||
            gate_m_axis_tuser !== m_axis_tuser) begin
          differ("m_axis beat", "clk");
        end
      end
    end
  end

  // ==========================================================================
  // APB clock outputs
  // ==========================================================================

  always @(negedge pclk) begin
    if (apb_seen_reset && apb_since_reset >= SETTLE && presetn === 1'b1) begin
      apb_compared++;
      if ($isunknown(gate_pready) || gate_pready !== pready) begin
        differ("pready", "pclk");
      end
      if ($isunknown(gate_pslverr) || gate_pslverr !== pslverr) begin
        differ("pslverr", "pclk");
      end
      if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b0) begin
        reads_compared++;
        if (gate_prdata !== prdata) begin
          differ("prdata", "pclk");
        end
      end
    end
  end

  // ==========================================================================
  // Summary
  // ==========================================================================

  // A run that compared nothing is a failure, not a pass
  final begin
    $display("gate: %0d core cycles, %0d egress beats, %0d APB cycles, %0d reads compared, %0d mismatches",
             core_compared, beats_compared, apb_compared, reads_compared, mismatches);
    if (core_compared == 0 || apb_compared == 0 || beats_compared == 0 || reads_compared == 0) begin
      $error("gate: nothing compared on one of the clocks");
    end else if (mismatches == 0) begin
      $display("gate: netlist equal to the RTL at every compared port");
    end
  end

endmodule

bind bqt_tb bqt_tb_gate #(
    .CFG(CFG)
) u_tb_gate (
    .clk          (clk),
    .rst_n        (rst_n),
    .pclk         (pclk),
    .presetn      (presetn),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tkeep (s_axis_tkeep),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tuser (s_axis_tuser),
    .m_axis_tready(m_axis_tready),
    .credit_return(credit_return),
    .pfc_pause    (pfc_pause),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tdest (m_axis_tdest),
    .m_axis_tuser (m_axis_tuser),
    .pfc_xoff     (pfc_xoff),
    .pready       (pready),
    .prdata       (prdata),
    .pslverr      (pslverr)
);
