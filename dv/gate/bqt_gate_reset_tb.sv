// ============================================================================
// bqt_gate_reset_tb.sv
// Netlist reset exit from unknown state
// ============================================================================

// The synthesized top (modules renamed with the prefix bqt_gate_) starts with
// every register and macro unknown. After both resets are released, every
// control output must be known on every edge, the core must finish its
// sweep, and the APB registers must answer with their specified values.
module bqt_gate_reset_tb;
  import bqt_pkg::*;

  parameter bqt_cfg_t CFG = BQT_CFG_FULL;

  localparam int unsigned PORTS       = CFG.ports;
  localparam int unsigned SETTLE      = 4;
  localparam int unsigned RESET_HOLD  = 10;
  localparam int unsigned SWEEP_LIMIT = 4 * cfg_queues(CFG) + 4 * cfg_cells(CFG) + 4096;
  localparam int unsigned APB_LIMIT   = 8 + 96 * 4;

  localparam logic [CSR_ADDR_W-1:0] ADDR_ID         = 'h0000;
  localparam logic [CSR_ADDR_W-1:0] ADDR_STATUS     = 'h0004;
  localparam logic [CSR_ADDR_W-1:0] ADDR_SCRATCH    = 'h0008;
  localparam logic [CSR_ADDR_W-1:0] ADDR_FREE_CELLS = 'h000C;
  localparam logic [CSR_DATA_W-1:0] ID_VALUE        = 32'h4251_5412;
  localparam logic [CSR_DATA_W-1:0] SCRATCH_VALUE   = 32'hA5C3_0F96;

  // ==========================================================================
  // Clocks and ports
  // ==========================================================================

  bit clk;
  bit pclk;
  bit rst_n;
  bit presetn;

  always #1389ps clk = !clk;
  always #5150ps pclk = !pclk;

  logic                                s_axis_tready;
  logic                                m_axis_tvalid;
  logic [DATA_W-1:0]                   m_axis_tdata;
  logic [KEEP_W-1:0]                   m_axis_tkeep;
  logic                                m_axis_tlast;
  logic [PORT_W-1:0]                   m_axis_tdest;
  logic [TUSER_OUT_W-1:0]              m_axis_tuser;
  logic [CFG.ports-1:0][NUM_PRIOS-1:0] pfc_xoff;

  bit                                  psel;
  bit                                  penable;
  bit                                  pwrite;
  bit   [CSR_ADDR_W-1:0]               paddr;
  bit   [CSR_DATA_W-1:0]               pwdata;
  logic                                pready;
  logic [CSR_DATA_W-1:0]               prdata;
  logic                                pslverr;

  bqt_gate_top u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata ('0),
      .s_axis_tkeep ('0),
      .s_axis_tlast (1'b0),
      .s_axis_tuser ('0),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tuser (m_axis_tuser),
      .credit_return('0),
      .pfc_pause    ('0),
      .pfc_xoff     (pfc_xoff),
      .pclk         (pclk),
      .presetn      (presetn),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (4'hF),
      .pprot        (3'b000),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr)
  );

  // ==========================================================================
  // Known control outputs
  // ==========================================================================

  int unsigned core_after_reset;
  int unsigned apb_after_reset;
  int unsigned core_checked;
  int unsigned apb_checked;
  int unsigned errors;

  always @(negedge clk) begin
    if (rst_n) begin
      core_after_reset++;
    end
    if (core_after_reset >= SETTLE) begin
      core_checked++;
      if ($isunknown({s_axis_tready, m_axis_tvalid, pfc_xoff})) begin
        errors++;
        $error("reset: unknown core output at %0t (tready %b tvalid %b xoff %b)", $time,
               s_axis_tready, m_axis_tvalid, pfc_xoff);
      end
    end
  end

  always @(negedge pclk) begin
    if (presetn) begin
      apb_after_reset++;
    end
    if (apb_after_reset >= SETTLE) begin
      apb_checked++;
      if ($isunknown({pready, pslverr})) begin
        errors++;
        $error("reset: unknown APB output at %0t (pready %b pslverr %b)", $time, pready, pslverr);
      end
    end
  end

  // ==========================================================================
  // APB access
  // ==========================================================================

  task automatic apb(input bit write, input logic [CSR_ADDR_W-1:0] address,
                     input logic [CSR_DATA_W-1:0] data, output logic [CSR_DATA_W-1:0] read_data,
                     output logic error);
    int unsigned cycles;
    @(posedge pclk);
    psel    <= 1'b1;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    @(posedge pclk);
    penable <= 1'b1;
    cycles = 0;
    do begin
      @(posedge pclk);
      cycles++;
    end while (pready !== 1'b1 && cycles < APB_LIMIT);
    if (pready !== 1'b1) begin
      errors++;
      $error("reset: APB access to 0x%05h got no pready in %0d cycles", address, APB_LIMIT);
    end
    read_data = prdata;
    error     = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic expect_read(input logic [CSR_ADDR_W-1:0] address,
                             input logic [CSR_DATA_W-1:0] expected, input string name);
    logic [CSR_DATA_W-1:0] value;
    logic                  error;
    apb(1'b0, address, '0, value, error);
    if (error !== 1'b0 || value !== expected) begin
      errors++;
      $error("reset: %s read 0x%08h with pslverr %b, expected 0x%08h", name, value, error, expected);
    end else begin
      $display("reset: %s = 0x%08h", name, value);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    logic [CSR_DATA_W-1:0] value;
    logic                  error;
    int unsigned           cycles;

    rst_n   = 1'b0;
    presetn = 1'b0;
    repeat (RESET_HOLD) @(posedge pclk);
    @(negedge clk) rst_n = 1'b1;
    @(negedge pclk) presetn = 1'b1;

    // The APB domain answers during the core's sweep
    expect_read(ADDR_ID, ID_VALUE, "ID");
    apb(1'b1, ADDR_SCRATCH, SCRATCH_VALUE, value, error);
    expect_read(ADDR_SCRATCH, SCRATCH_VALUE, "SCRATCH");

    // Ready once the sweep has ended, and ingress open
    cycles = 0;
    do begin
      apb(1'b0, ADDR_STATUS, '0, value, error);
      cycles++;
    end while (value[0] !== 1'b1 && cycles < SWEEP_LIMIT / 16);
    if (value[0] !== 1'b1) begin
      errors++;
      $error("reset: STATUS.ready not set after %0d reads", cycles);
    end else begin
      $display("reset: STATUS.ready after %0d reads", cycles);
    end
    repeat (4) @(posedge clk);
    if (s_axis_tready !== 1'b1) begin
      errors++;
      $error("reset: s_axis_tready is %b after the sweep", s_axis_tready);
    end
    if (m_axis_tvalid !== 1'b0 || pfc_xoff !== '0) begin
      errors++;
      $error("reset: egress or XOFF active with no traffic (tvalid %b xoff %b)", m_axis_tvalid,
             pfc_xoff);
    end

    // A core-domain register once the core is ready
    expect_read(ADDR_FREE_CELLS, CSR_DATA_W'(cfg_cells(CFG)), "FREE_CELLS");

    repeat (64) @(posedge clk);
    $display("reset: %0d core and %0d APB edges checked, %0d errors", core_checked, apb_checked,
             errors);
    if (errors == 0 && core_checked > 0 && apb_checked > 0) begin
      $display("PASSED");
    end else begin
      $error("FAILED");
    end
    $finish;
  end

endmodule
