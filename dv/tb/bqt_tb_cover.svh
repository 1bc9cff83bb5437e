// ============================================================================
// bqt_tb_cover.svh
// Testbench cover points of the test plan
// ============================================================================

// Cover properties here are single-cycle expressions over $past and $rose,
// because Verilator counts no hit of a cover property that spans cycles.

localparam int COVER_QID_W     = bqt_pkg::QID_W;
localparam int COVER_COLOR_W   = bqt_pkg::COLOR_W;
localparam int COVER_COLOR_LSB = bqt_pkg::QID_W + bqt_pkg::PORT_W + bqt_pkg::PRIO_W;

// ==========================================================================
// Frame state seen at the ports
// ==========================================================================

typedef struct packed {
  bit [COVER_QID_W-1:0]   qid;
  bit [COVER_COLOR_W-1:0] color;
} cover_sop_t;

cover_sop_t         cover_sops[$];
bit                 cover_ingress_open;
bit [PORTS-1:0]     cover_egress_open;
bit                 cover_sop_valid;
cover_sop_t         cover_sop;
int                 cover_outcome;
int                 cover_color;
int                 cover_pool;
bit                 cover_headroom_busy;

always @(posedge clk) begin
  if (!rst_n) begin
    cover_ingress_open <= 1'b0;
    cover_egress_open  <= '0;
  end else begin
    if (s_axis_tvalid && s_axis_tready === 1'b1) cover_ingress_open <= !s_axis_tlast;
    if (m_axis_tvalid === 1'b1 && m_axis_tready && int'(m_axis_tdest) < PORTS) begin
      cover_egress_open[m_axis_tdest] <= m_axis_tlast !== 1'b1;
    end
  end
end

// ==========================================================================
// Admission outcomes
// ==========================================================================

// Outcome codes: the drop reason, 0 for an admitted regular frame and a code
// above every reason for an admitted express frame
localparam int COVER_EXPRESS_ADMITTED = 1 << bqt_pkg::REASON_W;

covergroup bqt_cov_admission;
  cp_outcome: coverpoint cover_outcome {
    bins admitted          = {0};
    bins invalid_queue     = {1};
    bins disabled          = {2};
    bins shared_pool       = {3};
    bins threshold         = {4};
    bins wred              = {5};
    bins headroom          = {6};
    bins express_fifo      = {7};
    bins express_pool      = {8};
    bins express_port      = {9};
    bins express_share     = {10};
    bins admitted_express  = {COVER_EXPRESS_ADMITTED};
  }
endgroup

// Sampled for regular queues only, admitted or dropped by WRED
covergroup bqt_cov_admission_color;
  cp_color: coverpoint cover_color {
    bins green    = {0};
    bins yellow   = {1};
    bins red      = {2};
    bins reserved = {3};
  }
  cp_verdict: coverpoint cover_outcome {
    bins admitted = {0};
    bins wred     = {5};
  }
  x_color_verdict: cross cp_color, cp_verdict;
endgroup

covergroup bqt_cov_enqueue_pool;
  cp_pool: coverpoint cover_pool {
    bins shared   = {0};
    bins headroom = {1};
  }
endgroup

bqt_cov_admission       cover_admission       = new();
bqt_cov_admission_color cover_admission_color = new();
bqt_cov_enqueue_pool    cover_enqueue_pool    = new();

// Decisions come in SOP order, so each takes the oldest SOP seen at ingress
// with its queue
always @(posedge clk) begin
  cover_sop_valid <= 1'b0;
  if (!rst_n) cover_sops.delete();
  if (rst_n && s_axis_tvalid && s_axis_tready === 1'b1 && !cover_ingress_open) begin
    cover_sops.push_back('{s_axis_tuser[COVER_QID_W-1:0], s_axis_tuser[COVER_COLOR_LSB+:COVER_COLOR_W]});
  end
  if (rst_n && u_dut.in_stat.valid === 1'b1) begin
    cover_sop = '0;
    while (cover_sops.size() != 0 && cover_sop.qid != u_dut.in_stat.qid) cover_sop = cover_sops.pop_front();
    if (cover_sop.qid == u_dut.in_stat.qid) begin
      cover_color   = int'(cover_sop.color);
      cover_outcome = u_dut.in_stat.accepted ? (int'(u_dut.in_stat.qid) >= EXPRESS_BASE ? COVER_EXPRESS_ADMITTED : 0) :
          int'(u_dut.in_stat.reason);
      cover_headroom_busy = bqt_model_stat(STAT_POOL_USED, 1) != 0;
      cover_sop_valid <= 1'b1;
      cover_admission.sample();
      if (int'(cover_sop.qid) < EXPRESS_BASE && (cover_outcome == 0 || cover_outcome == 5)) begin
        cover_admission_color.sample();
      end
    end
  end
  if (rst_n && u_dut.enq_req.valid === 1'b1 && u_dut.enq_ready === 1'b1) begin
    cover_pool = int'(u_dut.enq_req.attr.pool);
    cover_enqueue_pool.sample();
  end
end

// A lossy frame is refused by the shared pool while lossless frames hold
// headroom cells
bqt_tb_cov_lossy_drop_in_headroom :
cover property (@(posedge clk) cover_sop_valid && cover_outcome == 3 && cover_headroom_busy);

// ==========================================================================
// Pause and XOFF
// ==========================================================================

bit   [PORTS-1:0][NUM_PRIOS-1:0] pause_seen;
bit   [PORTS-1:0][NUM_PRIOS-1:0] pause_rose_recently;
int                              pause_age[PORTS][NUM_PRIOS];

logic [PORTS-1:0][NUM_PRIOS-1:0] cover_pause_rise;
logic [PORTS-1:0][NUM_PRIOS-1:0] cover_pause_fall;
logic [PORTS-1:0]                cover_pause_rise_port;

always_comb begin
  for (int p = 0; p < PORTS; p++) begin
    cover_pause_rise[p]      = pfc_pause[p] & ~pause_seen[p];
    cover_pause_fall[p]      = ~pfc_pause[p] & pause_seen[p];
    cover_pause_rise_port[p] = |cover_pause_rise[p];
  end
end

always @(posedge clk) begin
  pause_seen <= pfc_pause;
  for (int p = 0; p < PORTS; p++) begin
    for (int c = 0; c < NUM_PRIOS; c++) begin
      if (cover_pause_rise[p][c]) pause_age[p][c] <= 0;
      else if (pause_age[p][c] < 1000) pause_age[p][c] <= pause_age[p][c] + 1;
      pause_rose_recently[p][c] <= cover_pause_rise[p][c] || (pfc_pause[p][c] && pause_age[p][c] < 7);
    end
  end
end

bqt_tb_cov_pause_rise_mid_frame :
cover property (@(posedge clk) disable iff (!rst_n) (cover_pause_rise_port & cover_egress_open) != '0);

bqt_tb_cov_pause_rise_between_frames :
cover property (@(posedge clk) disable iff (!rst_n) (cover_pause_rise_port & ~cover_egress_open) != '0);

bqt_tb_cov_pause_fall :
cover property (@(posedge clk) disable iff (!rst_n) cover_pause_fall != '0);

// A pause released within eight cycles of its rise
bqt_tb_cov_pause_short :
cover property (@(posedge clk) disable iff (!rst_n) (cover_pause_fall & pause_rose_recently) != '0);

bqt_tb_cov_xoff_rise :
cover property (@(posedge clk) disable iff (!rst_n) (pfc_xoff & ~$past(pfc_xoff)) != '0);

bqt_tb_cov_xoff_fall :
cover property (@(posedge clk) disable iff (!rst_n) (~pfc_xoff & $past(pfc_xoff)) != '0);

// A frame of a pair in XOFF still arrives within the upstream response time
bqt_tb_cov_xoff_frame_arrives :
cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && s_axis_tready === 1'b1 && !cover_ingress_open &&
    pfc_xoff[s_axis_tuser[COVER_QID_W+:bqt_pkg::PORT_W]][s_axis_tuser[COVER_QID_W+bqt_pkg::PORT_W+:bqt_pkg::PRIO_W]]);

// ==========================================================================
// Shaper conformance
// ==========================================================================

bqt_tb_cov_port_cir_rise :
cover property (@(posedge clk) disable iff (!rst_n) (u_dut.port_cir_ok & ~$past(u_dut.port_cir_ok)) != '0);

bqt_tb_cov_port_cir_fall :
cover property (@(posedge clk) disable iff (!rst_n) (~u_dut.port_cir_ok & $past(u_dut.port_cir_ok)) != '0);

bqt_tb_cov_port_pir_rise :
cover property (@(posedge clk) disable iff (!rst_n) (u_dut.port_pir_ok & ~$past(u_dut.port_pir_ok)) != '0);

bqt_tb_cov_port_pir_fall :
cover property (@(posedge clk) disable iff (!rst_n) (~u_dut.port_pir_ok & $past(u_dut.port_pir_ok)) != '0);

bqt_tb_cov_site_cir_rise :
cover property (@(posedge clk) disable iff (!rst_n) (u_dut.site_cir_ok & ~$past(u_dut.site_cir_ok)) != '0);

bqt_tb_cov_site_cir_fall :
cover property (@(posedge clk) disable iff (!rst_n) (~u_dut.site_cir_ok & $past(u_dut.site_cir_ok)) != '0);

bqt_tb_cov_site_pir_rise :
cover property (@(posedge clk) disable iff (!rst_n) (u_dut.site_pir_ok & ~$past(u_dut.site_pir_ok)) != '0);

bqt_tb_cov_site_pir_fall :
cover property (@(posedge clk) disable iff (!rst_n) (~u_dut.site_pir_ok & $past(u_dut.site_pir_ok)) != '0);

bqt_tb_cov_service_cir_rise :
cover property (@(posedge clk) disable iff (!rst_n)
    (u_dut.service_cir_ok & ~$past(u_dut.service_cir_ok)) != '0);

bqt_tb_cov_service_cir_fall :
cover property (@(posedge clk) disable iff (!rst_n)
    (~u_dut.service_cir_ok & $past(u_dut.service_cir_ok)) != '0);

bqt_tb_cov_service_pir_rise :
cover property (@(posedge clk) disable iff (!rst_n)
    (u_dut.service_pir_ok & ~$past(u_dut.service_pir_ok)) != '0);

bqt_tb_cov_service_pir_fall :
cover property (@(posedge clk) disable iff (!rst_n)
    (~u_dut.service_pir_ok & $past(u_dut.service_pir_ok)) != '0);

bqt_tb_cov_express_cap_rise :
cover property (@(posedge clk) disable iff (!rst_n) (u_dut.xcap_ok & ~$past(u_dut.xcap_ok)) != '0);

bqt_tb_cov_express_cap_fall :
cover property (@(posedge clk) disable iff (!rst_n) (~u_dut.xcap_ok & $past(u_dut.xcap_ok)) != '0);

// ==========================================================================
// Resets under traffic
// ==========================================================================

bit cover_core_was_out;
bit cover_apb_was_out;

// Each flag holds the reset level of the previous edge of its clock
always @(posedge clk) cover_core_was_out <= rst_n;
always @(posedge pclk) cover_apb_was_out <= presetn;

bqt_tb_cov_core_reset_ingress_frame :
cover property (@(posedge clk) !rst_n && cover_core_was_out && cover_ingress_open);

bqt_tb_cov_core_reset_egress_frame :
cover property (@(posedge clk) !rst_n && cover_core_was_out && cover_egress_open != '0);

bqt_tb_cov_core_reset_apb_access :
cover property (@(posedge clk) !rst_n && cover_core_was_out && psel);

bqt_tb_cov_apb_reset_apb_access :
cover property (@(posedge pclk) !presetn && cover_apb_was_out && psel);

bqt_tb_cov_apb_reset_egress_frame :
cover property (@(posedge pclk) !presetn && cover_apb_was_out && rst_n && cover_egress_open != '0);
