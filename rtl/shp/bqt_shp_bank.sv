// ============================================================================
// bqt_shp_bank.sv
// One RAM bank of site or service buckets
// ============================================================================

module bqt_shp_bank
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG       = BQT_CFG_FULL,
    parameter  int unsigned NODES     = CFG.services,
    parameter  int unsigned BANKS     = 4,
    parameter  int unsigned BANK      = 0,
    parameter  int unsigned SLOTS     = 32,
    parameter  int unsigned SHIFT     = 6,
    parameter  int unsigned LANES     = 8,
    localparam int unsigned LANE_W    = 3,
    localparam int unsigned LANE_BITS = $clog2(LANES),
    localparam int unsigned WORDS     = (NODES + LANES - 1) / LANES,
    localparam int unsigned DEPTH     = (WORDS + BANKS - 1) / BANKS,
    localparam int unsigned SLOT_W    = $clog2(SLOTS),
    localparam int unsigned INT_W     = 22,
    localparam int unsigned AMOUNT_W  = LEN_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Post-reset fill
    input logic              init_active,
    input logic [SLOT_W-1:0] init_index,

    // Sweep
    input logic              tick,
    input logic [SLOT_W-1:0] sweep_index,

    // Charge, amount one cycle later
    input logic                charge_hit,
    input logic [  SLOT_W-1:0] charge_index,
    input logic [  LANE_W-1:0] charge_lane,
    input logic                charge_cir,
    input logic [AMOUNT_W-1:0] charge_amount,

    // Rate and burst access
    input  logic                  cfg_valid,
    input  logic                  cfg_write,
    input  logic [    SLOT_W-1:0] cfg_index,
    input  logic [    LANE_W-1:0] cfg_lane,
    input  logic [           1:0] cfg_field,
    input  logic [CSR_DATA_W-1:0] cfg_wdata,
    output logic                  cfg_ack,
    output logic [CSR_DATA_W-1:0] cfg_rdata,

    // Level snapshot
    input  logic [SLOT_W-1:0]            level_index,
    input  logic [LANE_W-1:0]            level_lane,
    output logic                         level_hit,
    output logic [       1:0][INT_W-1:0] level,

    // Conformance
    output logic [DEPTH*LANES-1:0] cir_ok,
    output logic [DEPTH*LANES-1:0] pir_ok
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  localparam int unsigned FRAC_W = 26;
  localparam int unsigned RATE_W = 32;
  localparam int unsigned BURST_W = 20;
  localparam int unsigned INC_HI_W = RATE_W + SHIFT - FRAC_W;
  // One bit above the level holds every sum of a refresh before its limits
  localparam int unsigned LEVEL_W = INT_W + 1;
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned NODE_IDX_W = $clog2(DEPTH * LANES);
  localparam int unsigned CIR = 0;
  localparam int unsigned PIR = 1;

  localparam logic [INT_W-1:0] INT_MIN = {1'b1, {(INT_W - 1) {1'b0}}};
  localparam logic [RATE_W-1:0] PIR_RATE_RESET = '1;
  localparam logic [BURST_W-1:0] PIR_BURST_RESET = BURST_W'(16383);

  typedef struct packed {
    logic [RATE_W-1:0]  rate;
    logic [BURST_W-1:0] burst;
  } shape_t;

  typedef logic [LANES-1:0][1:0][INT_W-1:0] int_word_t;
  typedef logic [LANES-1:0][1:0][FRAC_W-1:0] frac_word_t;
  typedef shape_t [LANES-1:0][1:0] shape_word_t;

  localparam int unsigned INT_WORD_W = $bits(int_word_t);
  localparam int unsigned FRAC_WORD_W = $bits(frac_word_t);
  localparam int unsigned SHAPE_WORD_W = $bits(shape_word_t);

  function automatic logic word_exists(logic [SLOT_W-1:0] index);
    return (int'(index) * BANKS + BANK) < WORDS;
  endfunction

  // Subtract whole bytes, holding at the most negative level. Only the low
  // AMOUNT_W bits pass through the adder, and the borrow picks the high bits
  // or the high bits less one, which keeps the carry chain short.
  function automatic logic [INT_W-1:0] charge_bucket(logic [INT_W-1:0] value,
                                                     logic [AMOUNT_W-1:0] amount);
    logic [AMOUNT_W:0] low;
    logic [INT_W-AMOUNT_W-1:0] high;
    low  = {1'b0, value[AMOUNT_W-1:0]} - {1'b0, amount};
    high = value[INT_W-1:AMOUNT_W];
    if (!low[AMOUNT_W]) return {high, low[AMOUNT_W-1:0]};
    if (high == INT_MIN[INT_W-1:AMOUNT_W]) return INT_MIN;
    return {high - 1'b1, low[AMOUNT_W-1:0]};
  endfunction

  // ==========================================================================
  // Read arbitration
  // ==========================================================================

  // A charge takes the read port at once, because its conformance bit is
  // due two cycles later. The sweep then reads in the next cycle, which no
  // charge can claim.
  logic              sweep_valid;
  logic              deferred_q;
  logic [SLOT_W-1:0] deferred_index_q;
  logic              read_refresh;
  logic [SLOT_W-1:0] refresh_index;
  logic [SLOT_W-1:0] read_index;

  assign sweep_valid   = tick && word_exists(sweep_index);
  assign read_refresh  = !charge_hit && (deferred_q || sweep_valid);
  assign refresh_index = deferred_q ? deferred_index_q : sweep_index;
  assign read_index    = charge_hit ? charge_index : refresh_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deferred_q <= 1'b0;
    end else begin
      deferred_q <= charge_hit && sweep_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (charge_hit && sweep_valid) begin
      deferred_index_q <= sweep_index;
    end
  end

  // Register access only in cycles without a sweep read
  assign cfg_ack = cfg_valid && !read_refresh && !init_active;

  // ==========================================================================
  // Memories
  // ==========================================================================

  logic                     init_write;
  int_word_t                int_rdata;
  frac_word_t               frac_rdata;
  shape_word_t              shape_rdata;
  int_word_t                int_reset;
  shape_word_t              shape_reset;
  shape_word_t              shape_wdata;
  shape_word_t              shape_wmask;

  logic                     q2_valid;
  logic        [SLOT_W-1:0] q2_index;
  int_word_t                q2_word;
  logic                     frac_write_q;
  logic        [SLOT_W-1:0] frac_index_q;
  frac_word_t               frac_word_q;

  assign init_write = init_active && (int'(init_index) < DEPTH);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int_reset[lane][CIR]         = '0;
      int_reset[lane][PIR]         = INT_W'(PIR_BURST_RESET);
      shape_reset[lane][CIR]       = '0;
      shape_reset[lane][PIR].rate  = PIR_RATE_RESET;
      shape_reset[lane][PIR].burst = PIR_BURST_RESET;
    end
  end

  // Register writes replicate the data and mask one field
  always_comb begin
    shape_wmask = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bucket = 0; bucket < 2; bucket++) begin
        shape_wdata[lane][bucket].rate  = cfg_wdata;
        shape_wdata[lane][bucket].burst = cfg_wdata[BURST_W-1:0];
      end
    end
    if (cfg_field[0]) begin
      shape_wmask[cfg_lane[LANE_BITS-1:0]][cfg_field[1]].burst = '1;
    end else begin
      shape_wmask[cfg_lane[LANE_BITS-1:0]][cfg_field[1]].rate = '1;
    end
  end

  bqt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(INT_WORD_W)
  ) u_int_ram (
      .clk  (clk),
      .re   (charge_hit || read_refresh),
      .raddr(read_index[ADDR_W-1:0]),
      .rdata(int_rdata),
      .we   (init_write || q2_valid),
      .waddr(init_active ? init_index[ADDR_W-1:0] : q2_index[ADDR_W-1:0]),
      .wdata(init_active ? int_reset : q2_word),
      .wmask('1)
  );

  bqt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(FRAC_WORD_W)
  ) u_frac_ram (
      .clk  (clk),
      .re   (read_refresh),
      .raddr(refresh_index[ADDR_W-1:0]),
      .rdata(frac_rdata),
      .we   (init_write || frac_write_q),
      .waddr(init_active ? init_index[ADDR_W-1:0] : frac_index_q[ADDR_W-1:0]),
      .wdata(init_active ? '0 : frac_word_q),
      .wmask('1)
  );

  bqt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(SHAPE_WORD_W)
  ) u_shape_ram (
      .clk  (clk),
      .re   (read_refresh || (cfg_ack && !cfg_write)),
      .raddr(read_refresh ? refresh_index[ADDR_W-1:0] : cfg_index[ADDR_W-1:0]),
      .rdata(shape_rdata),
      .we   (init_write || (cfg_ack && cfg_write)),
      .waddr(init_active ? init_index[ADDR_W-1:0] : cfg_index[ADDR_W-1:0]),
      .wdata(init_active ? shape_reset : shape_wdata),
      .wmask(init_active ? '1 : shape_wmask)
  );

  // ==========================================================================
  // Register read data
  // ==========================================================================

  logic   [LANE_W-1:0] cfg_lane_q;
  logic   [       1:0] cfg_field_q;
  shape_t              cfg_shape;

  always_ff @(posedge clk) begin
    if (cfg_ack) begin
      cfg_lane_q  <= cfg_lane;
      cfg_field_q <= cfg_field;
    end
  end

  assign cfg_shape = shape_rdata[cfg_lane_q[LANE_BITS-1:0]][cfg_field_q[1]];
  assign cfg_rdata = cfg_field_q[0] ? CSR_DATA_W'(cfg_shape.burst) : cfg_shape.rate;

  // ==========================================================================
  // Stage 1: forward, charge, fractional add
  // ==========================================================================

  logic                                   s1_charge;
  logic                                   s1_refresh;
  logic      [     SLOT_W-1:0]            s1_index;
  logic      [     LANE_W-1:0]            s1_lane;
  logic      [      LANES-1:0]            s1_lane_hit;
  logic                                   s1_cir;

  logic                                   q1_valid;
  logic      [     SLOT_W-1:0]            q1_index;
  int_word_t                              q1_word;
  int_word_t                              q3_word;

  logic                                   s2_valid;
  logic      [     SLOT_W-1:0]            s2_index;

  logic                                   forward1_q;
  logic                                   forward2_q;
  logic                                   forward3_q;
  int_word_t                              current;
  int_word_t                              charged_all;
  logic      [            1:0][INT_W-1:0] lane_charged;
  int_word_t                              charged_word;
  logic                                   s1_merge;
  logic      [LANES*DEPTH-1:0]            cir_ok_q;
  logic      [LANES*DEPTH-1:0]            pir_ok_q;
  logic      [ NODE_IDX_W-1:0]            charge_node;

  // A charge read one cycle after a refresh of its word is taken into that
  // refresh in stage 2, and the refresh result replaces the charge's own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_charge  <= 1'b0;
      s1_refresh <= 1'b0;
      s1_merge   <= 1'b0;
    end else begin
      s1_charge  <= charge_hit;
      s1_refresh <= read_refresh;
      s1_merge   <= charge_hit && s1_refresh && s1_index == charge_index;
    end
  end

  always_ff @(posedge clk) begin
    s1_index <= read_index;
    s1_lane  <= charge_lane;
    s1_cir   <= charge_cir;
    for (int lane = 0; lane < LANES; lane++) begin
      s1_lane_hit[lane] <= int'(charge_lane) == lane;
    end
  end

  // Results not yet readable from the RAM are matched against the read
  // address one cycle early, so that the forward select leaves a flop. Each
  // compare names the queue entry as it will stand in stage 1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward1_q <= 1'b0;
      forward2_q <= 1'b0;
      forward3_q <= 1'b0;
    end else begin
      forward1_q <= s1_charge && !s1_merge && s1_index == read_index;
      forward2_q <= s2_valid ? s2_index == read_index : q1_valid && q1_index == read_index;
      forward3_q <= q2_valid && q2_index == read_index;
    end
  end

  // Newest result first
  always_comb begin
    current = int_rdata;
    if (forward3_q) current = q3_word;
    if (forward2_q) current = q2_word;
    if (forward1_q) current = q1_word;
  end

  // Every lane is charged with its own adders, and the lane of the charge is
  // picked after them
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      charged_all[lane][CIR] = charge_bucket(current[lane][CIR], charge_amount);
      charged_all[lane][PIR] = charge_bucket(current[lane][PIR], charge_amount);
      charged_word[lane][CIR] = s1_lane_hit[lane] && s1_cir ? charged_all[lane][CIR] :
                                                              current[lane][CIR];
      charged_word[lane][PIR] = s1_lane_hit[lane] ? charged_all[lane][PIR] : current[lane][PIR];
    end
  end

  assign lane_charged = charged_word[s1_lane[LANE_BITS-1:0]];
  assign charge_node  = NODE_IDX_W'({s1_index, s1_lane[LANE_BITS-1:0]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid <= 1'b0;
    end else begin
      q1_valid <= s1_charge && !s1_merge;
    end
  end

  always_ff @(posedge clk) begin
    q1_index <= s1_index;
    q1_word  <= charged_word;
  end

  // Fractional add
  logic [LANES-1:0][1:0][INC_HI_W-1:0] inc_hi;
  logic [LANES-1:0][1:0]               carry;
  logic [LANES-1:0][1:0][  FRAC_W-1:0] frac_sum;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bucket = 0; bucket < 2; bucket++) begin
        logic [RATE_W+SHIFT-1:0] increment;
        increment = {shape_rdata[lane][bucket].rate, SHIFT'(0)};
        inc_hi[lane][bucket] = increment[FRAC_W+:INC_HI_W];
        {carry[lane][bucket], frac_sum[lane][bucket]} =
            {1'b0, frac_rdata[lane][bucket]} + {1'b0, increment[FRAC_W-1:0]};
      end
    end
  end

  // Stage 2 inputs. The lane that this cycle's charge names is the only one
  // that a merge in stage 2 can take a charge from, so its inputs are also
  // kept apart, away from the lane select.
  logic      [LANES-1:0][         1:0][INC_HI_W-1:0] s2_inc_hi;
  logic      [LANES-1:0][         1:0]               s2_carry;
  logic      [LANES-1:0][         1:0][  FRAC_W-1:0] s2_frac;
  logic      [LANES-1:0][         1:0][ BURST_W-1:0] s2_burst;
  logic      [LANES-1:0][         1:0]               s2_nonzero;
  int_word_t                                         s2_int;
  logic      [      1:0][   INT_W-1:0]               s2_merge_int;
  logic      [      1:0][INC_HI_W-1:0]               s2_merge_inc_hi;
  logic      [      1:0]                             s2_merge_carry;
  logic      [      1:0][ BURST_W-1:0]               s2_merge_burst;
  logic      [      1:0]                             s2_merge_nonzero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_refresh;
    end
  end

  // Stage 2 registers take their inputs in every cycle. Only a cycle that
  // follows a refresh read uses them, as s2_valid marks, and an enable would
  // cost a multiplexer on each bit.
  always_ff @(posedge clk) begin
    s2_index  <= s1_index;
    s2_int    <= current;
    s2_inc_hi <= inc_hi;
    s2_carry  <= carry;
    s2_frac   <= frac_sum;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bucket = 0; bucket < 2; bucket++) begin
        s2_burst[lane][bucket]   <= shape_rdata[lane][bucket].burst;
        s2_nonzero[lane][bucket] <= shape_rdata[lane][bucket].rate != '0;
      end
    end
    for (int bucket = 0; bucket < 2; bucket++) begin
      s2_merge_int[bucket]     <= current[charge_lane[LANE_BITS-1:0]][bucket];
      s2_merge_inc_hi[bucket]  <= inc_hi[charge_lane[LANE_BITS-1:0]][bucket];
      s2_merge_carry[bucket]   <= carry[charge_lane[LANE_BITS-1:0]][bucket];
      s2_merge_burst[bucket]   <= shape_rdata[charge_lane[LANE_BITS-1:0]][bucket].burst;
      s2_merge_nonzero[bucket] <= shape_rdata[charge_lane[LANE_BITS-1:0]][bucket].rate != '0;
    end
  end

  // ==========================================================================
  // Stage 2: whole-byte add, saturate and merge
  // ==========================================================================

  int_word_t                         final_word;
  frac_word_t                        final_frac;
  logic       [LANES-1:0][      1:0] refresh_ok;
  logic       [LANES-1:0][      1:0] plain_ok;
  logic       [LANES-1:0][      1:0] plain_full;
  int_word_t                         plain_word;
  logic       [      1:0]            merge_ok;
  logic       [      1:0]            merge_full;
  logic       [      1:0][INT_W-1:0] merge_word;

  // Lanes without a charge. The sum and its excess over the burst are each
  // one adder tree from flops.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bucket = 0; bucket < 2; bucket++) begin
        logic [LEVEL_W-1:0] base;
        logic [LEVEL_W-1:0] step;
        logic [LEVEL_W-1:0] carry_in;
        logic [LEVEL_W-1:0] burst;
        logic [LEVEL_W-1:0] sum;
        logic [LEVEL_W-1:0] excess;
        base = LEVEL_W'($signed(s2_int[lane][bucket]));
        step = LEVEL_W'(s2_inc_hi[lane][bucket]);
        carry_in = LEVEL_W'(s2_carry[lane][bucket]);
        burst = LEVEL_W'(s2_burst[lane][bucket]);
        sum = base + step + carry_in;
        excess = base + step + carry_in - burst;
        plain_full[lane][bucket] = !excess[LEVEL_W-1];
        plain_word[lane][bucket] = plain_full[lane][bucket] ? INT_W'(s2_burst[lane][bucket]) :
                                                              sum[INT_W-1:0];
        plain_ok[lane][bucket] = s2_nonzero[lane][bucket] && !sum[LEVEL_W-1];
      end
    end
  end

  // The merged lane takes the charge first, then the refresh, each with its
  // own limit. The limits are compared with the charge side by side rather
  // than on the new level.
  always_comb begin
    for (int bucket = 0; bucket < 2; bucket++) begin
      logic [AMOUNT_W-1:0] amount;
      logic [ LEVEL_W-1:0] base;
      logic [ LEVEL_W-1:0] step;
      logic [ LEVEL_W-1:0] carry_in;
      logic [ LEVEL_W-1:0] burst;
      logic [ LEVEL_W-1:0] taken;
      logic [ LEVEL_W-1:0] sum;
      logic [ LEVEL_W-1:0] excess;
      logic [   INT_W-1:0] room;
      logic                below;

      amount = (bucket == PIR || s1_cir) ? charge_amount : '0;
      base = LEVEL_W'($signed(s2_merge_int[bucket]));
      step = LEVEL_W'(s2_merge_inc_hi[bucket]);
      carry_in = LEVEL_W'(s2_merge_carry[bucket]);
      burst = LEVEL_W'(s2_merge_burst[bucket]);
      taken = LEVEL_W'(amount);
      sum = base + step + carry_in - taken;
      excess = base + step + carry_in - taken - burst;
      room = s2_merge_int[bucket] ^ INT_MIN;
      below = room < INT_W'(amount);

      merge_full[bucket] = !below && !excess[LEVEL_W-1];
      if (below) begin
        merge_word[bucket] = INT_MIN | INT_W'(step + carry_in);
      end else if (merge_full[bucket]) begin
        merge_word[bucket] = INT_W'(s2_merge_burst[bucket]);
      end else begin
        merge_word[bucket] = sum[INT_W-1:0];
      end
      merge_ok[bucket] = s2_merge_nonzero[bucket] && !below && !sum[LEVEL_W-1];
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bucket = 0; bucket < 2; bucket++) begin
        if (s1_merge && s1_lane_hit[lane]) begin
          final_word[lane][bucket] = merge_word[bucket];
          final_frac[lane][bucket] = merge_full[bucket] ? '0 : s2_frac[lane][bucket];
          refresh_ok[lane][bucket] = merge_ok[bucket];
        end else begin
          final_word[lane][bucket] = plain_word[lane][bucket];
          final_frac[lane][bucket] = plain_full[lane][bucket] ? '0 : s2_frac[lane][bucket];
          refresh_ok[lane][bucket] = plain_ok[lane][bucket];
        end
      end
    end
  end

  // ==========================================================================
  // Write-back
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q2_valid     <= 1'b0;
      frac_write_q <= 1'b0;
    end else begin
      q2_valid     <= s2_valid || q1_valid;
      frac_write_q <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    q2_index     <= s2_valid ? s2_index : q1_index;
    q2_word      <= s2_valid ? final_word : q1_word;
    q3_word      <= q2_word;
    frac_index_q <= s2_index;
    frac_word_q  <= final_frac;
  end

  // ==========================================================================
  // Conformance bits
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cir_ok_q <= '0;
      pir_ok_q <= '1;
    end else begin
      for (int node = 0; node < LANES * DEPTH; node++) begin
        if (s2_valid && int'(s2_index) == node / LANES) begin
          cir_ok_q[node] <= refresh_ok[node%LANES][CIR];
          pir_ok_q[node] <= refresh_ok[node%LANES][PIR];
        end else if (s1_charge && int'(charge_node) == node) begin
          if (s1_cir && charged_all[node%LANES][CIR][INT_W-1]) begin
            cir_ok_q[node] <= 1'b0;
          end
          if (charged_all[node%LANES][PIR][INT_W-1]) begin
            pir_ok_q[node] <= 1'b0;
          end
        end
      end
    end
  end

  assign cir_ok = cir_ok_q;
  assign pir_ok = pir_ok_q;

  // ==========================================================================
  // Level snapshot
  // ==========================================================================

  // Taken from the word a refresh reads and from every write, so that one
  // comes by within 63 cycles whatever the charges do
  logic read_hit;
  logic write_hit;

  assign read_hit = s1_refresh && s1_index == level_index;
  assign write_hit = q2_valid && q2_index == level_index;
  assign level_hit = read_hit || write_hit;
  assign level = read_hit ? current[level_lane[LANE_BITS-1:0]] : q2_word[level_lane[LANE_BITS-1:0]];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  // Shadow buckets kept from the events alone
  localparam int unsigned FULL_W = INT_W + FRAC_W + 2;

  logic [LANES*DEPTH-1:0][1:0][INT_W-1:0] shadow_int;
  logic [LANES*DEPTH-1:0][1:0][FRAC_W-1:0] shadow_frac;
  logic [LANES-1:0][1:0][RATE_W-1:0] s2_rate;
  logic [LANES-1:0][1:0][INT_W-1:0] expect_int;
  logic [LANES-1:0][1:0][FRAC_W-1:0] expect_frac;
  logic [1:0][INT_W-1:0] expect_charge;
  logic shadow_match;
  logic [31:0] cycle;
  logic [SLOTS-1:0][31:0] last_read;
  logic [SLOTS-1:0] seen;
  logic above_burst;

  always_comb begin
    above_burst = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bucket = 0; bucket < 2; bucket++) begin
        if ($signed(final_word[lane][bucket]) > $signed({2'b00, s2_burst[lane][bucket]})) begin
          above_burst = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bucket = 0; bucket < 2; bucket++) begin
        s2_rate[lane][bucket] <= shape_rdata[lane][bucket].rate;
      end
    end
  end

  always_comb begin
    logic signed [FULL_W-1:0] level_full;
    logic        [ INT_W-1:0] start;
    int                       node;
    expect_charge[CIR] = s1_cir ? charge_bucket(shadow_int[charge_node][CIR], charge_amount) :
        shadow_int[charge_node][CIR];
    expect_charge[PIR] = charge_bucket(shadow_int[charge_node][PIR], charge_amount);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bucket = 0; bucket < 2; bucket++) begin
        node  = int'(s2_index) * LANES + lane;
        start = shadow_int[node][bucket];
        if (s1_charge && s1_index == s2_index && int'(s1_lane) == lane) begin
          start = expect_charge[bucket];
        end
        level_full = FULL_W'($signed({start, shadow_frac[node][bucket]})) +
            (FULL_W'(s2_rate[lane][bucket]) << SHIFT);
        if (level_full >= $signed(FULL_W'({s2_burst[lane][bucket], FRAC_W'(0)}))) begin
          expect_int[lane][bucket]  = INT_W'(s2_burst[lane][bucket]);
          expect_frac[lane][bucket] = '0;
        end else begin
          expect_int[lane][bucket]  = level_full[FRAC_W+:INT_W];
          expect_frac[lane][bucket] = level_full[FRAC_W-1:0];
        end
      end
    end
    shadow_match = 1'b1;
    if (s1_charge && lane_charged != expect_charge) shadow_match = 1'b0;
    if (s2_valid && (final_word != expect_int || final_frac != expect_frac)) shadow_match = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (init_write) begin
      for (int lane = 0; lane < LANES; lane++) begin
        shadow_int[int'(init_index)*LANES+lane]  <= int_reset[lane];
        shadow_frac[int'(init_index)*LANES+lane] <= '0;
      end
    end else begin
      if (s1_charge) begin
        shadow_int[charge_node] <= expect_charge;
      end
      if (s2_valid) begin
        for (int lane = 0; lane < LANES; lane++) begin
          shadow_int[int'(s2_index)*LANES+lane]  <= expect_int[lane];
          shadow_frac[int'(s2_index)*LANES+lane] <= expect_frac[lane];
        end
      end
    end
  end

  // Read times of every word, for the refresh period
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      seen  <= '0;
    end else begin
      cycle <= cycle + 1;
      if (read_refresh) begin
        seen[refresh_index]      <= 1'b1;
        last_read[refresh_index] <= cycle;
      end
    end
  end

  bqt_shp_bank_no_lost_update :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_match)
  else $error("bqt_shp_bank %0d: bucket word %0d differs from its shadow", BANK, s2_index);

  bqt_shp_bank_refresh_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_refresh && seen[refresh_index] |->
      cycle - last_read[refresh_index] >= 32'(2 * SLOTS - 1) &&
      cycle - last_read[refresh_index] <= 32'(2 * SLOTS + 1))
  else
    $error(
        "bqt_shp_bank %0d: word %0d refreshed after %0d cycles",
        BANK,
        refresh_index,
        cycle - last_read[refresh_index]
    );

  bqt_shp_bank_refresh_kept :
  assert property (@(posedge clk) disable iff (!rst_n) deferred_q |-> !charge_hit)
  else $error("bqt_shp_bank %0d: refresh lost to back-to-back charges", BANK);

  bqt_shp_bank_saturation :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> !above_burst)
  else $error("bqt_shp_bank %0d: bucket above its burst", BANK);

  bqt_shp_bank_single_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(s2_valid && q1_valid))
  else $error("bqt_shp_bank %0d: refresh and charge results in one cycle", BANK);

  bqt_shp_bank_access_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg_ack -> int'(cfg_index) < DEPTH) && (frac_write_q -> int'(frac_index_q) < DEPTH))
  else $error("bqt_shp_bank %0d: register access or write beyond the bank", BANK);

  bqt_shp_bank_sweep_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (charge_hit || read_refresh) |-> int'(read_index) < DEPTH)
  else $error("bqt_shp_bank %0d: read beyond the bank", BANK);

`endif

endmodule
