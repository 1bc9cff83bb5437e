// ============================================================================
// bqt_gate_reset_tb.sv
// Netlist reset exit from unknown state
// ============================================================================

// The synthesized top (modules renamed with the prefix bqt_gate_) starts with
// every register and macro unknown. While a reset is asserted, every output of
// its domain except m_axis_tdata must hold its reset value. After release,
// those outputs must be known on every edge, egress and XOFF must stay low
// with no traffic, the core must finish its sweep, and the APB registers must
// answer with their specified values.
module bqt_gate_reset_tb;
  import bqt_pkg::*;

  parameter bqt_cfg_t CFG = BQT_CFG_FULL;

  function automatic int unsigned widest(input int unsigned first, input int unsigned second);
    return first > second ? first : second;
  endfunction

  localparam int unsigned PORTS         = CFG.ports;
  localparam int unsigned XOFF_W        = PORTS * NUM_PRIOS;
  localparam int unsigned AXIS_W        = widest(KEEP_W, TUSER_OUT_W);
  localparam int unsigned VALUE_W       = widest(widest(AXIS_W, XOFF_W), CSR_DATA_W);
  localparam int unsigned SETTLE        = 4;
  localparam int unsigned RESET_HOLD    = 10;
  localparam int unsigned SWEEP_LIMIT   = 4 * cfg_queues(CFG) + 4 * cfg_cells(CFG) + 4096;
  localparam int unsigned APB_LIMIT     = 8 + 96 * 4;
  localparam int unsigned MESSAGE_LIMIT = 8;

  localparam logic [CSR_ADDR_W-1:0] ADDR_ID         = 'h0000;
  localparam logic [CSR_ADDR_W-1:0] ADDR_STATUS     = 'h0004;
  localparam logic [CSR_ADDR_W-1:0] ADDR_SCRATCH    = 'h0008;
  localparam logic [CSR_ADDR_W-1:0] ADDR_FREE_CELLS = 'h000C;
  localparam logic [CSR_DATA_W-1:0] ID_VALUE        = 32'h4251_5415;
  localparam logic [CSR_DATA_W-1:0] SCRATCH_VALUE   = 32'hA5C3_0F96;

  // Every checked output resets to zero
  localparam logic [VALUE_W-1:0] RESET_VALUE = '0;

  // ==========================================================================
  // Output groups
  // ==========================================================================

  typedef enum int unsigned {
    GROUP_TREADY,
    GROUP_TVALID,
    GROUP_TKEEP,
    GROUP_TLAST,
    GROUP_TDEST,
    GROUP_TUSER,
    GROUP_XOFF,
    GROUP_PREADY,
    GROUP_PRDATA,
    GROUP_PSLVERR,
    GROUPS
  } group_t;

  localparam string GROUP_NAME[GROUPS] = '{
      "s_axis_tready",
      "m_axis_tvalid",
      "m_axis_tkeep",
      "m_axis_tlast",
      "m_axis_tdest",
      "m_axis_tuser",
      "pfc_xoff",
      "pready",
      "prdata",
      "pslverr"
  };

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
  // Output checks
  // ==========================================================================

  int unsigned reset_edges  [GROUPS];
  int unsigned known_edges  [GROUPS];
  int unsigned reset_errors [GROUPS];
  int unsigned known_errors [GROUPS];
  int unsigned core_after_reset;
  int unsigned apb_after_reset;
  int unsigned core_checked;
  int unsigned apb_checked;
  int unsigned errors;

  // Only the first few failures of a group in each phase are printed, so that
  // an output stuck unknown does not bury the log. Every failure is counted.
  function automatic void report(input group_t group, input logic [VALUE_W-1:0] value,
                                 input int unsigned count, input string condition);
    errors++;
    if (count <= MESSAGE_LIMIT) begin
      $error("reset: %s is 0x%0h %s at %0t ps", GROUP_NAME[group], value, condition, $time);
    end
  endfunction

  function automatic void check_reset_value(input group_t group, input logic [VALUE_W-1:0] value);
    reset_edges[group]++;
    if (value !== RESET_VALUE) begin
      reset_errors[group]++;
      report(group, value, reset_errors[group],
             $sformatf("while its reset is asserted, expected 0x%0h", RESET_VALUE));
    end
  endfunction

  function automatic void check_known(input group_t group, input logic [VALUE_W-1:0] value);
    known_edges[group]++;
    if ($isunknown(value)) begin
      known_errors[group]++;
      report(group, value, known_errors[group], "after its reset");
    end
  endfunction

  function automatic void check_idle(input group_t group, input logic [VALUE_W-1:0] value);
    if (value !== '0) begin
      known_errors[group]++;
      report(group, value, known_errors[group], "with no traffic and no lossless class");
    end
  endfunction

  // Core domain
  always @(negedge clk) begin
    if (!rst_n) begin
      check_reset_value(GROUP_TREADY, VALUE_W'(s_axis_tready));
      check_reset_value(GROUP_TVALID, VALUE_W'(m_axis_tvalid));
      check_reset_value(GROUP_TKEEP, VALUE_W'(m_axis_tkeep));
      check_reset_value(GROUP_TLAST, VALUE_W'(m_axis_tlast));
      check_reset_value(GROUP_TDEST, VALUE_W'(m_axis_tdest));
      check_reset_value(GROUP_TUSER, VALUE_W'(m_axis_tuser));
      check_reset_value(GROUP_XOFF, VALUE_W'(pfc_xoff));
    end else begin
      core_after_reset++;
    end

    if (core_after_reset >= SETTLE) begin
      core_checked++;
      check_known(GROUP_TREADY, VALUE_W'(s_axis_tready));
      check_known(GROUP_TVALID, VALUE_W'(m_axis_tvalid));
      check_known(GROUP_TKEEP, VALUE_W'(m_axis_tkeep));
      check_known(GROUP_TLAST, VALUE_W'(m_axis_tlast));
      check_known(GROUP_TDEST, VALUE_W'(m_axis_tdest));
      check_known(GROUP_TUSER, VALUE_W'(m_axis_tuser));
      check_known(GROUP_XOFF, VALUE_W'(pfc_xoff));
      check_idle(GROUP_TVALID, VALUE_W'(m_axis_tvalid));
      check_idle(GROUP_XOFF, VALUE_W'(pfc_xoff));
    end
  end

  // APB domain
  always @(negedge pclk) begin
    if (!presetn) begin
      check_reset_value(GROUP_PREADY, VALUE_W'(pready));
      check_reset_value(GROUP_PRDATA, VALUE_W'(prdata));
      check_reset_value(GROUP_PSLVERR, VALUE_W'(pslverr));
    end else begin
      apb_after_reset++;
    end

    if (apb_after_reset >= SETTLE) begin
      apb_checked++;
      check_known(GROUP_PREADY, VALUE_W'(pready));
      check_known(GROUP_PRDATA, VALUE_W'(prdata));
      check_known(GROUP_PSLVERR, VALUE_W'(pslverr));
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

  task automatic expect_refused(input logic [CSR_ADDR_W-1:0] address, input string name);
    logic [CSR_DATA_W-1:0] value;
    logic                  error;
    apb(1'b0, address, '0, value, error);
    if (error !== 1'b1 || value !== '0) begin
      errors++;
      $error("reset: %s read 0x%08h with pslverr %b in core reset, expected 0 with pslverr", name,
             value, error);
    end else begin
      $display("reset: %s refused in core reset, prdata 0x%08h", name, value);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    logic [CSR_DATA_W-1:0] value;
    logic                  error;
    int unsigned           cycles;
    int unsigned           groups_checked;

    rst_n   = 1'b0;
    presetn = 1'b0;
    repeat (RESET_HOLD) @(posedge pclk);
    @(negedge pclk) presetn = 1'b1;

    // APB domain while the core is held in reset
    expect_read(ADDR_ID, ID_VALUE, "ID");
    apb(1'b1, ADDR_SCRATCH, SCRATCH_VALUE, value, error);
    expect_read(ADDR_SCRATCH, SCRATCH_VALUE, "SCRATCH");
    expect_refused(ADDR_FREE_CELLS, "FREE_CELLS");

    @(negedge clk) rst_n = 1'b1;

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

    // A core-domain register once the core is ready
    expect_read(ADDR_FREE_CELLS, CSR_DATA_W'(cfg_cells(CFG)), "FREE_CELLS");

    repeat (64) @(posedge clk);

    // Summary
    groups_checked = 0;
    for (int group = 0; group < GROUPS; group++) begin
      $display("reset: %-13s %0d edges in reset (%0d errors), %0d edges after release (%0d errors)",
               GROUP_NAME[group], reset_edges[group], reset_errors[group], known_edges[group],
               known_errors[group]);
      if (reset_edges[group] > 0 && known_edges[group] > 0) begin
        groups_checked++;
      end
    end
    $display("reset: %0d of %0d output groups checked, %0d core and %0d APB edges, %0d errors",
             groups_checked, GROUPS, core_checked, apb_checked, errors);
    if (errors == 0 && groups_checked == GROUPS) begin
      $display("PASSED");
    end else begin
      $error("FAILED");
    end
    $finish;
  end

endmodule
