// ============================================================================
// bqt_adm.sv
// Admission, ingress beats, pools and lossless accounting
// ============================================================================

module bqt_adm
  import bqt_pkg::*;
#(
    parameter bqt_cfg_t CFG         = BQT_CFG_FULL,
    parameter type      alloc_rsp_t = bqt_alloc_rsp_t,
    parameter type      cell_wr_t   = bqt_cell_wr_t,
    parameter type      link_wr_t   = bqt_link_wr_t,
    parameter type      enq_req_t   = bqt_enq_req_t,
    parameter type      xdesc_t     = bqt_xdesc_t,
    parameter type      xfree_t     = bqt_xfree_t,
    parameter type      release_t   = bqt_release_t,
    parameter type      in_stat_t   = bqt_in_stat_t,
    parameter type      csr_req_t   = bqt_csr_req_t,
    parameter type      csr_rsp_t   = bqt_csr_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic core_ready,
    output logic init_done,

    // Ingress stream
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [    DATA_W-1:0] s_axis_tdata,
    input  logic [    KEEP_W-1:0] s_axis_tkeep,
    input  logic                  s_axis_tlast,
    input  logic [TUSER_IN_W-1:0] s_axis_tuser,

    // Cell allocation and writes
    output logic       alloc_req,
    input  alloc_rsp_t alloc_rsp,
    output cell_wr_t   cell_wr,
    output link_wr_t   link_wr,

    // Frame hand-off
    output enq_req_t enq_req,
    input  logic     enq_ready,
    output xdesc_t   xdesc,
    input  xfree_t   xfree,
    input  release_t release_in,

    // Egress port enables
    input logic [CFG.ports-1:0] port_enable,

    // Flow control and statistics
    output logic     [CFG.ports-1:0][NUM_PRIOS-1:0] pfc_xoff,
    output in_stat_t                                in_stat,

    // Register access
    input  csr_req_t csr_req,
    output csr_rsp_t csr_rsp
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned PAIRS = cfg_pairs(CFG);
  localparam int unsigned PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam int unsigned PROFILES = CFG.wred_profiles;
  localparam int unsigned WRED_COLORS = 3;
  localparam int unsigned FRAMES = 8;
  localparam int unsigned TAG_W = $clog2(FRAMES);
  localparam int unsigned RES_W = $clog2(CFG.express_depth + 1);
  localparam int unsigned QADDR_W = $clog2(cfg_queues(CFG));
  localparam int unsigned QCFG_W = 10;

  // ==========================================================================
  // Slot phase
  // ==========================================================================

  // Phase 0 cycles carry the decision reads of the per-queue tables and
  // phase 1 cycles their writes and register access.
  logic phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= 1'b0;
    else phase <= ~phase;
  end

  // ==========================================================================
  // Internal signals
  // ==========================================================================

  logic                                                    sop_valid;
  logic      [    QID_W-1:0]                               sop_qid;
  logic      [   PORT_W-1:0]                               sop_port;
  logic      [   PRIO_W-1:0]                               sop_prio;
  logic      [  COLOR_W-1:0]                               sop_color;
  logic      [    TAG_W-1:0]                               sop_tag;
  logic      [   FRAMES-1:0][    CELLS_W-1:0]              frame_cells;
  logic      [   FRAMES-1:0]                               frame_complete;

  logic                                                    result_early_valid;
  logic      [    TAG_W-1:0]                               result_early_tag;
  logic                                                    result_valid;
  logic      [    TAG_W-1:0]                               result_tag;
  logic                                                    result_admit;
  bqt_pool_e                                               result_pool;
  logic                                                    result_lossless;
  logic      [   PAIR_W-1:0]                               result_pair;
  logic      [   PORT_W-1:0]                               result_xport;
  logic                                                    reserve_valid;
  logic      [   PORT_W-1:0]                               reserve_port;

  logic                                                    charge_beat;
  logic      [  CELLS_W-1:0]                               charge_cells_beat;
  logic      [  CELLS_W-1:0]                               charge_cells_held;
  bqt_pool_e                                               charge_pool;
  logic                                                    charge_lossless;
  logic      [   PAIR_W-1:0]                               charge_pair;
  logic      [   PORT_W-1:0]                               charge_xport;
  logic                                                    release_valid;
  logic      [  CELLS_W-1:0]                               release_cells;
  bqt_pool_e                                               release_pool;
  logic                                                    release_lossless;
  logic      [   PAIR_W-1:0]                               release_pair;
  logic      [   PORT_W-1:0]                               release_xport;

  logic      [  COUNT_W-1:0]                               shared_used;
  logic      [  COUNT_W-1:0]                               headroom_used;
  logic      [  COUNT_W-1:0]                               express_used;
  logic      [CFG.ports-1:0][    COUNT_W-1:0]              express_port_used;
  logic      [    PAIRS-1:0][    COUNT_W-1:0]              pair_shared;
  logic      [    PAIRS-1:0][    COUNT_W-1:0]              pair_headroom;
  logic      [    PAIRS-1:0]                               pair_xoff;
  logic      [    PAIRS-1:0][           31:0]              xoff_count;
  logic      [    PAIRS-1:0][    COUNT_W-1:0]              headroom_hwm;
  logic      [CFG.ports-1:0][      RES_W-1:0]              reserved;

  logic      [          7:0]                               lossless_cfg;
  logic      [  COUNT_W-1:0]                               shared_limit;
  logic      [  COUNT_W-1:0]                               express_limit;
  logic      [    LEN_W-1:0]                               express_max_len;
  logic      [CFG.ports-1:0][      LEN_W-1:0]              port_max_len;
  logic      [    PAIRS-1:0][    COUNT_W-1:0]              xoff_thresh;
  logic      [    PAIRS-1:0][    COUNT_W-1:0]              xon_thresh;
  logic      [    PAIRS-1:0][    COUNT_W-1:0]              headroom_limit;
  logic      [ PROFILES-1:0][WRED_COLORS-1:0][COUNT_W-1:0] wred_min;
  logic      [ PROFILES-1:0][WRED_COLORS-1:0][COUNT_W-1:0] wred_max;
  logic      [ PROFILES-1:0][WRED_COLORS-1:0][       31:0] wred_slope;
  logic      [ PROFILES-1:0][            3:0]              wred_weight;

  logic                                                    lfsr_write;
  logic      [         31:0]                               lfsr_wdata;
  logic      [         31:0]                               lfsr_value;
  logic                                                    hwm_clear;
  logic      [   PAIR_W-1:0]                               hwm_clear_pair;
  logic                                                    qcfg_slot;
  logic                                                    qcfg_valid;
  logic                                                    qcfg_write;
  logic      [  QADDR_W-1:0]                               qcfg_index;
  logic      [   QCFG_W-1:0]                               qcfg_wdata;
  logic      [   QCFG_W-1:0]                               qcfg_rdata;

  // ==========================================================================
  // Ingress beats and cell writes
  // ==========================================================================

  bqt_adm_ingress #(
      .CFG        (CFG),
      .alloc_rsp_t(alloc_rsp_t),
      .cell_wr_t  (cell_wr_t),
      .link_wr_t  (link_wr_t),
      .enq_req_t  (enq_req_t),
      .xdesc_t    (xdesc_t),
      .FRAMES     (FRAMES),
      .PAIR_W     (PAIR_W)
  ) u_ingress (
      .clk               (clk),
      .rst_n             (rst_n),
      .core_ready        (core_ready),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tkeep      (s_axis_tkeep),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tuser      (s_axis_tuser),
      .alloc_req         (alloc_req),
      .alloc_rsp         (alloc_rsp),
      .cell_wr           (cell_wr),
      .link_wr           (link_wr),
      .enq_req           (enq_req),
      .enq_ready         (enq_ready),
      .xdesc             (xdesc),
      .port_max_len      (port_max_len),
      .express_max_len   (express_max_len),
      .sop_valid         (sop_valid),
      .sop_qid           (sop_qid),
      .sop_port          (sop_port),
      .sop_prio          (sop_prio),
      .sop_color         (sop_color),
      .sop_tag           (sop_tag),
      .frame_cells       (frame_cells),
      .frame_complete    (frame_complete),
      .result_early_valid(result_early_valid),
      .result_early_tag  (result_early_tag),
      .result_valid      (result_valid),
      .result_tag        (result_tag),
      .result_admit      (result_admit),
      .result_pool       (result_pool),
      .result_lossless   (result_lossless),
      .result_pair       (result_pair),
      .result_xport      (result_xport),
      .charge_beat       (charge_beat),
      .charge_cells_beat (charge_cells_beat),
      .charge_cells_held (charge_cells_held),
      .charge_pool       (charge_pool),
      .charge_lossless   (charge_lossless),
      .charge_pair       (charge_pair),
      .charge_xport      (charge_xport)
  );

  // ==========================================================================
  // Decisions and per-queue state
  // ==========================================================================

  bqt_adm_decide #(
      .CFG      (CFG),
      .release_t(release_t),
      .in_stat_t(in_stat_t),
      .FRAMES   (FRAMES),
      .PAIR_W   (PAIR_W),
      .RES_W    (RES_W)
  ) u_decide (
      .clk               (clk),
      .rst_n             (rst_n),
      .phase             (phase),
      .init_done         (init_done),
      .sop_valid         (sop_valid),
      .sop_qid           (sop_qid),
      .sop_port          (sop_port),
      .sop_prio          (sop_prio),
      .sop_color         (sop_color),
      .sop_tag           (sop_tag),
      .frame_cells       (frame_cells),
      .frame_complete    (frame_complete),
      .result_early_valid(result_early_valid),
      .result_early_tag  (result_early_tag),
      .result_valid      (result_valid),
      .result_tag        (result_tag),
      .result_admit      (result_admit),
      .result_pool       (result_pool),
      .result_lossless   (result_lossless),
      .result_pair       (result_pair),
      .result_xport      (result_xport),
      .reserve_valid     (reserve_valid),
      .reserve_port      (reserve_port),
      .in_stat           (in_stat),
      .release_in        (release_in),
      .release_valid     (release_valid),
      .release_cells     (release_cells),
      .release_pool      (release_pool),
      .release_lossless  (release_lossless),
      .release_pair      (release_pair),
      .release_xport     (release_xport),
      .shared_used       (shared_used),
      .express_used      (express_used),
      .express_port_used (express_port_used),
      .pair_shared       (pair_shared),
      .pair_headroom     (pair_headroom),
      .reserved          (reserved),
      .port_enable       (port_enable),
      .lossless_cfg      (lossless_cfg),
      .shared_limit      (shared_limit),
      .express_limit     (express_limit),
      .express_max_len   (express_max_len),
      .xoff_thresh       (xoff_thresh),
      .headroom_limit    (headroom_limit),
      .wred_min          (wred_min),
      .wred_max          (wred_max),
      .wred_slope        (wred_slope),
      .wred_weight       (wred_weight),
      .lfsr_write        (lfsr_write),
      .lfsr_wdata        (lfsr_wdata),
      .lfsr_value        (lfsr_value),
      .qcfg_slot         (qcfg_slot),
      .qcfg_valid        (qcfg_valid),
      .qcfg_write        (qcfg_write),
      .qcfg_index        (qcfg_index),
      .qcfg_wdata        (qcfg_wdata),
      .qcfg_rdata        (qcfg_rdata)
  );

  // ==========================================================================
  // Pools and lossless accounting
  // ==========================================================================

  bqt_adm_pools #(
      .CFG    (CFG),
      .xfree_t(xfree_t),
      .PAIR_W (PAIR_W),
      .RES_W  (RES_W)
  ) u_pools (
      .clk              (clk),
      .rst_n            (rst_n),
      .charge_beat      (charge_beat),
      .charge_cells_beat(charge_cells_beat),
      .charge_cells_held(charge_cells_held),
      .charge_pool      (charge_pool),
      .charge_lossless  (charge_lossless),
      .charge_pair      (charge_pair),
      .charge_xport     (charge_xport),
      .release_valid    (release_valid),
      .release_cells    (release_cells),
      .release_pool     (release_pool),
      .release_lossless (release_lossless),
      .release_pair     (release_pair),
      .release_xport    (release_xport),
      .reserve_valid    (reserve_valid),
      .reserve_port     (reserve_port),
      .xfree            (xfree),
      .lossless_cfg     (lossless_cfg),
      .xoff_thresh      (xoff_thresh),
      .xon_thresh       (xon_thresh),
      .hwm_clear        (hwm_clear),
      .hwm_clear_pair   (hwm_clear_pair),
      .shared_used      (shared_used),
      .headroom_used    (headroom_used),
      .express_used     (express_used),
      .express_port_used(express_port_used),
      .pair_shared      (pair_shared),
      .pair_headroom    (pair_headroom),
      .pair_xoff        (pair_xoff),
      .xoff_count       (xoff_count),
      .headroom_hwm     (headroom_hwm),
      .reserved         (reserved),
      .pfc_xoff         (pfc_xoff)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  bqt_adm_csr #(
      .CFG      (CFG),
      .csr_req_t(csr_req_t),
      .csr_rsp_t(csr_rsp_t),
      .PAIR_W   (PAIR_W)
  ) u_csr (
      .clk              (clk),
      .rst_n            (rst_n),
      .core_ready       (core_ready),
      .csr_req          (csr_req),
      .csr_rsp          (csr_rsp),
      .lossless_cfg     (lossless_cfg),
      .shared_limit     (shared_limit),
      .express_limit    (express_limit),
      .express_max_len  (express_max_len),
      .port_max_len     (port_max_len),
      .xoff_thresh      (xoff_thresh),
      .xon_thresh       (xon_thresh),
      .headroom_limit   (headroom_limit),
      .wred_min         (wred_min),
      .wred_max         (wred_max),
      .wred_slope       (wred_slope),
      .wred_weight      (wred_weight),
      .shared_used      (shared_used),
      .headroom_used    (headroom_used),
      .express_used     (express_used),
      .express_port_used(express_port_used),
      .pair_shared      (pair_shared),
      .pair_headroom    (pair_headroom),
      .pair_xoff        (pair_xoff),
      .xoff_count       (xoff_count),
      .headroom_hwm     (headroom_hwm),
      .lfsr_write       (lfsr_write),
      .lfsr_wdata       (lfsr_wdata),
      .lfsr_value       (lfsr_value),
      .hwm_clear        (hwm_clear),
      .hwm_clear_pair   (hwm_clear_pair),
      .qcfg_slot        (qcfg_slot),
      .qcfg_valid       (qcfg_valid),
      .qcfg_write       (qcfg_write),
      .qcfg_index       (qcfg_index),
      .qcfg_wdata       (qcfg_wdata),
      .qcfg_rdata       (qcfg_rdata)
  );

endmodule
