// ============================================================================
// bqt_cls_police_check.sv
// Policer level against one policer updated in order
// ============================================================================

// The proof reads a clocked assertion of one expression only, so each check
// is written once and expands to that form there and to an implication in
// the simulator.
`ifdef FORMAL
`define BQT_CLS_POLICE_CHECK(name, cond, prop) \
  name : assert property (@(posedge clk) !rst_n || !(cond) || (prop));
`else
`define BQT_CLS_POLICE_CHECK(name, cond, prop) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (cond) |-> (prop)) \
  else $error("bqt_cls_police_check: %s failed", `"name`");
`endif

module bqt_cls_police_check #(
    parameter int unsigned ENTRY_W   = 13,
    parameter int unsigned PROFILES  = 256,
    parameter int unsigned PROFILE_W = 8,
    // Elapsed-time bits that the reference multiplies by. The proof narrows
    // it and checks that no elapsed time is wider.
    parameter int unsigned ELAPSED_W = 19,
    // Checks of what enters the update loop, and of the update itself
    parameter bit          LOOP      = 1'b1,
    parameter bit          UPDATE    = 1'b1,
    // The simulator picks the tracked policer itself, the proof takes it
    parameter bit          CHOOSE    = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Operations, issued in the first cycle of a slot
    input logic               issue_valid,
    input logic [ENTRY_W-1:0] issue_index,
    input logic [       19:0] issue_time,
    input logic               issue_charge,
    input logic [       13:0] issue_length,

    // Colors and the level's result, eight and nine cycles after the issue
    input logic [ 1:0] level_color,
    input logic [ 1:0] final_color,
    input logic [46:0] result_committed,
    input logic [46:0] result_peak,

    // What the level feeds its update loop: the profile index two cycles
    // after the issue, the elapsed time a cycle later, and the tokens in the
    // loop's first cycle, seven cycles after the issue
    input logic [PROFILE_W-1:0] stage_profile,
    input logic [         18:0] stage_elapsed,
    input logic [         46:0] loop_committed,
    input logic [         46:0] loop_peak,

    // Policer and profile writes
    input logic                 sw_write,
    input logic [  ENTRY_W-1:0] sw_index,
    input logic [PROFILE_W-1:0] sw_profile,
    input logic [         19:0] sw_stamp,
    input logic [         46:0] sw_peak,
    input logic [         46:0] sw_committed,
    input logic                 profile_write,
    input logic [PROFILE_W-1:0] profile_index,
    input logic [          7:0] profile_adjust,
    input logic [         20:0] profile_pbs,
    input logic [         20:0] profile_cbs,
    input logic [         31:0] profile_pir,
    input logic [         31:0] profile_cir,

    // Tracked policer, when not chosen here
    input logic [ENTRY_W-1:0] track_index
);

  // ==========================================================================
  // Formats of the Classifier Interface Specification, section 4
  // ==========================================================================

  localparam int unsigned FRAC = 26;
  localparam int unsigned RATE_PRODUCT_W = 32 + ELAPSED_W;
  localparam int unsigned STAGES = 8;
  localparam logic [1:0] GREEN = 2'd0;
  localparam logic [1:0] YELLOW = 2'd1;
  localparam logic [1:0] RED = 2'd2;

  typedef struct packed {
    logic [7:0]  adjust;
    logic [20:0] pbs;
    logic [20:0] cbs;
    logic [31:0] pir;
    logic [31:0] cir;
  } profile_t;

  typedef struct packed {
    logic [PROFILE_W-1:0] profile;
    logic [19:0]          stamp;
    logic [46:0]          peak;
    logic [46:0]          committed;
  } state_t;

  // An operation from its issue to its result
  typedef struct packed {
    logic                 tracked;
    logic [19:0]          time_stamp;
    logic                 charge;
    logic [13:0]          length;
    logic [PROFILE_W-1:0] profile_index;
    profile_t             profile;
    logic [PROFILE_W-1:0] unit_profile;
    logic [18:0]          unit_elapsed;
  } op_t;

  // ==========================================================================
  // Tracked policer
  // ==========================================================================

  logic               track_valid;
  logic [ENTRY_W-1:0] track;

  if (CHOOSE) begin : g_choose

    // A policer is tracked from a write of it, which sets its whole state.
    // The first write after reset picks it, and a later write of another
    // policer takes over at random once no write of the tracked one is on
    // its way.
    logic               chosen_q;
    logic [ENTRY_W-1:0] chosen_index_q;
    logic [        3:0] quiet_q;
    logic               coin_q;
    logic               take;
    int unsigned        operations_q;

    assign take        = sw_write && (!chosen_q || coin_q && quiet_q == '0 && sw_index != chosen_index_q);
    assign track_valid = chosen_q || take;
    assign track       = take ? sw_index : chosen_index_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chosen_q     <= 1'b0;
        quiet_q      <= '0;
        operations_q <= 0;
      end else begin
        if (take) begin
          chosen_q       <= 1'b1;
          chosen_index_q <= sw_index;
        end
        if (sw_write && track_valid && sw_index == track) quiet_q <= 4'd9;
        else if (quiet_q != '0) quiet_q <= quiet_q - 1'b1;
        if (issue_valid && track_valid && issue_index == track) operations_q <= operations_q + 1;
      end
    end

`ifndef FORMAL
    always_ff @(posedge clk) coin_q <= $urandom_range(3) == 0;

    final begin
      $display("%m: %0d operations checked on tracked policers", operations_q);
    end
`else
    assign coin_q = 1'b0;
`endif

  end else begin : g_given
    assign track_valid = 1'b1;
    assign track       = track_index;
  end

  // ==========================================================================
  // Profiles and policer writes
  // ==========================================================================

  profile_t                 profiles_q      [PROFILES];
  logic     [PROFILE_W-1:0] profile_now_q;
  logic                     op_valid_q      [STAGES+1];
  op_t                      op_q            [STAGES+1];
  logic                     write_valid_q   [STAGES+1];
  state_t                   write_state_q   [STAGES+1];
  state_t                   state_q;
  logic     [         46:0] loop_committed_q;
  logic     [         46:0] loop_peak_q;

  // An operation issued before a policer write reads the old state, and one
  // issued after it the written one. Operations finish in issue order eight
  // cycles after their issue, so the write takes effect here eight cycles
  // late, between the two.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < PROFILES; i++) profiles_q[i] <= '0;
      profile_now_q <= '0;
      for (int i = 1; i <= STAGES; i++) write_valid_q[i] <= 1'b0;
    end else begin
      if (profile_write && int'(profile_index) < PROFILES) begin
        profiles_q[profile_index] <= '{
            adjust: profile_adjust,
            pbs: profile_pbs,
            cbs: profile_cbs,
            pir: profile_pir,
            cir: profile_cir
        };
      end
      if (sw_write && track_valid && sw_index == track) begin
        profile_now_q <= sw_profile;
      end
      write_valid_q[1] <= sw_write && track_valid && sw_index == track;
      for (int i = 2; i <= STAGES; i++) write_valid_q[i] <= write_valid_q[i-1];
    end
  end

  always_ff @(posedge clk) begin
    write_state_q[1] <= '{
        profile: sw_profile,
        stamp: sw_stamp,
        peak: sw_peak,
        committed: sw_committed
    };
    for (int i = 2; i <= STAGES; i++) write_state_q[i] <= write_state_q[i-1];
  end

  // ==========================================================================
  // Operations in flight
  // ==========================================================================

  // A profile commit reaches operations issued up to one cycle before it, so
  // the profile is taken as the operation enters its third cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 1; i <= STAGES; i++) op_valid_q[i] <= 1'b0;
    end else begin
      op_valid_q[1] <= issue_valid;
      for (int i = 2; i <= STAGES; i++) op_valid_q[i] <= op_valid_q[i-1];
    end
  end

  always_ff @(posedge clk) begin
    op_q[1].tracked       <= track_valid && issue_index == track;
    op_q[1].time_stamp    <= issue_time;
    op_q[1].charge        <= issue_charge;
    op_q[1].length        <= issue_length;
    op_q[1].profile_index <= profile_now_q;
    op_q[1].profile       <= '0;
    op_q[1].unit_profile  <= '0;
    op_q[1].unit_elapsed  <= '0;
    for (int i = 2; i <= STAGES; i++) op_q[i] <= op_q[i-1];
    op_q[3].profile <= (int'(op_q[2].profile_index) < PROFILES) ? profiles_q[op_q[2].profile_index] : '0;
    op_q[3].unit_profile <= stage_profile;
    op_q[4].unit_elapsed <= stage_elapsed;
    loop_committed_q <= loop_committed;
    loop_peak_q      <= loop_peak;
  end

  // ==========================================================================
  // Reference update
  // ==========================================================================

  op_t         op;
  logic        done;
  logic [19:0] gap;
  logic [18:0] elapsed;
  logic        elapsed_fits;
  logic [RATE_PRODUCT_W-1:0] product_committed;
  logic [RATE_PRODUCT_W-1:0] product_peak;
  logic [63:0] fill_committed;
  logic [63:0] fill_peak;
  logic [63:0] level_committed;
  logic [63:0] level_peak;
  logic [63:0] counted;
  logic [63:0] spend;
  logic [15:0] counted_sum;
  logic [ 1:0] color;
  logic [46:0] next_committed;
  logic [46:0] next_peak;

  assign op   = op_q[STAGES];
  assign done = op_valid_q[STAGES] && op.tracked;

  always_comb begin
    // Elapsed time, with the negative half taken as zero (section 4.2)
    gap          = op.time_stamp - state_q.stamp;
    elapsed      = gap[19] ? '0 : gap[18:0];
    elapsed_fits = int'(elapsed) < (1 << ELAPSED_W);

    product_committed = op.profile.cir * elapsed[ELAPSED_W-1:0];
    product_peak      = op.profile.pir * elapsed[ELAPSED_W-1:0];
    fill_committed    = 64'(state_q.committed) + 64'(product_committed);
    fill_peak         = 64'(state_q.peak) + 64'(product_peak);
    level_committed = (fill_committed < (64'(op.profile.cbs) << FRAC)) ? fill_committed :
        (64'(op.profile.cbs) << FRAC);
    level_peak = (fill_peak < (64'(op.profile.pbs) << FRAC)) ? fill_peak : (64'(op.profile.pbs) << FRAC);

    // Counted length (section 4.3), nothing for a sweep
    counted_sum = 16'(op.length) + {{8{op.profile.adjust[7]}}, op.profile.adjust};
    if (!op.charge || counted_sum[15]) counted = '0;
    else if (counted_sum > 16'd16383) counted = 64'd16383;
    else counted = 64'(counted_sum);
    spend = counted << FRAC;

    if (op.profile_index == '0) color = GREEN;
    else if (level_peak < spend) color = RED;
    else if (level_committed < spend) color = YELLOW;
    else color = GREEN;

    // Charges by the final color (section 4.4). Profile 0 neither fills nor
    // charges.
    if (op.profile_index == '0) begin
      next_committed = state_q.committed;
      next_peak      = state_q.peak;
    end else begin
      next_committed = 47'((final_color == GREEN) ? level_committed - spend : level_committed);
      next_peak      = 47'((final_color != RED) ? level_peak - spend : level_peak);
    end
  end

  logic        check_q;
  logic [46:0] expect_committed_q;
  logic [46:0] expect_peak_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= done;
    end
  end

  always_ff @(posedge clk) begin
    expect_committed_q <= next_committed;
    expect_peak_q      <= next_peak;
  end

  // Every operation stamps its policer with its time. The levels are taken
  // from the unit's result a cycle later, once the check below has found
  // them equal to the expected ones, so that the proof compares one update
  // at a time instead of a chain of them. A policer write lands last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (write_valid_q[STAGES]) begin
      state_q <= write_state_q[STAGES];
    end else begin
      if (done) state_q.stamp <= op.time_stamp;
      if (check_q) begin
        state_q.committed <= result_committed;
        state_q.peak      <= result_peak;
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `BQT_CLS_POLICE_CHECK(bqt_cls_police_check_elapsed, init_done && done, elapsed_fits)

  // Each operation on the tracked policer starts from the levels that the
  // one before it left, or that a write set, whichever came last in issue
  // order, with its profile and the time since that one's stamp
  if (LOOP) begin : g_loop
    `BQT_CLS_POLICE_CHECK(bqt_cls_police_check_source, init_done && done,
                          loop_committed_q == state_q.committed && loop_peak_q == state_q.peak &&
                          op.unit_profile == op.profile_index && op.unit_elapsed == elapsed)
  end

  // The color and levels of each operation are those of sections 4.2 to 4.4
  // of the specification from the levels it started from
  if (UPDATE) begin : g_update
    `BQT_CLS_POLICE_CHECK(bqt_cls_police_check_color, init_done && done, level_color == color)
    `BQT_CLS_POLICE_CHECK(bqt_cls_police_check_levels, init_done && check_q,
                          result_committed == expect_committed_q && result_peak == expect_peak_q)
  end

endmodule

`undef BQT_CLS_POLICE_CHECK
