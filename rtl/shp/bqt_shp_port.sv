// ============================================================================
// bqt_shp_port.sv
// Port and express cap buckets in flops
// ============================================================================

module bqt_shp_port
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG      = BQT_CFG_FULL,
    localparam int unsigned PORTS    = CFG.ports,
    localparam int unsigned KINDS    = 3,
    localparam int unsigned INT_W    = 22,
    localparam int unsigned RATE_W   = 32,
    localparam int unsigned BURST_W  = 20,
    localparam int unsigned OVH_W    = 8,
    localparam int unsigned AMOUNT_W = LEN_W + 1,
    localparam int unsigned SHAPE_W  = RATE_W + BURST_W
) (
    input logic clk,
    input logic rst_n,

    // Refresh of one port a cycle
    input logic              refresh_valid,
    input logic [PORT_W-1:0] refresh_port,
    input logic [PORT_W-1:0] refresh_next,

    // Charges
    input logic                charge_valid,
    input logic [  PORT_W-1:0] charge_port,
    input logic [AMOUNT_W-1:0] charge_amount,
    input logic                charge_cir,
    input logic                xcharge_valid,
    input logic [  PORT_W-1:0] xcharge_port,
    input logic [   LEN_W-1:0] xcharge_length,

    // Settings, bucket kinds CIR, PIR, express cap
    input logic [PORTS-1:0][KINDS-1:0][SHAPE_W-1:0] shape,
    input logic [PORTS-1:0][OVH_W-1:0]              overhead,

    // Levels and conformance
    output logic [PORTS-1:0][KINDS-1:0][INT_W-1:0] level,
    output logic [PORTS-1:0]                       cir_ok,
    output logic [PORTS-1:0]                       pir_ok,
    output logic [PORTS-1:0]                       xcap_ok
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  localparam int unsigned FRAC_W = 26;
  localparam int unsigned SHIFT = 4;
  localparam int unsigned INC_HI_W = RATE_W + SHIFT - FRAC_W;
  // One bit above the level holds every sum of a refresh before its limits,
  // the level less four frames and the level above the floor included. Each
  // extra bit lengthens the carry chain.
  localparam int unsigned SUM_W = INT_W + 1;
  localparam int unsigned TAKEN_W = LEN_W + 2;
  localparam int unsigned CIR = 0;
  localparam int unsigned PIR = 1;
  localparam int unsigned XCAP = 2;

  localparam logic [INT_W-1:0] INT_MIN = {1'b1, {(INT_W - 1) {1'b0}}};
  localparam logic [INT_W-1:0] BURST_RESET = INT_W'(16383);

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t widen(logic [INT_W-1:0] value);
    return SUM_W'($signed(value));
  endfunction

  // A scheduled charge arrives with the overhead of its port already added,
  // an express charge as a length and the port's overhead
  typedef struct packed {
    logic [AMOUNT_W-1:0] length;
    logic [OVH_W-1:0]    extra;
  } frame_t;

  function automatic frame_t frame(logic use_it, logic [AMOUNT_W-1:0] length,
                                   logic [OVH_W-1:0] extra);
    frame_t result;
    result.length = use_it ? length : '0;
    result.extra  = use_it ? extra : '0;
    return result;
  endfunction

  // Two frames of bytes always sum to less than 2^TAKEN_W, so only the low
  // bits of a level pass through an adder. The borrow then picks the high
  // bits or the high bits less one.
  function automatic logic [TAKEN_W:0] take_low(logic [TAKEN_W-1:0] value, frame_t first,
                                                frame_t second);
    return {1'b0, value} - (TAKEN_W + 1)'(first.length) - (TAKEN_W + 1)'(first.extra) -
        (TAKEN_W + 1)'(second.length) - (TAKEN_W + 1)'(second.extra);
  endfunction

  // Subtract whole bytes, holding at the most negative level. The level can
  // only pass the floor where its high bits are those of INT_MIN.
  function automatic logic [INT_W-1:0] charge_bucket(logic [INT_W-1:0] value, frame_t first,
                                                     frame_t second);
    logic [TAKEN_W:0] low;
    logic [INT_W-TAKEN_W-1:0] high;
    low  = take_low(value[TAKEN_W-1:0], first, second);
    high = value[INT_W-1:TAKEN_W];
    if (!low[TAKEN_W]) return {high, low[TAKEN_W-1:0]};
    if (high == INT_MIN[INT_W-1:TAKEN_W]) return INT_MIN;
    return {high - 1'b1, low[TAKEN_W-1:0]};
  endfunction

  // The same split on a sum without the floor
  function automatic sum_t take_sum(sum_t value, frame_t first, frame_t second);
    logic [TAKEN_W:0] low;
    logic [SUM_W-TAKEN_W-1:0] high;
    low  = take_low(value[TAKEN_W-1:0], first, second);
    high = value[SUM_W-1:TAKEN_W];
    return {low[TAKEN_W] ? high - 1'b1 : high, low[TAKEN_W-1:0]};
  endfunction

  logic [PORTS-1:0][KINDS-1:0][ INT_W-1:0] int_q;
  logic [PORTS-1:0][KINDS-1:0][FRAC_W-1:0] frac_q;
  logic [PORTS-1:0][KINDS-1:0]             ok_q;

  // ==========================================================================
  // Charge options
  // ==========================================================================

  // Every update is built for each mix of the two charges, and the valid
  // bits pick one at the end, to keep the port decode off the adders.
  localparam int unsigned OPTIONS = 4;

  logic [KINDS-1:0] charge_kind;
  logic [KINDS-1:0] xcharge_kind;

  assign charge_kind[CIR]   = charge_cir;
  assign charge_kind[PIR]   = 1'b1;
  assign charge_kind[XCAP]  = 1'b0;
  assign xcharge_kind[CIR]  = 1'b0;
  assign xcharge_kind[PIR]  = 1'b1;
  assign xcharge_kind[XCAP] = 1'b1;

  // One bit for each charge, so that the index covers exactly the options
  function automatic logic [1:0] option(logic with_charge, logic with_xcharge);
    return {with_xcharge, with_charge};
  endfunction

  function automatic sum_t less_frames(sum_t value, frame_t first, frame_t second);
    return value - sum_t'(first.length) - sum_t'(first.extra) - sum_t'(second.length) -
        sum_t'(second.extra);
  endfunction

  // ==========================================================================
  // Stage A: fractional add and the sums less the charges
  // ==========================================================================

  logic                                       a_valid;
  logic [ PORTS-1:0]                          a_select;
  logic                                       b_valid;
  logic [PORT_W-1:0]                          b_port;
  logic [ PORTS-1:0]                          b_select;
  logic [ KINDS-1:0][INC_HI_W-1:0]            b_inc_hi;
  logic [ KINDS-1:0]                          b_carry;
  logic [ KINDS-1:0][ BURST_W-1:0]            b_burst;
  logic [ KINDS-1:0]                          b_nonzero;
  logic [ KINDS-1:0][         1:0][SUM_W-1:0] b_plain;
  logic [ KINDS-1:0][         1:0][SUM_W-1:0] b_room;
  logic [ KINDS-1:0][   SUM_W-1:0]            b_floor;
  logic [ KINDS-1:0][ SHAPE_W-1:0]            a_shape;
  logic [ KINDS-1:0][   INT_W-1:0]            a_level;
  logic [ KINDS-1:0][  FRAC_W-1:0]            a_frac_old;
  logic [ OVH_W-1:0]                          a_overhead;
  logic [ KINDS-1:0][INC_HI_W-1:0]            a_inc_hi;
  logic [ KINDS-1:0]                          a_carry;
  logic [ KINDS-1:0][  FRAC_W-1:0]            a_frac;
  logic [ KINDS-1:0][         1:0][SUM_W-1:0] a_plain;
  logic [ KINDS-1:0][         1:0][SUM_W-1:0] a_room;
  logic [ KINDS-1:0][   SUM_W-1:0]            a_floor;

  assign a_valid = refresh_valid && int'(refresh_port) < PORTS;

  // The refreshed port is decoded one cycle ahead, so that its select of the
  // settings and buckets starts from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_select <= PORTS'(1);
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        a_select[port] <= int'(refresh_next) == port;
      end
    end
  end

  always_comb begin
    a_shape    = '0;
    a_level    = '0;
    a_frac_old = '0;
    a_overhead = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (a_select[port]) begin
        a_shape |= shape[port];
        a_level |= int_q[port];
        a_frac_old |= frac_q[port];
        a_overhead |= overhead[port];
      end
    end
  end

  // The whole-byte sums start from the level less this cycle's charges on
  // the port and are built for both values of the fractional carry, which
  // comes late. Each mix of the charges gets its own adders, so no charge
  // sum passes through a select before them. The charges of the next cycle
  // are taken in stage B.
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      logic   [RATE_W+SHIFT-1:0] increment;
      sum_t                      base;
      sum_t                      step;
      sum_t                      limit;
      frame_t                    first;
      frame_t                    second;
      sum_t                      plain       [OPTIONS] [2];
      sum_t                      room        [OPTIONS] [2];
      sum_t                      floor_room  [OPTIONS];
      logic   [             1:0] picked;
      logic                      charge_hit;
      logic                      xcharge_hit;

      increment = {a_shape[kind][BURST_W+:RATE_W], SHIFT'(0)};
      a_inc_hi[kind] = increment[FRAC_W+:INC_HI_W];
      {a_carry[kind], a_frac[kind]} = {1'b0, a_frac_old[kind]} + {1'b0, increment[FRAC_W-1:0]};

      base = widen(a_level[kind]);
      step = sum_t'({1'b0, a_inc_hi[kind]});
      limit = sum_t'({1'b0, a_shape[kind][BURST_W-1:0]});
      for (int unsigned pick = 0; pick < OPTIONS; pick++) begin
        first  = frame(pick[0], charge_amount, '0);
        second = frame(pick[1], AMOUNT_W'(xcharge_length), a_overhead);
        for (int carry_in = 0; carry_in < 2; carry_in++) begin
          plain[pick][carry_in] = less_frames(base + step + sum_t'(carry_in), first, second);
          room[pick][carry_in] = less_frames(base + step + sum_t'(carry_in) - limit, first, second);
        end
        floor_room[pick] = less_frames(base - widen(INT_MIN), first, second);
      end

      charge_hit = charge_valid && charge_kind[kind] && charge_port == refresh_port;
      xcharge_hit = xcharge_valid && xcharge_kind[kind] && xcharge_port == refresh_port;
      picked = 2'(option(charge_hit, xcharge_hit));
      for (int carry_in = 0; carry_in < 2; carry_in++) begin
        a_plain[kind][carry_in] = plain[picked][carry_in];
        a_room[kind][carry_in]  = room[picked][carry_in];
      end
      a_floor[kind] = floor_room[picked];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_port   <= refresh_port;
      b_select <= a_select;
      b_inc_hi <= a_inc_hi;
      b_carry  <= a_carry;
      b_plain  <= a_plain;
      b_room   <= a_room;
      b_floor  <= a_floor;
      for (int kind = 0; kind < KINDS; kind++) begin
        b_burst[kind]   <= a_shape[kind][BURST_W-1:0];
        b_nonzero[kind] <= a_shape[kind][BURST_W+:RATE_W] != '0;
      end
    end
  end

  // ==========================================================================
  // Stage B: refresh merged with the charges of both cycles
  // ==========================================================================

  typedef struct packed {
    logic [INT_W-1:0] level;
    logic             ok;
    logic             clear;
  } refresh_t;

  // Charges first, then the refresh, each with its own limit. The charges of
  // stage A are already off the sums, and those of this cycle are taken
  // here. A level that the first of them would hold at the floor stays below
  // it after the second, so one floor test on the total gives the same
  // result. The limits are compared with the charges side by side rather
  // than on the final level, and the sign of the unclamped sum gives the new
  // ok bit.
  function automatic refresh_t refresh_bucket(
      sum_t plain, sum_t room, sum_t floor_room, frame_t first, frame_t second,
      logic [INT_W-1:0] added, logic [BURST_W-1:0] burst, logic nonzero);
    refresh_t result;
    sum_t     remain;
    logic     excess;
    logic     below;

    remain = take_sum(plain, first, second);
    excess = take_sum(room, first, second) >= 0;
    below = take_sum(floor_room, first, second) < 0;

    result.clear = !below && excess;
    if (below) begin
      result.level = INT_MIN | added;
    end else if (excess) begin
      result.level = INT_W'(burst);
    end else begin
      result.level = INT_W'(remain);
    end
    result.ok = nonzero && remain >= 0;
    return result;
  endfunction

  logic [OVH_W-1:0]            refresh_overhead;
  logic                        refresh_charge_valid;
  logic                        refresh_xcharge_valid;
  logic [KINDS-1:0][INT_W-1:0] refresh_level;
  logic [KINDS-1:0]            refresh_ok;
  logic [KINDS-1:0]            refresh_clear;

  // Charges of the refreshed port
  assign refresh_charge_valid  = charge_valid && charge_port == b_port;
  assign refresh_xcharge_valid = xcharge_valid && xcharge_port == b_port;

  // Only a charge of b_port is taken here, so the overhead of an express
  // charge is selected by the registered one-hot b_select and stays off the
  // charge port's path.
  always_comb begin
    refresh_overhead = '0;
    for (int port = 0; port < PORTS; port++) begin
      refresh_overhead |= b_select[port] ? overhead[port] : '0;
    end
  end

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      refresh_t             choice [OPTIONS];
      refresh_t             picked;
      sum_t                 plain;
      sum_t                 room;
      logic     [INT_W-1:0] added;

      plain = b_plain[kind][b_carry[kind]];
      room  = b_room[kind][b_carry[kind]];
      added = INT_W'(b_inc_hi[kind]) + INT_W'(b_carry[kind]);

      for (int unsigned pick = 0; pick < OPTIONS; pick++) begin
        choice[pick] = refresh_bucket(
          plain,
          room,
          b_floor[kind],
          frame(
            pick[0] && charge_kind[kind], charge_amount, '0
          ),
          frame(
            pick[1] && xcharge_kind[kind], AMOUNT_W'(xcharge_length), refresh_overhead
          ),
          added,
          b_burst[kind],
          b_nonzero[kind]
        );
      end

      picked = choice[option(refresh_charge_valid, refresh_xcharge_valid)];
      refresh_level[kind] = picked.level;
      refresh_ok[kind] = picked.ok;
      refresh_clear[kind] = picked.clear;
    end
  end

  // ==========================================================================
  // Charges of ports without a refresh
  // ==========================================================================

  // Every port takes its charges with its own adders, so no port select of
  // the level or the overhead sits in front of the carry chain.
  logic [PORTS-1:0][KINDS-1:0][INT_W-1:0] charged_level;
  logic [PORTS-1:0][KINDS-1:0]            charged;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        logic [INT_W-1:0] choice      [OPTIONS];
        logic             charge_hit;
        logic             xcharge_hit;

        for (int unsigned pick = 0; pick < OPTIONS; pick++) begin
          choice[pick] = charge_bucket(
            int_q[port][kind],
            frame(
              pick[0], charge_amount, '0
            ),
            frame(
              pick[1], AMOUNT_W'(xcharge_length), overhead[port])
          );
        end

        // A commit and an express start on one port are taken together
        charge_hit = charge_valid && charge_kind[kind] && int'(charge_port) == port;
        xcharge_hit = xcharge_valid && xcharge_kind[kind] && int'(xcharge_port) == port;
        charged[port][kind] = charge_hit || xcharge_hit;
        charged_level[port][kind] = choice[option(charge_hit, xcharge_hit)];
      end
    end
  end

  // ==========================================================================
  // Bucket update
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        int_q[port][CIR]  <= '0;
        int_q[port][PIR]  <= BURST_RESET;
        int_q[port][XCAP] <= BURST_RESET;
        ok_q[port][CIR]   <= 1'b0;
        ok_q[port][PIR]   <= 1'b1;
        ok_q[port][XCAP]  <= 1'b1;
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        for (int kind = 0; kind < KINDS; kind++) begin
          if (b_valid && b_select[port]) begin
            int_q[port][kind] <= refresh_level[kind];
            ok_q[port][kind]  <= refresh_ok[kind];
          end else if (charged[port][kind]) begin
            int_q[port][kind] <= charged_level[port][kind];
            ok_q[port][kind]  <= ok_q[port][kind] && !charged_level[port][kind][INT_W-1];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_q <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        for (int kind = 0; kind < KINDS; kind++) begin
          if (a_valid && a_select[port]) begin
            frac_q[port][kind] <= a_frac[kind];
          end else if (b_valid && b_select[port] && refresh_clear[kind]) begin
            frac_q[port][kind] <= '0;
          end
        end
      end
    end
  end

  assign level = int_q;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      cir_ok[port]  = ok_q[port][CIR];
      pir_ok[port]  = ok_q[port][PIR];
      xcap_ok[port] = ok_q[port][XCAP];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  logic above_burst;
  logic [(1<<PORT_W)-1:0][31:0] last_refresh;
  logic [(1<<PORT_W)-1:0] seen;
  logic [31:0] cycle;

  always_comb begin
    above_burst = 1'b0;
    for (int kind = 0; kind < KINDS; kind++) begin
      if ($signed(refresh_level[kind]) > $signed({2'b00, b_burst[kind]})) above_burst = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      seen  <= '0;
    end else begin
      cycle <= cycle + 1;
      if (a_valid) begin
        seen[refresh_port]         <= 1'b1;
        last_refresh[refresh_port] <= cycle;
      end
    end
  end

  bqt_shp_port_saturation :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> !above_burst)
  else $error("bqt_shp_port: port %0d bucket above its burst", b_port);

  bqt_shp_port_refresh_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_valid && seen[refresh_port] |-> cycle - last_refresh[refresh_port] == 32'(1 << SHIFT))
  else
    $error(
        "bqt_shp_port: port %0d refreshed after %0d cycles",
        refresh_port,
        cycle - last_refresh[refresh_port]
    );

  bqt_shp_port_refresh_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_valid && b_valid |-> refresh_port != b_port)
  else $error("bqt_shp_port: port %0d refreshed in consecutive cycles", b_port);

  bqt_shp_port_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_valid |-> a_select == PORTS'(1) << refresh_port)
  else $error("bqt_shp_port: refresh select differs from port %0d", refresh_port);

  bqt_shp_port_charge_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> int'(charge_port) < PORTS)
  else $error("bqt_shp_port: charge of port %0d", charge_port);

  bqt_shp_port_xcharge_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) xcharge_valid |-> int'(xcharge_port) < PORTS)
  else $error("bqt_shp_port: express charge of port %0d", xcharge_port);

`endif

endmodule
