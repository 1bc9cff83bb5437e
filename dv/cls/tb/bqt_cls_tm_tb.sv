// ============================================================================
// bqt_cls_tm_tb.sv
// Classifier driving Bequia-TM, lossless incast across both
// ============================================================================

module bqt_cls_tm_tb;
  import bqt_pkg::DATA_W;
  import bqt_pkg::KEEP_W;
  import bqt_pkg::TUSER_IN_W;
  import bqt_pkg::TUSER_OUT_W;
  import bqt_pkg::PORT_W;
  import bqt_pkg::QID_W;
  import bqt_pkg::PRIO_W;
  import bqt_pkg::COLOR_W;
  import bqt_pkg::NUM_PRIOS;
  import bqt_pkg::CSR_ADDR_W;
  import bqt_pkg::CSR_DATA_W;
  import bqt_pkg::bqt_cfg_t;
  import bqt_pkg::BQT_CFG_FULL;
  import bqt_cls_pkg::*;
  import bqt_cls_tb_pkg::*;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam bqt_cls_cfg_t CFG         = BQT_CLS_CFG_FULL;
  localparam bqt_cfg_t     TM_CFG      = BQT_CFG_FULL;
  localparam int           PORTS       = CFG.ports;
  localparam int           WIRE_PORTS  = 1 << PORT_W;
  localparam realtime      CORE_HALF   = 1389ps;
  localparam int           QID_EXPRESS = CFG.services * CLASSES;
  localparam int           XOFF_DEPTH  = 4096;

  // Registers of Bequia-TM that the test uses
  localparam int TM_STATUS       = 'h0_0004;
  localparam int TM_DROP_COUNT   = 'h0_0100;
  localparam int TM_LOSSLESS     = 'h1_0000;
  localparam int TM_SHARED_LIM   = 'h1_0004;
  localparam int TM_PAIR         = 'h1_0100;
  localparam int TM_PAIR_STATS   = 'h1_0300;
  localparam int TM_PORT_CTRL    = 'h5_0000;
  localparam int TM_TOTAL_CELLS  = 16384;
  localparam int TM_MAX_CELLS    = 144;
  localparam int TM_DROP_REASONS = 10;
  localparam int TM_HEADROOM_DROP = 6;

  // ==========================================================================
  // Designs under test
  // ==========================================================================

  `include "bqt_cls_tb_ports.svh"

  // Bequia-TM egress, flow control and the APB bus split between the blocks
  logic                               tm_tvalid;
  bit                                 tm_tready = 1'b1;
  logic [DATA_W-1:0]                  tm_tdata;
  logic [KEEP_W-1:0]                  tm_tkeep;
  logic                               tm_tlast;
  logic [PORT_W-1:0]                  tm_tdest;
  logic [TUSER_OUT_W-1:0]             tm_tuser;
  bit   [PORTS-1:0]                   credit_return;
  bit   [PORTS-1:0][NUM_PRIOS-1:0]    pfc_pause;
  logic [PORTS-1:0][NUM_PRIOS-1:0]    pfc_xoff;

  bit                                 apb_to_tm;
  logic                               cls_pready;
  logic [CSR_DATA_W-1:0]              cls_prdata;
  logic                               cls_pslverr;
  logic                               tm_pready;
  logic [CSR_DATA_W-1:0]              tm_prdata;
  logic                               tm_pslverr;

  assign pready  = apb_to_tm ? tm_pready : cls_pready;
  assign prdata  = apb_to_tm ? tm_prdata : cls_prdata;
  assign pslverr = apb_to_tm ? tm_pslverr : cls_pslverr;

  bqt_cls_top #(
      .CFG(CFG)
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
      .psel         (psel && !apb_to_tm),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (cls_pready),
      .prdata       (cls_prdata),
      .pslverr      (cls_pslverr)
  );

  bqt_top #(
      .CFG(TM_CFG)
  ) u_tm (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(m_axis_tvalid),
      .s_axis_tready(m_axis_tready),
      .s_axis_tdata (m_axis_tdata),
      .s_axis_tkeep (m_axis_tkeep),
      .s_axis_tlast (m_axis_tlast),
      .s_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(tm_tvalid),
      .m_axis_tready(tm_tready),
      .m_axis_tdata (tm_tdata),
      .m_axis_tkeep (tm_tkeep),
      .m_axis_tlast (tm_tlast),
      .m_axis_tdest (tm_tdest),
      .m_axis_tuser (tm_tuser),
      .credit_return(credit_return),
      .pfc_pause    (pfc_pause),
      .pfc_xoff     (pfc_xoff),
      .pclk         (pclk),
      .presetn      (presetn),
      .psel         (psel && apb_to_tm),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (tm_pready),
      .prdata       (tm_prdata),
      .pslverr      (tm_pslverr)
  );

  // ==========================================================================
  // Protocol checks
  // ==========================================================================

  bqt_tb_axis_check #(
      .NAME  ("Bequia-TM egress"),
      .DATA_W(DATA_W),
      .USER_W(TUSER_OUT_W),
      .DEST_W(PORT_W)
  ) u_tm_egress_check (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(tm_tvalid),
      .tready(tm_tready),
      .tdata (tm_tdata),
      .tkeep (tm_tkeep),
      .tlast (tm_tlast),
      .tuser (tm_tuser),
      .tdest (tm_tdest)
  );

  // ==========================================================================
  // Stream checks, registers, resets and traffic helpers
  // ==========================================================================

  `include "bqt_cls_tb_core.svh"
  `include "bqt_cls_tb_regs.svh"
  `include "bqt_cls_tb_branch.svh"
  `include "bqt_cls_tb_traffic.svh"

  // ==========================================================================
  // Bequia-TM registers
  // ==========================================================================

  // The select moves back only once psel has fallen, so that the
  // classifier never sees the end of an access to Bequia-TM
  task automatic tm_release();
    apb_busy = 1;
    @(negedge pclk);
    apb_to_tm = 0;
    apb_busy  = 0;
  endtask

  task automatic tm_access(input bit write, input int addr, input int wdata, output int rdata);
    bit error;
    bit timed_out;
    while (apb_busy) @(posedge pclk);
    apb_to_tm = 1;
    apb_access(write, addr, wdata, rdata, error, timed_out);
    tm_release();
    if (error || timed_out) begin
      tb_error($sformatf("Bequia-TM %s %05h: pslverr %0b", write ? "write" : "read", addr, error));
    end
  endtask

  task automatic tm_write(input int addr, input int data);
    int rdata;
    tm_access(1'b1, addr, data, rdata);
  endtask

  task automatic tm_read(input int addr, output int data);
    tm_access(1'b0, addr, 0, data);
  endtask

  task automatic tm_wait_ready();
    int status;
    int polls = 0;
    do begin
      bit error;
      bit timed_out;
      apb_to_tm = 1;
      apb_access(1'b0, TM_STATUS, 0, status, error, timed_out);
      tm_release();
      polls++;
    end while (status[0] !== 1'b1 && polls < 6000);
    if (status[0] !== 1'b1) tb_error("Bequia-TM STATUS.ready never set");
  endtask

  // ==========================================================================
  // Bequia-TM egress MACs
  // ==========================================================================

  int     mac_mbps[PORTS];
  int     mac_held[PORTS];
  longint mac_budget[PORTS];
  int     mac_limit = 32;
  bit     mac_over[PORTS];
  longint tm_frames_out;
  longint tm_frames_by_port[PORTS];

  // Each port drains one beat when its budget allows and returns its credit
  always @(posedge clk) begin
    bit [PORTS-1:0] pulse;
    pulse = '0;
    if (!rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        mac_held[p]   = 0;
        mac_budget[p] = 0;
      end
    end else begin
      if (tm_tvalid === 1'b1 && tm_tready) begin
        mac_held[int'(tm_tdest)]++;
        if (tm_tlast === 1'b1) begin
          tm_frames_out++;
          tm_frames_by_port[int'(tm_tdest)]++;
        end
        if (mac_held[int'(tm_tdest)] > mac_limit && !mac_over[int'(tm_tdest)]) begin
          mac_over[int'(tm_tdest)] = 1;
          tb_error($sformatf("Bequia-TM port %0d: %0d beats over its credit limit", tm_tdest, mac_held[int'(tm_tdest)]));
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (mac_held[p] == 0) begin
          mac_budget[p] = 0;
          continue;
        end
        mac_budget[p] += longint'(mac_mbps[p]);
        if (mac_budget[p] >= 64 * BYTE_UNITS) begin
          mac_budget[p] -= 64 * BYTE_UNITS;
          mac_held[p]--;
          pulse[p] = 1'b1;
        end
      end
    end
    credit_return <= pulse;
  end

  // ==========================================================================
  // Frames inside Bequia-TM
  // ==========================================================================

  // Bequia-TM sends no timestamp on regular frames, so each frame carries its
  // id in bytes 60 to 63. Frames of different ports may interleave at its
  // egress.
  localparam int ID_BYTE = 60;

  longint tm_inside[int];
  bit     link_in_frame;
  bit     tm_out_in_frame[PORTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      tm_inside.delete();
      link_in_frame = 0;
      foreach (tm_out_in_frame[p]) tm_out_in_frame[p] = 0;
    end else begin
      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
        if (!link_in_frame) tm_inside[int'(m_axis_tdata[8*ID_BYTE+:32])] = cycle;
        link_in_frame = m_axis_tlast !== 1'b1;
      end
      if (tm_tvalid === 1'b1 && tm_tready) begin
        int port;
        int id;
        port = int'(tm_tdest);
        id   = int'(tm_tdata[8*ID_BYTE+:32]);
        if (!tm_out_in_frame[port]) begin
          if (tm_inside.exists(id)) tm_inside.delete(id);
          else tb_error($sformatf("Bequia-TM sent frame %0d on port %0d, which it was never given", id, port));
        end
        tm_out_in_frame[port] = tm_tlast !== 1'b1;
      end
    end
  end

  // ==========================================================================
  // Upstream links
  // ==========================================================================

  // Each link paces its frames at its rate and holds those of a priority
  // whose XOFF it saw one response time ago. Frames of other priorities go
  // by a paused one.
  bqt_cls_frame               link_pending[PORTS][$];
  longint                     link_budget[PORTS];
  int                         link_mbps[PORTS];
  int                         xoff_delay = 360;
  bit   [PORTS*NUM_PRIOS-1:0] xoff_history[XOFF_DEPTH];
  longint                     xoff_cycles[PORTS];

  function automatic bit link_paused(input int port, input int prio);
    bit [PORTS*NUM_PRIOS-1:0] level;
    if (prio < 0 || cycle < longint'(xoff_delay)) return 1'b0;
    level = xoff_history[int'((cycle - longint'(xoff_delay)) % XOFF_DEPTH)];
    return level[port*NUM_PRIOS+prio];
  endfunction

  always @(posedge clk) begin
    int sendable;
    xoff_history[int'(cycle % XOFF_DEPTH)] <= pfc_xoff;
    for (int p = 0; p < PORTS; p++) begin
      if (link_mbps[p] == 0) continue;
      if (pfc_xoff[p] != '0) xoff_cycles[p]++;
      link_budget[p] += longint'(link_mbps[p]);
      sendable = -1;
      for (int k = 0; k < link_pending[p].size(); k++) begin
        if (!link_paused(p, link_pending[p][k].pfc_prio)) begin
          sendable = k;
          break;
        end
      end
      // An idle or paused link gathers no credit
      if (sendable < 0 && link_budget[p] > longint'(link_mbps[p])) link_budget[p] = longint'(link_mbps[p]);
      if (sendable >= 0 && link_budget[p] >= 0 && upstream[p].size() == 0) begin
        bqt_cls_frame f;
        f = link_pending[p][sendable];
        link_pending[p].delete(sendable);
        link_budget[p] -= longint'(f.length() + WIRE_GAP) * longint'(BYTE_UNITS);
        f.handed_cycle = cycle;
        send(f, p);
      end
    end
  end

  function automatic int link_frames();
    int total = 0;
    for (int p = 0; p < PORTS; p++) total += link_pending[p].size();
    return total;
  endfunction

  `include "bqt_cls_test_combined.svh"

  initial begin
    string path;
    int    count;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "combined";
    if (!$value$plusargs("FRAMES=%s", path)) path = "dv/tests/cases/cls_frames.hex";
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    apb_trace      = $test$plusargs("APB_TRACE");
    egress_trace   = $test$plusargs("EGRESS_TRACE");
    holdback_trace = $test$plusargs("HOLDBACK_TRACE");

    frame_library = new();
    count         = frame_library.load(path);
    if (count <= 0) $fatal(1, "frame library %s not readable", path);
    $display("TEST %s: %0d frames in %s", test_name, count, path);

    power_on();
    wait_core_ready();
    tm_wait_ready();
    case (test_name)
      "combined": fork test_combined(); join
      default:    tb_error($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
