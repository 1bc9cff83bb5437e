// ============================================================================
// bqt_cls_tb.sv
// Classifier self-checking top-level testbench
// ============================================================================

module bqt_cls_tb #(
    parameter bit SMALL = 1'b0
);
  import bqt_pkg::DATA_W;
  import bqt_pkg::KEEP_W;
  import bqt_pkg::TUSER_IN_W;
  import bqt_pkg::PORT_W;
  import bqt_pkg::QID_W;
  import bqt_pkg::PRIO_W;
  import bqt_pkg::COLOR_W;
  import bqt_pkg::CSR_ADDR_W;
  import bqt_pkg::CSR_DATA_W;
  import bqt_cls_pkg::*;
  import bqt_cls_tb_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // The port tables and counters take the low bits of the tuser port
  localparam bqt_cls_cfg_t CFG         = SMALL ? BQT_CLS_CFG_SMALL : BQT_CLS_CFG_FULL;
  localparam int           PORTS       = CFG.ports;
  localparam int           WIRE_PORTS  = 1 << PORT_W;
  localparam realtime      CORE_HALF   = 1389ps;
  localparam int           QID_EXPRESS = CFG.services * CLASSES;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  `include "bqt_cls_tb_ports.svh"

  bqt_cls_top #(
      .CFG(CFG)
  ) u_dut (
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

  // ==========================================================================
  // Stream checks, registers, resets and traffic helpers
  // ==========================================================================

  `include "bqt_cls_tb_core.svh"

  // ==========================================================================
  // Egress backpressure
  // ==========================================================================

  // Random runs of ready and not ready, or a fixed pattern of tready_on
  // cycles high and tready_off low
  always @(posedge clk) begin
    if (tready_hold) begin
      m_axis_tready <= 1'b0;
      tready_run    <= 0;
    end else if (tready_run > 0) begin
      tready_run <= tready_run - 1;
    end else if (tready_off != 0) begin
      m_axis_tready <= !m_axis_tready;
      tready_run    <= (m_axis_tready ? tready_off : tready_on) - 1;
    end else begin
      m_axis_tready <= tready_low_percent == 0 || $urandom_range(99) >= tready_low_percent;
      tready_run    <= tready_low_percent == 0 ? 0 : $urandom_range(7);
    end
  end

  `include "bqt_cls_tb_regs.svh"
  `include "bqt_cls_tb_branch.svh"
  `include "bqt_cls_tb_traffic.svh"

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "bqt_cls_test_smoke.svh"
  `include "bqt_cls_test_parse.svh"
  `include "bqt_cls_test_police.svh"
  `include "bqt_cls_test_errors.svh"
  `include "bqt_cls_test_express.svh"
  `include "bqt_cls_test_rate.svh"
  `include "bqt_cls_test_latency.svh"
  `include "bqt_cls_test_lookup.svh"
  `include "bqt_cls_test_backpressure.svh"
  `include "bqt_cls_test_resets.svh"
  `include "bqt_cls_test_sweep_race.svh"
  `include "bqt_cls_test_table_writes.svh"
  `include "bqt_cls_test_policer_bounds.svh"
  `include "bqt_cls_test_port_index.svh"
  `include "bqt_cls_test_entry_fields.svh"
  `include "bqt_cls_test_registers.svh"
  `include "bqt_cls_test_random.svh"

  initial begin
    string path;
    int    seed;
    int    count;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("FRAMES=%s", path)) path = "dv/tests/cases/cls_frames.hex";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    apb_trace      = $test$plusargs("APB_TRACE");
    egress_trace   = $test$plusargs("EGRESS_TRACE");
    holdback_trace = $test$plusargs("HOLDBACK_TRACE");

    frame_library = new();
    count   = frame_library.load(path);
    if (count <= 0) $fatal(1, "frame library %s not readable", path);
    $display("TEST %s: %0d frames in %s, %s configuration", test_name, count, path,
             SMALL ? "reduced" : "full");

    m_axis_tready = 1'b1;
    power_on();
    wait_core_ready();

    // Each test runs in a fork of its own, so that Verilator makes it a C++
    // function of its own
    case (test_name)
      "smoke":   fork test_smoke(); join
      "parse":   fork test_parse(); join
      "police":  fork test_police(); join
      "errors":  fork test_errors(); join
      "express": fork test_express(); join
      "rate":    fork test_rate(); join
      "latency": fork test_latency(); join
      "lookup":  fork test_lookup(); join
      "backpressure": fork test_backpressure(); join
      "resets":  fork test_resets(); join
      "sweep_race": fork test_sweep_race(); join
      "table_writes": fork test_table_writes(); join
      "policer_bounds": fork test_policer_bounds(); join
      "port_index": fork test_port_index(); join
      "entry_fields": fork test_entry_fields(); join
      "registers": fork test_registers(); join
      "random":  fork test_random(); join
      default:   tb_error($sformatf("unknown test %s", test_name));
    endcase

    finish_test();
  end

endmodule
