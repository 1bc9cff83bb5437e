// ============================================================================
// bqt_adm_wred.sv
// Queue averages, WRED test and threshold operand
// ============================================================================

module bqt_adm_wred
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG         = BQT_CFG_FULL,
    localparam int unsigned PROFILES    = CFG.wred_profiles,
    localparam int unsigned WRED_COLORS = 3,
    localparam int unsigned AVG_W       = COUNT_W + 8,
    localparam int unsigned CMP_W       = COUNT_W + 8
) (
    input logic clk,
    input logic rst_n,

    // Operands of the frame in stage 1
    input logic [        3:0][COUNT_W-1:0] count,
    input logic [  AVG_W-1:0]              average_base,
    input logic                            average_near,
    input logic                            average_far,
    input logic [        3:0]              alpha,
    input logic [        3:0]              profile,
    input logic                            wred_enable,
    input logic [COLOR_W-1:0]              color,
    input logic [       31:0]              lfsr,

    // Outcome of the frame now in stage 7
    input logic ahead_charged,

    // Profiles
    input logic [PROFILES-1:0][WRED_COLORS-1:0][COUNT_W-1:0] wred_min,
    input logic [PROFILES-1:0][WRED_COLORS-1:0][COUNT_W-1:0] wred_max,
    input logic [PROFILES-1:0][WRED_COLORS-1:0][       31:0] wred_slope,
    input logic [PROFILES-1:0][            3:0]              wred_weight,

    // Results for the frame in stage 6
    output logic [AVG_W-1:0] newavg,
    output logic             wred_drop,
    output logic [CMP_W-1:0] threshold_operand
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned FRACTION = 8;
  localparam int unsigned SUM_W = AVG_W + 2;
  localparam int unsigned SLOPE_W = 32;
  localparam int unsigned HALF_W = SLOPE_W / 2;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QUARTER_W = SLOPE_W / QUARTERS;
  localparam int unsigned PART_W = COUNT_W + QUARTER_W;

  logic [        1:0][AVG_W-1:0] s4_newavg;
  logic [  AVG_W-1:0]            s6_newavg;

  // ==========================================================================
  // Stage 1: profile values
  // ==========================================================================

  logic [        1:0]            color_index;
  logic [COUNT_W-1:0]            s1_min;
  logic [COUNT_W-1:0]            s1_max;
  logic [       31:0]            s1_slope;
  logic [        3:0]            s1_weight;

  assign color_index = (color == COLOR_RSVD) ? COLOR_RED : color;

  always_comb begin
    s1_min    = '1;
    s1_max    = '1;
    s1_slope  = '0;
    s1_weight = '0;
    for (int p = 0; p < PROFILES; p++) begin
      if (profile == 4'(p)) begin
        s1_weight = wred_weight[p];
        for (int c = 0; c < WRED_COLORS; c++) begin
          if (color_index == 2'(c)) begin
            s1_min   = wred_min[p][c];
            s1_max   = wred_max[p][c];
            s1_slope = wred_slope[p][c];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stage 2: average and count terms
  // ==========================================================================

  logic [       31:0]              s2_lfsr;
  logic [        3:0]              s2_alpha;
  logic                            s2_wred;
  logic                            s2_avg_near;
  logic                            s2_avg_far;
  logic [        3:0][COUNT_W-1:0] s2_count;
  logic [  AVG_W-1:0]              s2_average_base;
  logic [COUNT_W-1:0]              s2_min;
  logic [COUNT_W-1:0]              s2_max;
  logic [       31:0]              s2_slope;
  logic [        3:0]              s2_weight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_lfsr         <= '0;
      s2_alpha        <= '0;
      s2_wred         <= 1'b0;
      s2_avg_near     <= 1'b0;
      s2_avg_far      <= 1'b0;
      s2_count        <= '0;
      s2_average_base <= '0;
      s2_min          <= '0;
      s2_max          <= '0;
      s2_slope        <= '0;
      s2_weight       <= '0;
    end else begin
      s2_lfsr         <= lfsr;
      s2_alpha        <= alpha;
      s2_wred         <= wred_enable;
      s2_avg_near     <= average_near;
      s2_avg_far      <= average_far;
      s2_count        <= count;
      s2_average_base <= average_base;
      s2_min          <= s1_min;
      s2_max          <= s1_max;
      s2_slope        <= s1_slope;
      s2_weight       <= s1_weight;
    end
  end

  // The update avg + ((count << 8) - avg) >>> w is split as
  // (avg - (avg >> w) - 1) + term(count) + carry, so that the count-dependent
  // part is one add in the next stage.
  logic [        1:0][AVG_W-1:0] s2_average;
  logic [        1:0][AVG_W-1:0] s2_low;
  logic [        1:0][SUM_W-1:0] s2_base_less;
  logic [        1:0][SUM_W-1:0] s2_excess_less;
  logic [        3:0][AVG_W-1:0] s2_term;
  logic [        3:0]            s2_carry;
  logic [  AVG_W-1:0]            s2_low_mask;
  logic [  SUM_W-1:0]            s2_min_scaled;
  logic [COUNT_W-1:0]            s2_count_mask;

  assign s2_low_mask   = (AVG_W'(1) << s2_weight) - 1'b1;
  assign s2_count_mask = (s2_weight > 4'd8) ? (COUNT_W'(1) << (s2_weight - 4'd8)) - 1'b1 : '0;
  assign s2_min_scaled = SUM_W'(s2_min) << FRACTION;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      if (s2_avg_near) s2_average[i] = s4_newavg[i];
      else if (s2_avg_far) s2_average[i] = s6_newavg;
      else s2_average[i] = s2_average_base;
      s2_low[i] = s2_average[i] & s2_low_mask;
      s2_base_less[i] = SUM_W'(s2_average[i]) + ~SUM_W'(s2_average[i] >> s2_weight);
      s2_excess_less[i] = SUM_W'(s2_average[i]) + ~SUM_W'(s2_average[i] >> s2_weight)
          + ~s2_min_scaled + 1'b1;
    end
    for (int k = 0; k < 4; k++) begin
      if (s2_weight <= 4'd8) begin
        s2_term[k]  = AVG_W'(s2_count[k]) << (4'd8 - s2_weight);
        s2_carry[k] = (s2_low[k/2] == '0);
      end else begin
        s2_term[k]  = AVG_W'(s2_count[k] >> (s2_weight - 4'd8));
        s2_carry[k] = (AVG_W'(s2_count[k] & s2_count_mask) << FRACTION) >= s2_low[k/2];
      end
    end
  end

  // ==========================================================================
  // Stage 3: new average candidates
  // ==========================================================================

  logic [       31:0]              s3_lfsr;
  logic [        3:0]              s3_alpha;
  logic                            s3_wred;
  logic [        3:0][COUNT_W-1:0] s3_count;
  logic [        1:0][  SUM_W-1:0] s3_base_less;
  logic [        1:0][  SUM_W-1:0] s3_excess_less;
  logic [        3:0][  AVG_W-1:0] s3_term;
  logic [        3:0]              s3_carry;
  logic [COUNT_W-1:0]              s3_max;
  logic [       31:0]              s3_slope;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_lfsr        <= '0;
      s3_alpha       <= '0;
      s3_wred        <= 1'b0;
      s3_count       <= '0;
      s3_base_less   <= '0;
      s3_excess_less <= '0;
      s3_term        <= '0;
      s3_carry       <= '0;
      s3_max         <= '0;
      s3_slope       <= '0;
    end else begin
      s3_lfsr <= s2_lfsr;
      s3_alpha <= s2_alpha;
      s3_wred <= s2_wred;
      s3_count <= s2_count;
      s3_base_less <= s2_base_less;
      s3_excess_less <= s2_excess_less;
      s3_term <= s2_term;
      s3_carry <= s2_carry;
      s3_max <= s2_max;
      s3_slope <= s2_slope;
    end
  end


  // The frame in stage 7 is two slots ahead of this one
  logic [1:0][  SUM_W-1:0] s3_newavg;
  logic [1:0][  SUM_W-1:0] s3_excess;
  logic [1:0][COUNT_W-1:0] s3_count_pick;

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      s3_newavg[j] = s3_base_less[ahead_charged] + SUM_W'(s3_term[{ahead_charged, j[0]}])
          + SUM_W'(s3_carry[{ahead_charged, j[0]}]);
      s3_excess[j] = s3_excess_less[ahead_charged] + SUM_W'(s3_term[{ahead_charged, j[0]}])
          + SUM_W'(s3_carry[{ahead_charged, j[0]}]);
      s3_count_pick[j] = s3_count[{ahead_charged, j[0]}];
    end
  end

  // ==========================================================================
  // Stage 4: WRED products and threshold operand
  // ==========================================================================

  logic [       31:0]              s4_lfsr;
  logic [        3:0]              s4_alpha;
  logic                            s4_wred;
  logic [        1:0][  SUM_W-1:0] s4_excess;
  logic [        1:0][COUNT_W-1:0] s4_count;
  logic [COUNT_W-1:0]              s4_max;
  logic [       31:0]              s4_slope;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_lfsr   <= '0;
      s4_alpha  <= '0;
      s4_wred   <= 1'b0;
      s4_newavg <= '0;
      s4_excess <= '0;
      s4_count  <= '0;
      s4_max    <= '0;
      s4_slope  <= '0;
    end else begin
      s4_lfsr  <= s3_lfsr;
      s4_alpha <= s3_alpha;
      s4_wred  <= s3_wred;
      for (int j = 0; j < 2; j++) s4_newavg[j] <= s3_newavg[j][AVG_W-1:0];
      s4_excess <= s3_excess;
      s4_count <= s3_count_pick;
      s4_max <= s3_max;
      s4_slope <= s3_slope;
    end
  end

  logic [1:0][ COUNT_W-1:0]             s4_above_min;
  logic [1:0][QUARTERS-1:0][PART_W-1:0] s4_product;
  logic [1:0]                           s4_ge_min;
  logic [1:0]                           s4_ge_max;
  logic [1:0][   CMP_W-1:0]             s4_threshold_operand;

  // With alpha code a the count is compared with free << (a - 8) or
  // free >> (8 - a). The count side is scaled instead, so the compare with
  // the live free count stays a single compare.
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      s4_above_min[j] = s4_excess[j][AVG_W-1:FRACTION];
      for (int k = 0; k < QUARTERS; k++) begin
        s4_product[j][k] = PART_W'(s4_above_min[j]) * PART_W'(s4_slope[QUARTER_W*k+:QUARTER_W]);
      end
      s4_ge_min[j] = !s4_excess[j][SUM_W-1];
      s4_ge_max[j] = s4_newavg[j][AVG_W-1:FRACTION] >= s4_max;
      if (s4_alpha >= 4'd8) begin
        s4_threshold_operand[j] = CMP_W'(s4_count[j] >> (s4_alpha - 4'd8));
      end else begin
        s4_threshold_operand[j] = (CMP_W'(s4_count[j]) << (4'd8 - s4_alpha))
            | ((CMP_W'(1) << (4'd8 - s4_alpha)) - 1'b1);
      end
    end
  end

  // ==========================================================================
  // Stage 5: product sum for the frame one slot ahead
  // ==========================================================================

  logic [31:0]                           s5_lfsr;
  logic                                  s5_wred;
  logic [ 1:0][   AVG_W-1:0]             s5_newavg;
  logic [ 1:0][QUARTERS-1:0][PART_W-1:0] s5_product;
  logic [ 1:0]                           s5_ge_min;
  logic [ 1:0]                           s5_ge_max;
  logic [ 1:0][   CMP_W-1:0]             s5_threshold_operand;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_lfsr              <= '0;
      s5_wred              <= 1'b0;
      s5_newavg            <= '0;
      s5_product           <= '0;
      s5_ge_min            <= '0;
      s5_ge_max            <= '0;
      s5_threshold_operand <= '0;
    end else begin
      s5_lfsr <= s4_lfsr;
      s5_wred <= s4_wred;
      s5_newavg <= s4_newavg;
      s5_product <= s4_product;
      s5_ge_min <= s4_ge_min;
      s5_ge_max <= s4_ge_max;
      s5_threshold_operand <= s4_threshold_operand;
    end
  end

  // The product is q0 + q1 << 8 + q2 << 16 + q3 << 24 over the slope's
  // bytes. Its low half and the single carry out of it come from one short
  // add, which enters the upper half's sum as a carry. Both candidates are
  // summed, so the outcome of the frame ahead only selects the result.
  logic [1:0][HALF_W:0] s5_low_sum;
  logic [1:0][    31:0] s5_upper;
  logic [1:0]           s5_low_greater;

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      s5_low_sum[j] = (HALF_W + 1)'(s5_product[j][0][HALF_W-1:0])
          + (HALF_W + 1)'({s5_product[j][1][QUARTER_W-1:0], QUARTER_W'(0)});
      s5_upper[j] = 32'(s5_product[j][2]) + (32'(s5_product[j][3]) << QUARTER_W)
          + 32'(s5_product[j][1] >> QUARTER_W) + 32'(s5_product[j][0] >> HALF_W)
          + 32'(s5_low_sum[j][HALF_W]);
      s5_low_greater[j] = s5_low_sum[j][HALF_W-1:0] > s5_lfsr[HALF_W-1:0];
    end
  end

  // ==========================================================================
  // Stage 6: WRED outcome
  // ==========================================================================

  logic [HALF_W-1:0] s6_lfsr_high;
  logic              s6_wred;
  logic [      31:0] s6_upper;
  logic              s6_low_greater;
  logic              s6_ge_min;
  logic              s6_ge_max;
  logic [ CMP_W-1:0] s6_threshold_operand;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_lfsr_high         <= '0;
      s6_wred              <= 1'b0;
      s6_newavg            <= '0;
      s6_upper             <= '0;
      s6_low_greater       <= 1'b0;
      s6_ge_min            <= 1'b0;
      s6_ge_max            <= 1'b0;
      s6_threshold_operand <= '0;
    end else begin
      s6_lfsr_high <= s5_lfsr[SLOPE_W-1:HALF_W];
      s6_wred <= s5_wred;
      s6_newavg <= s5_newavg[ahead_charged];
      s6_upper <= s5_upper[ahead_charged];
      s6_low_greater <= s5_low_greater[ahead_charged];
      s6_ge_min <= s5_ge_min[ahead_charged];
      s6_ge_max <= s5_ge_max[ahead_charged];
      s6_threshold_operand <= s5_threshold_operand[ahead_charged];
    end
  end

  logic product_greater;

  assign product_greater = (s6_upper[31:HALF_W] != '0) || (s6_upper[HALF_W-1:0] > s6_lfsr_high)
      || ((s6_upper[HALF_W-1:0] == s6_lfsr_high) && s6_low_greater);
  assign wred_drop = s6_wred && s6_ge_min && (s6_ge_max || product_greater);
  assign newavg = s6_newavg;
  assign threshold_operand = s6_threshold_operand;

endmodule
