// ============================================================================
// bqt_adm_decide.sv
// Admission decision pipeline and queue counts
// ============================================================================

module bqt_adm_decide
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG         = BQT_CFG_FULL,
    parameter  type         release_t   = bqt_release_t,
    parameter  type         in_stat_t   = bqt_in_stat_t,
    parameter  int unsigned FRAMES      = 8,
    parameter  int unsigned PAIR_W      = 5,
    parameter  int unsigned RES_W       = 5,
    localparam int unsigned TAG_W       = $clog2(FRAMES),
    localparam int unsigned PAIRS       = cfg_pairs(CFG),
    localparam int unsigned PROFILES    = CFG.wred_profiles,
    localparam int unsigned WRED_COLORS = 3,
    localparam int unsigned QUEUES      = cfg_queues(CFG),
    localparam int unsigned QADDR_W     = $clog2(QUEUES),
    localparam int unsigned QCFG_W      = 10
) (
    input  logic clk,
    input  logic rst_n,
    input  logic phase,
    output logic init_done,

    // New frames from the ingress pipeline
    input logic                            sop_valid,
    input logic [  QID_W-1:0]              sop_qid,
    input logic [ PORT_W-1:0]              sop_port,
    input logic [ PRIO_W-1:0]              sop_prio,
    input logic [COLOR_W-1:0]              sop_color,
    input logic [  TAG_W-1:0]              sop_tag,
    input logic [ FRAMES-1:0][CELLS_W-1:0] frame_cells,
    input logic [ FRAMES-1:0]              frame_complete,

    // Decisions, with the tag of the next one a cycle ahead
    output logic                   result_early_valid,
    output logic      [ TAG_W-1:0] result_early_tag,
    output logic                   result_valid,
    output logic      [ TAG_W-1:0] result_tag,
    output logic                   result_admit,
    output bqt_pool_e              result_pool,
    output logic                   result_lossless,
    output logic      [PAIR_W-1:0] result_pair,
    output logic      [PORT_W-1:0] result_xport,
    output logic                   reserve_valid,
    output logic      [PORT_W-1:0] reserve_port,
    output in_stat_t               in_stat,

    // Frame releases
    input  release_t                release_in,
    output logic                    release_valid,
    output logic      [CELLS_W-1:0] release_cells,
    output bqt_pool_e               release_pool,
    output logic                    release_lossless,
    output logic      [ PAIR_W-1:0] release_pair,
    output logic      [ PORT_W-1:0] release_xport,

    // Occupancy
    input logic [  COUNT_W-1:0]              shared_used,
    input logic [  COUNT_W-1:0]              express_used,
    input logic [CFG.ports-1:0][COUNT_W-1:0] express_port_used,
    input logic [    PAIRS-1:0][COUNT_W-1:0] pair_shared,
    input logic [    PAIRS-1:0][COUNT_W-1:0] pair_headroom,
    input logic [CFG.ports-1:0][  RES_W-1:0] reserved,

    // Configuration
    input logic [CFG.ports-1:0]                               port_enable,
    input logic [          7:0]                               lossless_cfg,
    input logic [  COUNT_W-1:0]                               shared_limit,
    input logic [  COUNT_W-1:0]                               express_limit,
    input logic [    LEN_W-1:0]                               express_max_len,
    input logic [    PAIRS-1:0][    COUNT_W-1:0]              xoff_thresh,
    input logic [    PAIRS-1:0][    COUNT_W-1:0]              headroom_limit,
    input logic [ PROFILES-1:0][WRED_COLORS-1:0][COUNT_W-1:0] wred_min,
    input logic [ PROFILES-1:0][WRED_COLORS-1:0][COUNT_W-1:0] wred_max,
    input logic [ PROFILES-1:0][WRED_COLORS-1:0][       31:0] wred_slope,
    input logic [ PROFILES-1:0][            3:0]              wred_weight,

    // Random value for WRED
    input  logic        lfsr_write,
    input  logic [31:0] lfsr_wdata,
    output logic [31:0] lfsr_value,

    // Queue configuration access in the spare slot
    output logic               qcfg_slot,
    input  logic               qcfg_valid,
    input  logic               qcfg_write,
    input  logic [QADDR_W-1:0] qcfg_index,
    input  logic [ QCFG_W-1:0] qcfg_wdata,
    output logic [ QCFG_W-1:0] qcfg_rdata
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int unsigned FRACTION = 8;
  localparam int unsigned AVG_W = COUNT_W + FRACTION;
  localparam int unsigned CMP_W = COUNT_W + FRACTION;
  localparam int unsigned FREE_W = COUNT_W + 1;
  localparam int unsigned BYTE_W = $clog2(KEEP_W);

  localparam logic [31:0] LFSR_TAPS = 32'h8020_0003;
  localparam logic [COUNT_W-1:0] POOL_GUARD = COUNT_W'(CFG.max_frame_cells);
  localparam logic [LEN_W-1:0] FRAME_LIMIT = LEN_W'(CFG.max_frame_cells * KEEP_W);
  localparam logic [QID_W-1:0] QUEUE_END = QID_W'(QUEUES);

  // Each port's share is the express pool over 16, whatever CFG.ports is
  localparam int unsigned SHARE_SHIFT = 4;

  typedef struct packed {
    logic              valid;
    logic [QID_W-1:0]  qid;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0]  tag;
    logic              regular;
    logic              express;
    logic              lossless;
    logic [PAIR_W-1:0] pair;
  } frame_t;

  // Lossless classes whose priority matches
  function automatic logic [1:0] class_match(logic [7:0] config_bits, logic [PRIO_W-1:0] prio);
    logic [1:0] match;
    match[0] = config_bits[3] && (config_bits[2:0] == prio);
    match[1] = (CFG.lossless_classes > 1) && config_bits[7] && (config_bits[6:4] == prio);
    return match;
  endfunction

  function automatic logic [PAIR_W-1:0] pair_index(logic [PORT_W-1:0] port, logic second);
    return PAIR_W'(int'(port) * CFG.lossless_classes + int'(second));
  endfunction

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  frame_t s1, s2, s3, s4, s5, s6, s7;

  logic [       31:0] lfsr_q;
  logic               release_write;
  logic [QADDR_W-1:0] release_queue;
  logic [COUNT_W-1:0] release_count;
  logic               charge_write;
  logic [QADDR_W-1:0] charge_write_queue;
  logic [COUNT_W-1:0] charge_write_data;

  logic               s8_charged;
  logic               s8_complete;
  logic [QADDR_W-1:0] s8_queue;
  logic [  TAG_W-1:0] s8_tag;
  logic [COUNT_W-1:0] s8_held;
  logic [COUNT_W-1:0] s8_charge_data;
  logic               parked_valid;
  logic [QADDR_W-1:0] parked_queue;
  logic [  TAG_W-1:0] parked_tag;
  logic               s2_enabled;
  logic               s4_enabled;
  logic [  AVG_W-1:0] s6_newavg;
  logic               s7_admit;
  logic               s7_enabled;
  logic [  AVG_W-1:0] s7_newavg;
  logic               s7_charged;

  // ==========================================================================
  // Stage 0: entry on a phase 0 cycle
  // ==========================================================================

  // An SOP that arrives on a phase 1 cycle waits one cycle here
  logic               hold_valid_q;
  logic [  QID_W-1:0] hold_qid_q;
  logic [ PORT_W-1:0] hold_port_q;
  logic [ PRIO_W-1:0] hold_prio_q;
  logic [COLOR_W-1:0] hold_color_q;
  logic [  TAG_W-1:0] hold_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_qid_q   <= '0;
      hold_port_q  <= '0;
      hold_prio_q  <= '0;
      hold_color_q <= '0;
      hold_tag_q   <= '0;
    end else begin
      hold_valid_q <= phase && sop_valid;
      if (phase && sop_valid) begin
        hold_qid_q   <= sop_qid;
        hold_port_q  <= sop_port;
        hold_prio_q  <= sop_prio;
        hold_color_q <= sop_color;
        hold_tag_q   <= sop_tag;
      end
    end
  end

  logic               entry_valid;
  logic [  QID_W-1:0] entry_qid;
  logic [ PORT_W-1:0] entry_port;
  logic [ PRIO_W-1:0] entry_prio;
  logic [COLOR_W-1:0] entry_color;
  logic [  TAG_W-1:0] entry_tag;
  logic               entry_port_ok;
  logic               entry_regular;
  logic               entry_express;
  logic [        1:0] entry_match;
  logic               entry_near;
  logic               entry_far;
  logic [CELLS_W-1:0] entry_near_cells;
  logic [CELLS_W-1:0] entry_far_cells;
  logic [CELLS_W-1:0] entry_third_cells;
  logic [CELLS_W-1:0] entry_parked_cells;

  assign entry_valid = !phase && (hold_valid_q || sop_valid);
  assign entry_qid = hold_valid_q ? hold_qid_q : sop_qid;
  assign entry_port = hold_valid_q ? hold_port_q : sop_port;
  assign entry_prio = hold_valid_q ? hold_prio_q : sop_prio;
  assign entry_color = hold_valid_q ? hold_color_q : sop_color;
  assign entry_tag = hold_valid_q ? hold_tag_q : sop_tag;

  assign entry_port_ok = (PORT_W + 1)'(entry_port) < (PORT_W + 1)'(CFG.ports);
  assign entry_regular = (entry_qid < QUEUE_END) && entry_port_ok;
  assign entry_express = entry_qid[QID_W-1] && (entry_qid[QUEUE_W-1:0] < QUEUE_W'(CFG.ports))
      && entry_port_ok;
  assign entry_match = class_match(lossless_cfg, entry_prio);

  // Earlier frames of the same queue one and two slots ahead are still
  // undecided when this frame's count and average are formed, so both
  // outcomes of each are carried until their decisions come back. The frame
  // three slots ahead is decided by stage 1, before its charge is written.
  assign entry_near = s2.valid && s2.regular && (s2.qid == entry_qid) && entry_regular;
  assign entry_far = s4.valid && s4.regular && (s4.qid == entry_qid) && entry_regular;
  assign entry_near_cells = entry_near ? frame_cells[s2.tag] : '0;
  assign entry_far_cells = entry_far ? frame_cells[s4.tag] : '0;
  assign entry_third_cells =
      (s6.valid && s6.regular && (s6.qid == entry_qid) && entry_regular) ? frame_cells[s6.tag] : '0;

  // A charge that waits for its frame's last beat, or starts to wait in this
  // cycle, is written too late for this read and is added like the frames
  // ahead. Its frame is complete by now, so its cell count is final.
  always_comb begin
    entry_parked_cells = '0;
    if (entry_regular) begin
      if (s8_charged && !s8_complete && (s8_queue == entry_qid[QADDR_W-1:0])) begin
        entry_parked_cells = frame_cells[s8_tag];
      end else if (parked_valid && (parked_queue == entry_qid[QADDR_W-1:0])) begin
        entry_parked_cells = frame_cells[parked_tag];
      end
    end
  end

  // ==========================================================================
  // Random value
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= 32'd1;
    end else if (lfsr_write) begin
      lfsr_q <= (lfsr_wdata == '0) ? 32'd1 : lfsr_wdata;
    end else if (entry_valid) begin
      lfsr_q <= (lfsr_q >> 1) ^ (lfsr_q[0] ? LFSR_TAPS : '0);
    end
  end

  assign lfsr_value = lfsr_q;

  // ==========================================================================
  // Per-queue tables
  // ==========================================================================

  logic [COUNT_W-1:0] count_rdata;
  logic [  AVG_W-1:0] average_rdata;
  logic               average_write;
  logic [QADDR_W-1:0] average_waddr;
  logic [  AVG_W-1:0] average_wdata;
  logic [COUNT_W-1:0] s7_held;

  bqt_adm_tables #(
      .CFG      (CFG),
      .release_t(release_t),
      .FRAMES   (FRAMES),
      .PAIR_W   (PAIR_W)
  ) u_tables (
      .clk               (clk),
      .rst_n             (rst_n),
      .phase             (phase),
      .init_done         (init_done),
      .read_valid        (entry_valid && entry_regular),
      .read_queue        (entry_qid[QADDR_W-1:0]),
      .count_data        (count_rdata),
      .average_data      (average_rdata),
      .update_valid      (s7.valid && s7.regular && s7_enabled),
      .update_queue      (s7.qid[QADDR_W-1:0]),
      .update_value      (s7_newavg),
      .charge_valid      (s8_charged && s8_complete),
      .charge_park       (s8_charged && !s8_complete),
      .charge_queue      (s8_queue),
      .charge_tag        (s8_tag),
      .charge_held       (s8_held),
      .charge_value      (s8_charge_data),
      .frame_cells       (frame_cells),
      .frame_complete    (frame_complete),
      .parked_valid      (parked_valid),
      .parked_queue      (parked_queue),
      .parked_tag        (parked_tag),
      .release_write     (release_write),
      .release_queue     (release_queue),
      .release_count     (release_count),
      .charge_write      (charge_write),
      .charge_write_queue(charge_write_queue),
      .charge_write_data (charge_write_data),
      .average_write     (average_write),
      .average_waddr     (average_waddr),
      .average_wdata     (average_wdata),
      .release_in        (release_in),
      .lossless_cfg      (lossless_cfg),
      .release_valid     (release_valid),
      .release_cells     (release_cells),
      .release_pool      (release_pool),
      .release_lossless  (release_lossless),
      .release_pair      (release_pair),
      .release_xport     (release_xport),
      .qcfg_slot         (qcfg_slot),
      .qcfg_valid        (qcfg_valid),
      .qcfg_write        (qcfg_write),
      .qcfg_index        (qcfg_index),
      .qcfg_wdata        (qcfg_wdata),
      .qcfg_rdata        (qcfg_rdata)
  );

  // ==========================================================================
  // Stage 1: table data and count candidates
  // ==========================================================================

  logic [COLOR_W-1:0]              s1_color;
  logic [       31:0]              s1_lfsr;
  logic                            s1_avg_near;
  logic                            s1_avg_far;
  logic [        3:0][CELLS_W+1:0] s1_add;
  logic [        3:0][CELLS_W+1:0] s1_add_third;
  logic                            s1_forward_q;
  logic [COUNT_W-1:0]              s1_forward_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1                <= '0;
      s1_color          <= '0;
      s1_lfsr           <= '0;
      s1_avg_near       <= 1'b0;
      s1_avg_far        <= 1'b0;
      s1_add            <= '0;
      s1_add_third      <= '0;
      s1_forward_q      <= 1'b0;
      s1_forward_data_q <= '0;
    end else begin
      s1.valid    <= entry_valid;
      s1.qid      <= entry_qid;
      s1.port     <= entry_port;
      s1.tag      <= entry_tag;
      s1.regular  <= entry_regular;
      s1.express  <= entry_express;
      s1.lossless <= entry_regular && (entry_match != '0);
      s1.pair     <= pair_index(entry_port, !entry_match[0]);
      s1_color    <= entry_color;
      s1_lfsr     <= lfsr_q;
      s1_avg_near <= entry_near && s2.regular && s2_enabled;
      s1_avg_far  <= entry_far && s4.regular && s4_enabled;
      for (int k = 0; k < 4; k++) begin
        s1_add[k] <= (k[0] ? (CELLS_W + 2)'(entry_near_cells) : '0)
            + (k[1] ? (CELLS_W + 2)'(entry_far_cells) : '0) + (CELLS_W + 2)'(entry_parked_cells);
        s1_add_third[k] <= (k[0] ? (CELLS_W + 2)'(entry_near_cells) : '0)
            + (k[1] ? (CELLS_W + 2)'(entry_far_cells) : '0) + (CELLS_W + 2)'(entry_parked_cells)
            + (CELLS_W + 2)'(entry_third_cells);
      end
      // The read of this cycle misses a write to the same entry
      s1_forward_q      <= charge_write && (charge_write_queue == entry_qid[QADDR_W-1:0]);
      s1_forward_data_q <= charge_write_data;
    end
  end

  logic [COUNT_W-1:0]              s1_count_base;
  logic [        3:0][COUNT_W-1:0] s1_count;
  logic [  AVG_W-1:0]              s1_average_base;

  always_comb begin
    if (release_write && (release_queue == s1.qid[QADDR_W-1:0])) s1_count_base = release_count;
    else if (s1_forward_q) s1_count_base = s1_forward_data_q;
    else s1_count_base = count_rdata;
  end

  // Candidates indexed by {far frame admitted, near frame admitted}. The
  // frame three slots ahead is in stage 7 now with its outcome known.
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      s1_count[k] = s1_count_base + COUNT_W'(s7_charged ? s1_add_third[k] : s1_add[k]);
    end
  end

  assign s1_average_base = (average_write && (average_waddr == s1.qid[QADDR_W-1:0])) ?
      average_wdata : average_rdata;

  // ==========================================================================
  // Stages 2 to 6: frame, enables and current count
  // ==========================================================================

  // The average and WRED arithmetic runs alongside in bqt_adm_wred. The
  // current count of each frame's queue follows every later table write,
  // for the frame's own charge in stage 8.
  logic [COUNT_W-1:0] s2_held;
  logic [COUNT_W-1:0] s3_held;
  logic [COUNT_W-1:0] s4_held;
  logic [COUNT_W-1:0] s5_held;
  logic [COUNT_W-1:0] s6_held;
  logic               s3_enabled;
  logic               s5_enabled;
  logic               s6_enabled;
  logic [COUNT_W-1:0] s5_xoff;
  logic [COUNT_W-1:0] s5_headroom;
  logic [COUNT_W-1:0] s6_xoff;
  logic [COUNT_W-1:0] s6_headroom;
  logic               wred_drop;
  logic [  CMP_W-1:0] s6_threshold_operand;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2         <= '0;
      s3         <= '0;
      s4         <= '0;
      s5         <= '0;
      s6         <= '0;
      s2_enabled <= 1'b0;
      s3_enabled <= 1'b0;
      s4_enabled <= 1'b0;
      s5_enabled <= 1'b0;
      s6_enabled <= 1'b0;
      s2_held    <= '0;
      s3_held    <= '0;
      s4_held    <= '0;
      s5_held    <= '0;
      s6_held    <= '0;
    end else begin
      s2 <= s1;
      s3 <= s2;
      s4 <= s3;
      s5 <= s4;
      s6 <= s5;
      s2_enabled <= qcfg_rdata[0];
      s3_enabled <= s2_enabled;
      s4_enabled <= s3_enabled;
      s5_enabled <= s4_enabled;
      s6_enabled <= s5_enabled;
      s2_held <= s1_count_base;
      s3_held <= (charge_write && (charge_write_queue == s2.qid[QADDR_W-1:0])) ?
          charge_write_data : s2_held;
      s4_held <= (release_write && (release_queue == s3.qid[QADDR_W-1:0])) ?
          release_count : s3_held;
      s5_held <= (charge_write && (charge_write_queue == s4.qid[QADDR_W-1:0])) ?
          charge_write_data : s4_held;
      s6_held <= (release_write && (release_queue == s5.qid[QADDR_W-1:0])) ?
          release_count : s5_held;
    end
  end

  // Stage 7 holds the frame two slots ahead of stage 3 and one slot ahead of
  // stage 5, so its outcome picks the count and average candidates there.
  assign s7_charged = s7.valid && s7.regular && s7_admit;

  bqt_adm_wred #(
      .CFG(CFG)
  ) u_wred (
      .clk              (clk),
      .rst_n            (rst_n),
      .count            (s1_count),
      .average_base     (s1_average_base),
      .average_near     (s1_avg_near),
      .average_far      (s1_avg_far),
      .alpha            (qcfg_rdata[4:1]),
      .profile          (qcfg_rdata[8:5]),
      .wred_enable      (qcfg_rdata[9]),
      .color            (s1_color),
      .lfsr             (s1_lfsr),
      .ahead_charged    (s7_charged),
      .wred_min         (wred_min),
      .wred_max         (wred_max),
      .wred_slope       (wred_slope),
      .wred_weight      (wred_weight),
      .newavg           (s6_newavg),
      .wred_drop        (wred_drop),
      .threshold_operand(s6_threshold_operand)
  );

  always_comb begin
    s5_xoff     = '1;
    s5_headroom = '0;
    for (int i = 0; i < PAIRS; i++) begin
      if (s5.pair == PAIR_W'(i)) begin
        s5_xoff     = xoff_thresh[i];
        s5_headroom = headroom_limit[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_xoff     <= '0;
      s6_headroom <= '0;
    end else begin
      s6_xoff     <= s5_xoff;
      s6_headroom <= s5_headroom;
    end
  end

  // ==========================================================================
  // Stage 6: decision against the live pools
  // ==========================================================================

  logic        [   FREE_W-1:0] shared_room;
  logic        [  COUNT_W-1:0] shared_free;
  logic                        guard_ok;
  logic                        threshold_drop;
  logic        [  COUNT_W-1:0] pick_shared;
  logic        [  COUNT_W-1:0] pick_headroom;
  logic        [    RES_W-1:0] pick_reserved;
  logic        [   FREE_W-1:0] express_room;
  logic        [  CELLS_W-1:0] express_need_q;
  logic        [  CELLS_W-1:0] express_need_late_q;
  logic        [  COUNT_W-1:0] express_limit_q;
  logic                        express_ok;
  logic        [  COUNT_W-1:0] share_base;
  logic        [  COUNT_W-1:0] share_room_q;
  logic        [  COUNT_W-1:0] pick_xport_used;
  logic                        pick_port_enabled;
  logic                        share_ok;
  logic        [CFG.ports-1:0] port_enable_q;
  logic                        decide_admit;
  bqt_pool_e                   decide_pool;
  bqt_reason_e                 decide_reason;

  // Cells an express frame may take, with the same cut as the ingress
  logic        [    LEN_W-1:0] express_limit_bytes;
  // verilator lint_off UNUSEDSIGNAL
  // The low bits are the byte offset within the last cell
  logic        [    LEN_W-1:0] express_limit_less;
  // verilator lint_on UNUSEDSIGNAL

  assign express_limit_bytes = (express_max_len > FRAME_LIMIT) ? FRAME_LIMIT : express_max_len;
  assign express_limit_less = express_limit_bytes - 1'b1;

  // Share less one frame, so the test is one compare of the port's count.
  // The pool test takes the limit and the frame size from flops that switch
  // in the same cycle as the share, so no decision mixes old and new values.
  assign share_base = express_limit >> SHARE_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      express_need_q      <= '0;
      express_need_late_q <= '0;
      express_limit_q     <= '0;
      share_room_q        <= '0;
      port_enable_q  <= '0;
    end else begin
      express_need_q <= (express_limit_bytes == '0) ? CELLS_W'(1) :
          CELLS_W'(express_limit_less[LEN_W-1:BYTE_W]) + 1'b1;
      express_need_late_q <= express_need_q;
      express_limit_q <= express_limit;
      share_room_q <= (share_base > COUNT_W'(express_need_q)) ?
          share_base - COUNT_W'(express_need_q) : '0;
      port_enable_q <= port_enable;
    end
  end

  assign shared_room = FREE_W'(shared_limit) - FREE_W'(shared_used);
  assign shared_free = shared_room[FREE_W-1] ? '0 : shared_room[COUNT_W-1:0];
  assign guard_ok = shared_free >= POOL_GUARD;
  assign threshold_drop = s6_threshold_operand >= CMP_W'(shared_free);

  always_comb begin
    pick_shared   = '0;
    pick_headroom = '0;
    for (int i = 0; i < PAIRS; i++) begin
      if (s6.pair == PAIR_W'(i)) begin
        pick_shared   = pair_shared[i];
        pick_headroom = pair_headroom[i];
      end
    end
    pick_reserved     = '0;
    pick_xport_used   = '0;
    pick_port_enabled = 1'b0;
    for (int p = 0; p < CFG.ports; p++) begin
      if (s6.qid[PORT_W-1:0] == PORT_W'(p)) begin
        pick_reserved     = reserved[p];
        pick_xport_used   = express_port_used[p];
        pick_port_enabled = port_enable_q[p];
      end
    end
  end

  assign express_room = FREE_W'(express_limit_q) - FREE_W'(express_used);
  assign express_ok   = !express_room[FREE_W-1] && (express_room >= FREE_W'(express_need_late_q));
  assign share_ok     = pick_xport_used <= share_room_q;

  always_comb begin
    decide_admit  = 1'b0;
    decide_pool   = POOL_NONE;
    decide_reason = DROP_NONE;
    if (!s6.regular && !s6.express) begin
      decide_reason = DROP_INVALID_QUEUE;
    end else if (s6.regular && !s6_enabled) begin
      decide_reason = DROP_DISABLED;
    end else if (s6.express) begin
      if (!pick_port_enabled) begin
        decide_reason = DROP_EXPRESS_PORT;
      end else if (pick_reserved >= RES_W'(CFG.express_depth)) begin
        decide_reason = DROP_EXPRESS_FIFO;
      end else if (!express_ok) begin
        decide_reason = DROP_EXPRESS_POOL;
      end else if (!share_ok) begin
        decide_reason = DROP_EXPRESS_SHARE;
      end else begin
        decide_admit = 1'b1;
        decide_pool  = POOL_EXPRESS;
      end
    end else if (s6.lossless) begin
      if ((pick_shared < s6_xoff) && guard_ok) begin
        decide_admit = 1'b1;
        decide_pool  = POOL_SHARED;
      end else if (pick_headroom < s6_headroom) begin
        decide_admit = 1'b1;
        decide_pool  = POOL_HEADROOM;
      end else begin
        decide_reason = DROP_HEADROOM;
      end
    end else if (!guard_ok) begin
      decide_reason = DROP_SHARED_POOL;
    end else if (threshold_drop) begin
      decide_reason = DROP_THRESHOLD;
    end else if (wred_drop) begin
      decide_reason = DROP_WRED;
    end else begin
      decide_admit = 1'b1;
      decide_pool  = POOL_SHARED;
    end
  end

  // ==========================================================================
  // Stage 7: results and write-back
  // ==========================================================================

  bqt_pool_e   s7_pool;
  bqt_reason_e s7_reason;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7         <= '0;
      s7_admit   <= 1'b0;
      s7_pool    <= POOL_NONE;
      s7_reason  <= DROP_NONE;
      s7_enabled <= 1'b0;
      s7_newavg  <= '0;
      s7_held    <= '0;
    end else begin
      s7 <= s6;
      s7_admit <= decide_admit;
      s7_pool <= decide_pool;
      s7_reason <= decide_reason;
      s7_enabled <= s6_enabled;
      s7_newavg <= s6_newavg;
      s7_held <= (charge_write && (charge_write_queue == s6.qid[QADDR_W-1:0])) ?
          charge_write_data : s6_held;
    end
  end

  assign result_early_valid = s6.valid;
  assign result_early_tag = s6.tag;
  assign result_valid = s7.valid;
  assign result_tag = s7.tag;
  assign result_admit = s7_admit;
  assign result_pool = s7_pool;
  assign result_lossless = s7.lossless;
  assign result_pair = s7.pair;
  assign result_xport = s7.qid[PORT_W-1:0];
  assign reserve_valid = s7.valid && s7_admit && s7.express;
  assign reserve_port = s7.qid[PORT_W-1:0];

  // ==========================================================================
  // Stage 8: queue count charge
  // ==========================================================================

  // Complete in stage 7 means the last beat was taken by the decision cycle,
  // so the cell count read here is final.
  logic [COUNT_W-1:0] s7_current;

  assign s7_current = (release_write && (release_queue == s7.qid[QADDR_W-1:0])) ?
      release_count : s7_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s8_charged     <= 1'b0;
      s8_complete    <= 1'b0;
      s8_queue       <= '0;
      s8_tag         <= '0;
      s8_held        <= '0;
      s8_charge_data <= '0;
    end else begin
      s8_charged     <= s7_charged;
      s8_complete    <= frame_complete[s7.tag];
      s8_queue       <= s7.qid[QADDR_W-1:0];
      s8_tag         <= s7.tag;
      s8_held        <= s7_current;
      s8_charge_data <= s7_current + COUNT_W'(frame_cells[s7.tag]);
    end
  end

  always_comb begin
    in_stat          = '0;
    in_stat.valid    = s7.valid;
    in_stat.qid      = s7.qid;
    in_stat.in_port  = s7.port;
    in_stat.accepted = s7_admit;
    in_stat.reason   = s7_reason;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_adm_entry_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !phase && hold_valid_q |-> !sop_valid)
  else $error("SOP lost at the decision entry");

  bqt_adm_stage7_phase :
  assert property (@(posedge clk) disable iff (!rst_n) s7.valid |-> phase)
  else $error("decision write-back off its slot phase");

  bqt_adm_reserve_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
        reserve_valid |-> (PORT_W + 1)'(reserve_port) < (PORT_W + 1)'(CFG.ports))
  else $error("express reservation for a missing port");
`endif

endmodule
