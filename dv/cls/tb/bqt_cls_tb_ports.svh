// ============================================================================
// bqt_cls_tb_ports.svh
// Classifier stream and APB wires, their checks and the clocks
// ============================================================================

bit                     clk;
bit                     rst_n = 1'b1;
bit                     pclk;
bit                     presetn = 1'b1;

bit                     s_axis_tvalid;
logic                   s_axis_tready;
bit   [DATA_W-1:0]      s_axis_tdata;
bit   [KEEP_W-1:0]      s_axis_tkeep;
bit                     s_axis_tlast;
bit   [CLS_TUSER_W-1:0] s_axis_tuser;

logic                   m_axis_tvalid;
logic                   m_axis_tready;
logic [DATA_W-1:0]      m_axis_tdata;
logic [KEEP_W-1:0]      m_axis_tkeep;
logic                   m_axis_tlast;
logic [TUSER_IN_W-1:0]  m_axis_tuser;

bit                     psel;
bit                     penable;
bit                     pwrite;
bit   [CSR_ADDR_W-1:0]  paddr;
bit   [CSR_DATA_W-1:0]  pwdata;
bit   [3:0]             pstrb;
bit   [2:0]             pprot;
logic                   pready;
logic [CSR_DATA_W-1:0]  prdata;
logic                   pslverr;

// ============================================================================
// Protocol checks
// ============================================================================

bqt_tb_axis_check #(
    .NAME  ("classifier ingress"),
    .DATA_W(DATA_W),
    .USER_W(CLS_TUSER_W),
    .DEST_W(1)
) u_ingress_check (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tdata (s_axis_tdata),
    .tkeep (s_axis_tkeep),
    .tlast (s_axis_tlast),
    .tuser (s_axis_tuser),
    .tdest (1'b0)
);

bqt_tb_axis_check #(
    .NAME  ("classifier egress"),
    .DATA_W(DATA_W),
    .USER_W(TUSER_IN_W),
    .DEST_W(1)
) u_egress_check (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata (m_axis_tdata),
    .tkeep (m_axis_tkeep),
    .tlast (m_axis_tlast),
    .tuser (m_axis_tuser),
    .tdest (1'b0)
);

// From a random start state the synchronized reset may already be low, so
// edge-triggered resets act only from the first clock edge of the reset
bqt_cls_tb_quiet_in_reset :
assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> m_axis_tvalid !== 1'b1)
else $error("m_axis_tvalid high while rst_n is asserted");

bqt_cls_tb_no_accept_in_reset :
assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> s_axis_tready !== 1'b1)
else $error("s_axis_tready high while rst_n is asserted");

bqt_cls_tb_apb_known :
assert property (@(posedge pclk) disable iff (!presetn) psel && penable |-> !$isunknown(pready))
else $error("pready unknown during an access");

bqt_cls_tb_apb_reply_known :
assert property (@(posedge pclk) disable iff (!presetn)
    psel && penable && pready |-> !$isunknown(pslverr) && (pwrite || !$isunknown(prdata)))
else $error("pslverr or prdata unknown with pready");

// ============================================================================
// Clocks and time
// ============================================================================

realtime apb_half = 5000ps;

initial forever #(CORE_HALF) clk = ~clk;

// pclk runs at 25 to 100 MHz, drawn from the seed
initial begin
  int period_ps;
  int seed;
  if (!$value$plusargs("APB_PERIOD_PS=%d", period_ps)) begin
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    period_ps = 1_000_000 / $urandom_range(100, 25);
  end
  apb_half = period_ps * 0.5ps;
  $display("pclk period %0d ps", period_ps);
  #3100ps;
  forever #(apb_half) pclk = ~pclk;
end
