// ============================================================================
// bqt_cls_police_formal.sv
// Policer level update loop proof harness
// ============================================================================

module bqt_cls_police_formal
  import bqt_pkg::COLOR_W;
  import bqt_cls_pkg::*;
#(
    parameter int unsigned ENTRIES     = 2,
    parameter int unsigned PROFILES    = 2,
    parameter int unsigned LAG         = 15,
    parameter int unsigned ELAPSED_W   = 6,
    // Value ranges: rate bits, burst bits, length bits and token bits
    parameter int unsigned RATE_BITS   = 8,
    parameter int unsigned BURST_BITS  = BURST_W,
    parameter int unsigned LENGTH_BITS = LEN_W,
    parameter int unsigned TOKEN_BITS  = TOKEN_W,
    // Checks of the loop's inputs over any traffic, or of the update of one
    // operation
    parameter bit          LOOP        = 1'b1,
    parameter bit          UPDATE      = 1'b0
) (
    input logic clk,

    // Operations
    input logic                            issue_request,
    input logic [    index_w(ENTRIES)-1:0] issue_index,
    input logic [              TIME_W-1:0] issue_lag,
    input logic                            issue_charge,
    input logic [               LEN_W-1:0] issue_length,
    input logic [                     1:0] other_color,

    // Register accesses: none, policer read, policer write, profile write
    input logic [                     1:0] access,
    input logic [    index_w(ENTRIES)-1:0] sw_index,
    input logic [   index_w(PROFILES)-1:0] sw_profile,
    input logic [              TIME_W-1:0] sw_lag,
    input logic [             TOKEN_W-1:0] sw_peak,
    input logic [             TOKEN_W-1:0] sw_committed,
    input logic [   index_w(PROFILES)-1:0] profile_index,
    input logic [            ADJUST_W-1:0] profile_adjust,
    input logic [             BURST_W-1:0] profile_pbs,
    input logic [             BURST_W-1:0] profile_cbs,
    input logic [              RATE_W-1:0] profile_pir,
    input logic [              RATE_W-1:0] profile_cir,

    // Tracked policer
    input logic [    index_w(ENTRIES)-1:0] track
);

  localparam int unsigned ENTRY_W = index_w(ENTRIES);
  localparam int unsigned PROFILE_W = index_w(PROFILES);

  localparam bqt_cls_cfg_t CFG = '{
      ports:           4,
      services:        16,
      flow_sets:       16,
      profiles:        PROFILES,
      cos_maps:        4,
      buffer_beats:    64,
      records:         16,
      max_frame_bytes: 2048
  };

  // The level's state and profile types, with the field names it reads, in
  // the order of section 4.1 of the specification
  typedef struct packed {
    logic [TOKEN_W-1:0]   committed;
    logic [TOKEN_W-1:0]   peak;
    logic [TIME_W-1:0]    stamp;
    logic [PROFILE_W-1:0] profile;
  } policer_t;

  typedef struct packed {
    logic [RATE_W-1:0]   cir;
    logic [RATE_W-1:0]   pir;
    logic [BURST_W-1:0]  cbs;
    logic [BURST_W-1:0]  pbs;
    logic [ADJUST_W-1:0] adjust;
  } profile_t;

  // ==========================================================================
  // Reset, slots and time
  // ==========================================================================

  logic              first_q = 1'b1;
  logic              rst_n;
  logic              init_done;
  logic              second_q;
  logic              slot_start;
  logic [TIME_W-1:0] now_q;
  logic [ENTRY_W-1:0] track_q;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    track_q <= track;
  end

  assign rst_n      = !first_q;
  assign slot_start = init_done && !second_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_q <= 1'b0;
      now_q    <= '0;
    end else begin
      if (init_done) second_q <= !second_q;
      now_q <= now_q + 1'b1;
    end
  end

  // Policing times and write stamps lie within LAG cycles of the count, as
  // the sweep bound keeps them (section 4.6 of the specification). The loop
  // task lets them take any value.
  always_comb begin
    if (rst_n) assume (track == track_q);
    assume (int'(issue_index) < ENTRIES && int'(sw_index) < ENTRIES && int'(track) < ENTRIES);
    assume (int'(sw_profile) < PROFILES && int'(profile_index) < PROFILES);
    assume (int'(issue_lag) <= LAG && int'(sw_lag) <= LAG);
  end

  // Rates can be held to their low bits, so that the products stay within
  // the update task's time. Bursts, lengths, adjust and tokens can be held
  // too, but keep their full range in both tasks.
  always_comb begin
    assume ((profile_cir >> RATE_BITS) == '0 && (profile_pir >> RATE_BITS) == '0);
    assume ((profile_cbs >> BURST_BITS) == '0 && (profile_pbs >> BURST_BITS) == '0);
    assume ((issue_length >> LENGTH_BITS) == '0);
    assume ((sw_peak >> TOKEN_BITS) == '0 && (sw_committed >> TOKEN_BITS) == '0);
  end

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic                 issue_valid;
  logic [ TIME_W-1:0]   issue_time;
  logic [COLOR_W-1:0]   level_color;
  logic [COLOR_W-1:0]   final_color;
  logic                 sw_read;
  logic                 sw_write;
  logic                 profile_write;
  policer_t             sw_wdata;
  policer_t             sw_rdata;
  profile_t             profile_wdata;
  profile_t             profile_rdata;

  assign issue_valid   = slot_start && issue_request;
  assign issue_time    = now_q - TIME_W'(issue_lag);
  assign sw_read       = init_done && !slot_start && access == 2'd1;
  assign sw_write      = init_done && !slot_start && access == 2'd2;
  assign profile_write = init_done && !slot_start && access == 2'd3;

  assign sw_wdata = '{
          profile: sw_profile,
          stamp: now_q - TIME_W'(sw_lag),
          peak: sw_peak,
          committed: sw_committed
      };

  assign profile_wdata = '{
          adjust: profile_adjust,
          pbs: profile_pbs,
          cbs: profile_cbs,
          pir: profile_pir,
          cir: profile_cir
      };

  // The update task issues one operation after reset
  logic issued_q;

  always_ff @(posedge clk) begin
    if (!rst_n) issued_q <= 1'b0;
    else if (issue_valid) issued_q <= 1'b1;
  end

  always_comb begin
    if (!LOOP && issued_q) assume (!issue_request);
  end

  // The final color is never better than the level's own (section 4.4)
  assign final_color = (other_color > level_color) ? other_color : level_color;

  bqt_cls_police_level #(
      .CFG      (CFG),
      .ENTRIES  (ENTRIES),
      .profile_t(profile_t),
      .policer_t(policer_t)
  ) u_level (
      .profile_read(1'b0),
      .*
  );

  // ==========================================================================
  // Reference of the tracked policer
  // ==========================================================================

  bqt_cls_police_check #(
      .ENTRY_W  (ENTRY_W),
      .PROFILES (PROFILES),
      .PROFILE_W(PROFILE_W),
      .ELAPSED_W(ELAPSED_W),
      .LOOP     (LOOP),
      .UPDATE   (UPDATE),
      .CHOOSE   (1'b0)
  ) u_check (
      .result_committed(u_level.result[0]),
      .result_peak     (u_level.result[1]),
      .stage_profile   (u_level.s2_profile_index),
      .stage_elapsed   (u_level.s3_elapsed),
      .loop_committed  (u_level.s7_tokens[0]),
      .loop_peak       (u_level.s7_tokens[1]),
      .sw_profile      (sw_wdata.profile),
      .sw_stamp        (sw_wdata.stamp),
      .sw_peak         (sw_wdata.peak),
      .sw_committed    (sw_wdata.committed),
      .track_index     (track),
      .*
  );

  // ==========================================================================
  // Cover points
  // ==========================================================================

`ifdef BQT_CLS_POLICE_COVER
  // Operations on the tracked policer sourced from each of the five slots
  // before them, one killed by a write, one read from the state RAM after a
  // write-back of that policer, and each level color
  logic written_back_q;

  always_ff @(posedge clk) begin
    if (!rst_n) written_back_q <= 1'b0;
    else if (u_level.writeback && u_level.state_waddr == track) written_back_q <= 1'b1;
  end

  for (genvar age = 1; age <= 5; age++) begin : g_source
    bqt_cls_police_formal_cover_source :
    cover property (@(posedge clk) rst_n && issue_valid && issue_index == track &&
                    u_level.issue_source == age);
  end

  bqt_cls_police_formal_cover_killed :
  cover property (@(posedge clk) rst_n && sw_write && sw_index == track && u_level.track_valid[2] &&
                  u_level.track_index[2] == track && !u_level.track_killed[2]);
  bqt_cls_police_formal_cover_reread :
  cover property (@(posedge clk) rst_n && written_back_q && issue_valid && issue_index == track &&
                  u_level.issue_source == '0);
  bqt_cls_police_formal_cover_yellow :
  cover property (@(posedge clk) rst_n && u_check.done && level_color == 2'd1);
  bqt_cls_police_formal_cover_red :
  cover property (@(posedge clk) rst_n && u_check.done && level_color == 2'd2);
`endif

endmodule
