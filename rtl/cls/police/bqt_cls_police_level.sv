// ============================================================================
// bqt_cls_police_level.sv
// One policer level: state, profiles and update loop
// ============================================================================

module bqt_cls_police_level
  import bqt_pkg::COLOR_W;
  import bqt_pkg::COLOR_GREEN;
  import bqt_pkg::COLOR_YELLOW;
  import bqt_pkg::COLOR_RED;
  import bqt_cls_pkg::*;
#(
    parameter  bqt_cls_cfg_t CFG             = BQT_CLS_CFG_FULL,
    parameter  int unsigned  ENTRIES         = cfg_policers(CFG),
    parameter  type          profile_t       = logic,
    parameter  type          policer_t       = logic,
    localparam int unsigned  ENTRY_W         = index_w(ENTRIES),
    localparam int unsigned  PROFILE_INDEX_W = index_w(CFG.profiles)
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // High in the first cycle of every slot
    input logic slot_start,

    // Frame or sweep, issued in the first cycle of a slot
    input logic               issue_valid,
    input logic [ENTRY_W-1:0] issue_index,
    input logic [ TIME_W-1:0] issue_time,
    input logic               issue_charge,
    input logic [  LEN_W-1:0] issue_length,

    // Colors, eight cycles after the issue
    output logic [COLOR_W-1:0] level_color,
    input  logic [COLOR_W-1:0] final_color,

    // Software access, second cycle of a slot, data two cycles later
    input  logic                           sw_read,
    input  logic                           sw_write,
    input  logic     [        ENTRY_W-1:0] sw_index,
    input  policer_t                       sw_wdata,
    output policer_t                       sw_rdata,
    input  logic                           profile_read,
    input  logic                           profile_write,
    input  logic     [PROFILE_INDEX_W-1:0] profile_index,
    input  profile_t                       profile_wdata,
    output profile_t                       profile_rdata
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned PROFILES = CFG.profiles;
  localparam int unsigned STATE_BITS = $bits(policer_t);
  localparam int unsigned PROFILE_BITS = $bits(profile_t);
  localparam int unsigned INIT_COUNT = (ENTRIES > PROFILES) ? ENTRIES : PROFILES;
  localparam int unsigned INIT_W = index_w(INIT_COUNT);

  // Buckets: committed (CIR, CBS) and peak (PIR, PBS)
  localparam int unsigned BUCKETS = 2;
  localparam int unsigned COMMITTED = 0;
  localparam int unsigned PEAK = 1;

  // An operation writes its state back ten cycles after its issue, so the
  // five slots before it may hold a newer value than the RAM. Ages count
  // slots since the issue; the sixth age keeps the profile of the oldest.
  localparam int unsigned BYPASS = 5;
  localparam int unsigned AGES = BYPASS + 1;
  localparam int unsigned SOURCE_W = 3;
  localparam int unsigned STAGES = 8;

  localparam int unsigned ELAPSED_W = TIME_W - 1;
  localparam int unsigned PIECES = 4;
  localparam int unsigned PIECE_W = RATE_W / PIECES;
  localparam int unsigned PRODUCT_W = RATE_W + ELAPSED_W;
  localparam int unsigned SUM_W = TOKEN_W + 2;
  localparam int unsigned COUNTED_W = LEN_W + 2;
  localparam logic [LEN_W-1:0] COUNTED_MAX = '1;
  localparam logic [TOKEN_W-1:0] FILL_MAX = '1;

  // ==========================================================================
  // Post-reset sweep
  // ==========================================================================

  logic [INIT_W-1:0] init_index;
  logic              init_state;
  logic              init_profile;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      init_index <= init_index + 1'b1;
      if (init_index == INIT_W'(INIT_COUNT - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  assign init_state   = !init_done && int'(init_index) < ENTRIES;
  assign init_profile = !init_done && int'(init_index) < PROFILES;

  // ==========================================================================
  // Operations in flight
  // ==========================================================================

  logic [             AGES:1]                      track_valid;
  logic [             AGES:1]                      track_killed;
  logic [             AGES:1][        ENTRY_W-1:0] track_index;
  logic [             AGES:1][         TIME_W-1:0] track_time;
  logic [             AGES:2][PROFILE_INDEX_W-1:0] track_profile;
  logic [PROFILE_INDEX_W-1:0]                      s2_profile_index;

  // The newest live operation on the same policer, if any, is the source
  logic [       SOURCE_W-1:0]                      issue_source;
  logic [         TIME_W-1:0]                      issue_source_time;

  always_comb begin
    issue_source      = '0;
    issue_source_time = track_time[1];
    for (int age = BYPASS; age >= 1; age--) begin
      if (track_valid[age] && !track_killed[age] && track_index[age] == issue_index) begin
        issue_source      = SOURCE_W'(age);
        issue_source_time = track_time[age];
      end
    end
  end

  // A software write kills the operations that read the policer before it,
  // so that none of them writes back over it or feeds a later frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid  <= '0;
      track_killed <= '0;
    end else if (slot_start) begin
      track_valid  <= {track_valid[AGES-1:1], issue_valid};
      track_killed <= {track_killed[AGES-1:1], 1'b0};
    end else if (sw_write) begin
      for (int age = 1; age <= BYPASS; age++) begin
        if (track_index[age] == sw_index) begin
          track_killed[age] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_start) begin
      track_index   <= {track_index[AGES-1:1], issue_index};
      track_time    <= {track_time[AGES-1:1], issue_time};
      track_profile <= {track_profile[AGES-1:2], s2_profile_index};
    end
  end

  // ==========================================================================
  // Policer state RAM
  // ==========================================================================

  logic                                state_re;
  logic     [ENTRY_W-1:0]              state_raddr;
  policer_t                            state_rdata;
  logic                                state_we;
  logic     [ENTRY_W-1:0]              state_waddr;
  policer_t                            state_wdata;
  logic                                writeback;
  logic     [BUCKETS-1:0][TOKEN_W-1:0] result;

  assign writeback   = slot_start && track_valid[BYPASS] && !track_killed[BYPASS];
  assign state_re    = (issue_valid && issue_source == '0) || sw_read;
  assign state_raddr = sw_read ? sw_index : issue_index;
  assign state_we    = init_state || sw_write || writeback;

  always_comb begin
    state_waddr = track_index[BYPASS];
    state_wdata = '{
        profile: track_profile[BYPASS],
        stamp: track_time[BYPASS],
        peak: result[PEAK],
        committed: result[COMMITTED]
    };
    if (!init_done) begin
      state_waddr = ENTRY_W'(init_index);
      state_wdata = '0;
    end else if (sw_write) begin
      state_waddr = sw_index;
      state_wdata = sw_wdata;
    end
  end

  bqt_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(STATE_BITS)
  ) u_state (
      .clk  (clk),
      .re   (state_re),
      .raddr(state_raddr),
      .rdata(state_rdata),
      .we   (state_we),
      .waddr(state_waddr),
      .wdata(state_wdata),
      .wmask({STATE_BITS{1'b1}})
  );

  logic sw_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_read_q <= 1'b0;
    end else begin
      sw_read_q <= sw_read;
    end
  end

  always_ff @(posedge clk) begin
    if (sw_read_q) begin
      sw_rdata <= state_rdata;
    end
  end

  // ==========================================================================
  // Profile RAM
  // ==========================================================================

  logic     [           STAGES:1] stage_valid;

  logic                           profile_re;
  logic     [PROFILE_INDEX_W-1:0] profile_raddr;
  logic     [PROFILE_INDEX_W-1:0] s2_profile_bounded;
  profile_t                       profile_ram_rdata;
  logic                           profile_we;
  logic     [PROFILE_INDEX_W-1:0] profile_waddr;
  profile_t                       profile_ram_wdata;
  logic                           profile_read_q;

  assign s2_profile_bounded = (int'(s2_profile_index) < PROFILES) ? s2_profile_index : '0;
  assign profile_re         = stage_valid[2] || profile_read;
  assign profile_raddr      = profile_read ? profile_index : s2_profile_bounded;
  assign profile_we         = init_profile || profile_write;
  assign profile_waddr      = init_done ? profile_index : PROFILE_INDEX_W'(init_index);
  assign profile_ram_wdata  = init_done ? profile_wdata : '0;

  bqt_ram_1r1w #(
      .DEPTH(PROFILES),
      .WIDTH(PROFILE_BITS)
  ) u_profile (
      .clk  (clk),
      .re   (profile_re),
      .raddr(profile_raddr),
      .rdata(profile_ram_rdata),
      .we   (profile_we),
      .waddr(profile_waddr),
      .wdata(profile_ram_wdata),
      .wmask({PROFILE_BITS{1'b1}})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_read_q <= 1'b0;
    end else begin
      profile_read_q <= profile_read;
    end
  end

  always_ff @(posedge clk) begin
    if (profile_read_q) begin
      profile_rdata <= profile_ram_rdata;
    end
  end

  // ==========================================================================
  // Stages 1 and 2: state read, profile read and elapsed time
  // ==========================================================================

  logic                                  s1_charge;
  logic     [   TIME_W-1:0]              s1_time;
  logic     [    LEN_W-1:0]              s1_length;
  logic     [ SOURCE_W-1:0]              s1_source;
  logic     [   TIME_W-1:0]              s1_source_time;

  logic                                  s2_charge;
  logic     [   TIME_W-1:0]              s2_time;
  logic     [    LEN_W-1:0]              s2_length;
  logic     [ SOURCE_W-1:0]              s2_source;
  logic     [   TIME_W-1:0]              s2_source_time;
  policer_t                              s2_state;
  logic     [   TIME_W-1:0]              s2_stamp;
  logic     [   TIME_W-1:0]              s2_gap;

  logic                                  s3_charge;
  logic     [    LEN_W-1:0]              s3_length;
  logic     [ SOURCE_W-1:0]              s3_source;
  logic     [ELAPSED_W-1:0]              s3_elapsed;
  logic                                  s3_zero;
  logic     [  BUCKETS-1:0][TOKEN_W-1:0] s3_tokens;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    s1_charge      <= issue_charge;
    s1_time        <= issue_time;
    s1_length      <= issue_length;
    s1_source      <= issue_source;
    s1_source_time <= issue_source_time;

    s2_charge      <= s1_charge;
    s2_time        <= s1_time;
    s2_length      <= s1_length;
    s2_source      <= s1_source;
    s2_source_time <= s1_source_time;
    s2_state       <= state_rdata;
  end

  // Profile and stamp of the source: the RAM, or the operation in flight
  always_comb begin
    s2_profile_index = s2_state.profile;
    s2_stamp         = s2_state.stamp;
    for (int age = 1; age <= BYPASS; age++) begin
      if (s2_source == SOURCE_W'(age)) begin
        s2_profile_index = track_profile[age+1];
        s2_stamp         = s2_source_time;
      end
    end
  end

  assign s2_gap = s2_time - s2_stamp;

  always_ff @(posedge clk) begin
    s3_charge            <= s2_charge;
    s3_length            <= s2_length;
    s3_source            <= s2_source;
    s3_elapsed           <= s2_gap[TIME_W-1] ? '0 : s2_gap[ELAPSED_W-1:0];
    s3_zero              <= s2_profile_index == '0;
    s3_tokens[COMMITTED] <= s2_state.committed;
    s3_tokens[PEAK]      <= s2_state.peak;
  end

  // ==========================================================================
  // Stage 4: partial products and counted length
  // ==========================================================================

  logic                                  s4_charge;
  logic     [    LEN_W-1:0]              s4_length;
  logic     [ SOURCE_W-1:0]              s4_source;
  logic     [ELAPSED_W-1:0]              s4_elapsed;
  logic                                  s4_zero;
  logic     [  BUCKETS-1:0][TOKEN_W-1:0] s4_tokens;
  profile_t                              s4_profile;
  logic     [  BUCKETS-1:0][ RATE_W-1:0] s4_rate;
  logic     [  BUCKETS-1:0][BURST_W-1:0] s4_burst;
  logic     [COUNTED_W-1:0]              s4_sum;
  logic     [    LEN_W-1:0]              s4_counted;

  always_ff @(posedge clk) begin
    s4_charge  <= s3_charge;
    s4_length  <= s3_length;
    s4_source  <= s3_source;
    s4_elapsed <= s3_elapsed;
    s4_zero    <= s3_zero;
    s4_tokens  <= s3_tokens;
    s4_profile <= profile_ram_rdata;
  end

  assign s4_rate[COMMITTED] = s4_profile.cir;
  assign s4_rate[PEAK] = s4_profile.pir;
  assign s4_burst[COMMITTED] = s4_profile.cbs;
  assign s4_burst[PEAK] = s4_profile.pbs;

  // Length plus the signed adjustment, clamped to the length range. A sweep
  // counts nothing.
  assign s4_sum = COUNTED_W'(s4_length) +
      {{(COUNTED_W - ADJUST_W) {s4_profile.adjust[ADJUST_W-1]}}, s4_profile.adjust};

  always_comb begin
    s4_counted = s4_sum[LEN_W-1:0];
    if (!s4_charge || s4_sum[COUNTED_W-1]) begin
      s4_counted = '0;
    end else if (s4_sum[LEN_W]) begin
      s4_counted = COUNTED_MAX;
    end
  end

  // Rate x elapsed as four products of 8 x 19 bits, one per rate byte
  logic [BUCKETS-1:0][PIECES-1:0][PIECE_W+ELAPSED_W-1:0] s5_piece;

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUCKETS; b++) begin
      for (int p = 0; p < PIECES; p++) begin
        s5_piece[b][p] <= s4_rate[b][p*PIECE_W+:PIECE_W] * s4_elapsed;
      end
    end
  end

  // ==========================================================================
  // Stage 5: products and burst comparisons
  // ==========================================================================

  logic                             s5_charge;
  logic [SOURCE_W-1:0]              s5_source;
  logic                             s5_zero;
  logic [ BUCKETS-1:0][TOKEN_W-1:0] s5_tokens;
  logic [ BUCKETS-1:0][BURST_W-1:0] s5_burst;
  logic [   LEN_W-1:0]              s5_counted;

  always_ff @(posedge clk) begin
    s5_charge  <= s4_charge;
    s5_source  <= s4_source;
    s5_zero    <= s4_zero;
    s5_tokens  <= s4_tokens;
    s5_burst   <= s4_burst;
    s5_counted <= s4_counted;
  end

  logic [BUCKETS-1:0][PRODUCT_W-1:0] s6_product;
  logic [BUCKETS-1:0]                s6_burst_short;
  logic [BUCKETS-1:0][  BURST_W-1:0] s6_burst_left;

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUCKETS; b++) begin
      s6_product[b] <= PRODUCT_W'(s5_piece[b][0]) +
          (PRODUCT_W'(s5_piece[b][1]) << PIECE_W) +
          (PRODUCT_W'(s5_piece[b][2]) << (2 * PIECE_W)) +
          (PRODUCT_W'(s5_piece[b][3]) << (3 * PIECE_W));
      s6_burst_short[b] <= s5_burst[b] < BURST_W'(s5_counted);
      s6_burst_left[b] <= s5_burst[b] - BURST_W'(s5_counted);
    end
  end

  // ==========================================================================
  // Stage 6: loop constants and the older bypass sources
  // ==========================================================================

  logic                             s6_charge;
  logic [SOURCE_W-1:0]              s6_source;
  logic                             s6_zero;
  logic [ BUCKETS-1:0][TOKEN_W-1:0] s6_tokens;
  logic [ BUCKETS-1:0][BURST_W-1:0] s6_burst;
  logic [   LEN_W-1:0]              s6_counted;
  logic [ BUCKETS-1:0][TOKEN_W-1:0] s6_fill;
  logic [ BUCKETS-1:0][TOKEN_W-1:0] s6_base;
  logic [ BUCKETS-1:0][TOKEN_W-1:0] history    [3];

  always_ff @(posedge clk) begin
    s6_charge  <= s5_charge;
    s6_source  <= s5_source;
    s6_zero    <= s5_zero;
    s6_tokens  <= s5_tokens;
    s6_burst   <= s5_burst;
    s6_counted <= s5_counted;
  end

  // Fill capped below 2^47, which still saturates at every burst
  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      s6_fill[b] = (s6_product[b][PRODUCT_W-1:TOKEN_W] != '0) ? FILL_MAX :
          s6_product[b][TOKEN_W-1:0];
    end
  end

  // Sources two to five slots back have left the loop and wait in the result
  // and history registers; one slot back is taken inside the loop.
  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      unique case (s6_source)
        SOURCE_W'(2): s6_base[b] = result[b];
        SOURCE_W'(3): s6_base[b] = history[0][b];
        SOURCE_W'(4): s6_base[b] = history[1][b];
        SOURCE_W'(5): s6_base[b] = history[2][b];
        default:      s6_base[b] = s6_tokens[b];
      endcase
    end
  end

  // ==========================================================================
  // Stage 7: fill, saturation and length comparisons
  // ==========================================================================

  // Three sums per bucket: the tokens plus the fill, plus the fill minus the
  // burst, and plus the fill minus the counted length. The constants are
  // ready before the loop, so the loop only adds the tokens.
  localparam int unsigned SUMS = 3;
  localparam int unsigned FILLED = 0;
  localparam int unsigned OVER_BURST = 1;
  localparam int unsigned OVER_LENGTH = 2;

  // Each sum is split in two halves across the slot. The first cycle adds
  // the low half and both choices of the high half, the second picks one by
  // the low carry, so neither cycle carries through all 49 bits.
  localparam int unsigned LOW_W = 24;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;

  logic                                       s7_charge;
  logic                                       s7_bypass;
  logic                                       s7_zero;
  logic [BUCKETS-1:0][TOKEN_W-1:0]            s7_base;
  logic [BUCKETS-1:0][   SUMS-1:0][SUM_W-1:0] s7_addend;
  logic [BUCKETS-1:0][BURST_W-1:0]            s7_burst;
  logic [BUCKETS-1:0]                         s7_burst_short;
  logic [BUCKETS-1:0][BURST_W-1:0]            s7_burst_left;
  logic [BUCKETS-1:0][TOKEN_W-1:0]            s7_tokens;

  // A level with profile 0 fills nothing and never saturates
  always_ff @(posedge clk) begin
    s7_charge      <= s6_charge;
    s7_bypass      <= s6_source == SOURCE_W'(1);
    s7_zero        <= s6_zero;
    s7_base        <= s6_base;
    s7_burst       <= s6_burst;
    s7_burst_short <= s6_burst_short;
    s7_burst_left  <= s6_burst_left;
    for (int b = 0; b < BUCKETS; b++) begin
      if (s6_zero) begin
        s7_addend[b][FILLED]      <= '0;
        s7_addend[b][OVER_BURST]  <= {1'b1, {(SUM_W - 1) {1'b0}}};
        s7_addend[b][OVER_LENGTH] <= '0;
      end else begin
        s7_addend[b][FILLED] <= SUM_W'(s6_fill[b]);
        s7_addend[b][OVER_BURST] <= SUM_W'(s6_fill[b]) - SUM_W'({s6_burst[b], {RATE_FRAC_W{1'b0}}});
        s7_addend[b][OVER_LENGTH] <= SUM_W'(s6_fill[b]) - SUM_W'({s6_counted, {RATE_FRAC_W{1'b0}}});
      end
    end
  end

  // Tokens of the previous slot's operation come straight from the loop
  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      s7_tokens[b] = s7_bypass ? result[b] : s7_base[b];
    end
  end

  logic                                        s8_charge;
  logic                                        s8_zero;
  logic [BUCKETS-1:0][   SUMS-1:0][ LOW_W-1:0] s8_low;
  logic [BUCKETS-1:0][   SUMS-1:0]             s8_carry;
  logic [BUCKETS-1:0][   SUMS-1:0][HIGH_W-1:0] s8_high;
  logic [BUCKETS-1:0][   SUMS-1:0][HIGH_W-1:0] s8_high_carry;
  logic [BUCKETS-1:0][BURST_W-1:0]             s8_burst;
  logic [BUCKETS-1:0]                          s8_burst_short;
  logic [BUCKETS-1:0][BURST_W-1:0]             s8_burst_left;

  always_ff @(posedge clk) begin
    logic [SUM_W-1:0] tokens;
    logic [  LOW_W:0] low;
    s8_charge      <= s7_charge;
    s8_zero        <= s7_zero;
    s8_burst       <= s7_burst;
    s8_burst_short <= s7_burst_short;
    s8_burst_left  <= s7_burst_left;
    for (int b = 0; b < BUCKETS; b++) begin
      tokens = SUM_W'(s7_tokens[b]);
      for (int k = 0; k < SUMS; k++) begin
        low = (LOW_W + 1)'(tokens[LOW_W-1:0]) + (LOW_W + 1)'(s7_addend[b][k][LOW_W-1:0]);
        s8_low[b][k] <= low[LOW_W-1:0];
        s8_carry[b][k] <= low[LOW_W];
        s8_high[b][k] <= tokens[SUM_W-1:LOW_W] + s7_addend[b][k][SUM_W-1:LOW_W];
        s8_high_carry[b][k] <= tokens[SUM_W-1:LOW_W] + s7_addend[b][k][SUM_W-1:LOW_W] + 1'b1;
      end
    end
  end

  logic [BUCKETS-1:0][   SUMS-1:0][SUM_W-1:0] s8_total;
  logic [BUCKETS-1:0][TOKEN_W-1:0]            s8_sum;
  logic [BUCKETS-1:0][TOKEN_W-1:0]            s8_spent;
  logic [BUCKETS-1:0]                         s8_saturated;
  logic [BUCKETS-1:0]                         s8_sum_short;

  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      for (int k = 0; k < SUMS; k++) begin
        s8_total[b][k] = {s8_carry[b][k] ? s8_high_carry[b][k] : s8_high[b][k], s8_low[b][k]};
      end
      s8_sum[b]       = s8_total[b][FILLED][TOKEN_W-1:0];
      s8_spent[b]     = s8_total[b][OVER_LENGTH][TOKEN_W-1:0];
      s8_saturated[b] = !s8_total[b][OVER_BURST][SUM_W-1];
      s8_sum_short[b] = s8_total[b][OVER_LENGTH][SUM_W-1];
    end
  end

  // ==========================================================================
  // Stage 8: level color, charge by the final color
  // ==========================================================================

  logic [BUCKETS-1:0] s8_short;
  logic [BUCKETS-1:0] s8_take;

  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      s8_short[b] = s8_saturated[b] ? s8_burst_short[b] : s8_sum_short[b];
    end
    if (s8_zero || !(s8_short[PEAK] || s8_short[COMMITTED])) begin
      level_color = COLOR_GREEN;
    end else if (s8_short[PEAK]) begin
      level_color = COLOR_RED;
    end else begin
      level_color = COLOR_YELLOW;
    end
  end

  assign s8_take[COMMITTED] = s8_charge && !s8_zero && final_color == COLOR_GREEN;
  assign s8_take[PEAK]      = s8_charge && !s8_zero && final_color != COLOR_RED;

  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      for (int b = 0; b < BUCKETS; b++) begin
        unique case ({
          s8_take[b], s8_saturated[b]
        })
          2'b11:   result[b] <= {s8_burst_left[b], {RATE_FRAC_W{1'b0}}};
          2'b10:   result[b] <= s8_spent[b];
          2'b01:   result[b] <= {s8_burst[b], {RATE_FRAC_W{1'b0}}};
          default: result[b] <= s8_sum[b];
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_start) begin
      history[0] <= result;
      history[1] <= history[0];
      history[2] <= history[1];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  bqt_cls_police_level_issue_phase :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> slot_start && init_done)
  else $error("bqt_cls_police_level: operation issued outside the first cycle of a slot");

  bqt_cls_police_level_sw_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_read || sw_write || profile_read || profile_write |-> !slot_start && init_done)
  else $error("bqt_cls_police_level: software access in the first cycle of a slot");

  bqt_cls_police_level_sw_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sw_read, sw_write, profile_read, profile_write}
  ))
  else $error("bqt_cls_police_level: two software accesses in one cycle");

  bqt_cls_police_level_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issue_valid |-> int'(issue_index) < ENTRIES) and
      (sw_read || sw_write |-> int'(sw_index) < ENTRIES))
  else $error("bqt_cls_police_level: policer index beyond %0d", ENTRIES);

  bqt_cls_police_level_profile :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage_valid[2] |-> int'(s2_profile_index) < PROFILES) and
      (profile_read || profile_write |-> int'(profile_index) < PROFILES))
  else $error("bqt_cls_police_level: profile index beyond %0d", PROFILES);

  bqt_cls_police_level_elapsed :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[2] |-> !s2_gap[TIME_W-1])
  else $error("bqt_cls_police_level: stamp %0d lies after time %0d", s2_stamp, s2_time);

  bqt_cls_police_level_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[8] |-> (s8_take & s8_short) == '0)
  else $error("bqt_cls_police_level: charge of a bucket below the counted length");

  bqt_cls_police_level_bypass_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_re && !sw_read |-> !(writeback && state_waddr == state_raddr))
  else $error("bqt_cls_police_level: state read of the entry being written back");

`endif

endmodule
