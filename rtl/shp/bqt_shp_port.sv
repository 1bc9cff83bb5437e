// ============================================================================
// bqt_shp_port.sv
// Port and express cap buckets in flops
// ============================================================================

module bqt_shp_port
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG     = BQT_CFG_FULL,
    localparam int unsigned PORTS   = CFG.ports,
    localparam int unsigned KINDS   = 3,
    localparam int unsigned INT_W   = 22,
    localparam int unsigned RATE_W  = 32,
    localparam int unsigned BURST_W = 20,
    localparam int unsigned OVH_W   = 8,
    localparam int unsigned SHAPE_W = RATE_W + BURST_W
) (
    input logic clk,
    input logic rst_n,

    // Refresh of one port a cycle
    input logic              refresh_valid,
    input logic [PORT_W-1:0] refresh_port,

    // Charges
    input logic              charge_valid,
    input logic [PORT_W-1:0] charge_port,
    input logic [ LEN_W-1:0] charge_length,
    input logic              charge_cir,
    input logic              xcharge_valid,
    input logic [PORT_W-1:0] xcharge_port,
    input logic [ LEN_W-1:0] xcharge_length,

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
  localparam int unsigned SUM_W = INT_W + 4;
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

  typedef struct packed {
    logic [LEN_W-1:0] length;
    logic [OVH_W-1:0] extra;
  } frame_t;

  function automatic frame_t frame(logic use_it, logic [LEN_W-1:0] length, logic [OVH_W-1:0] extra);
    frame_t result;
    result.length = use_it ? length : '0;
    result.extra  = use_it ? extra : '0;
    return result;
  endfunction

  // Two frames of bytes always sum to less than 2^TAKEN_W, so only the low
  // bits of a level pass through an adder. The borrow then picks the high
  // bits or the high bits less one, which keeps the carry chain after a late
  // charge short.
  function automatic logic [TAKEN_W:0] take_low(logic [TAKEN_W-1:0] value, frame_t first,
                                                frame_t second);
    return {1'b0, value} - (TAKEN_W + 1)'(first.length) - (TAKEN_W + 1)'(first.extra) -
        (TAKEN_W + 1)'(second.length) - (TAKEN_W + 1)'(second.extra);
  endfunction

  // Whether a value falls below zero once both frames are taken. It needs
  // only the borrow of the low bits and tests on the high bits.
  function automatic logic short_of(sum_t value, frame_t first, frame_t second);
    logic [TAKEN_W:0] taken;
    taken = (TAKEN_W + 1)'(first.length) + (TAKEN_W + 1)'(first.extra) +
        (TAKEN_W + 1)'(second.length) + (TAKEN_W + 1)'(second.extra);
    return value < 0 || value[SUM_W-1:TAKEN_W] == '0 && {1'b0, value[TAKEN_W-1:0]} < taken;
  endfunction

  function automatic sum_t take(sum_t value, frame_t first, frame_t second);
    logic [TAKEN_W:0] low;
    logic [SUM_W-TAKEN_W-1:0] high;
    low  = take_low(value[TAKEN_W-1:0], first, second);
    high = value[SUM_W-1:TAKEN_W];
    if (low[TAKEN_W]) high = high - 1'b1;
    return {high, low[TAKEN_W-1:0]};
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

  logic [ PORTS-1:0][   KINDS-1:0][ INT_W-1:0] int_q;
  logic [ PORTS-1:0][   KINDS-1:0][FRAC_W-1:0] frac_q;
  logic [ PORTS-1:0][   KINDS-1:0]             ok_q;

  // ==========================================================================
  // Stage A: fractional add
  // ==========================================================================

  logic                                        a_valid;
  logic                                        b_valid;
  logic [PORT_W-1:0]                           b_port;
  logic [ PORTS-1:0]                           b_select;
  logic [ KINDS-1:0][INC_HI_W-1:0]             b_inc_hi;
  logic [ KINDS-1:0]                           b_carry;
  logic [ KINDS-1:0][ BURST_W-1:0]             b_burst;
  logic [ KINDS-1:0]                           b_nonzero;
  logic [ KINDS-1:0][   INT_W-1:0]             b_base;
  logic [ KINDS-1:0][INC_HI_W-1:0]             a_inc_hi;
  logic [ KINDS-1:0]                           a_carry;
  logic [ KINDS-1:0][  FRAC_W-1:0]             a_frac;

  assign a_valid = refresh_valid && int'(refresh_port) < PORTS;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      logic [RATE_W+SHIFT-1:0] increment;
      increment = {shape[refresh_port][kind][BURST_W+:RATE_W], SHIFT'(0)};
      a_inc_hi[kind] = increment[FRAC_W+:INC_HI_W];
      {a_carry[kind], a_frac[kind]} =
          {1'b0, frac_q[refresh_port][kind]} + {1'b0, increment[FRAC_W-1:0]};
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
      b_port <= refresh_port;
      for (int port = 0; port < PORTS; port++) begin
        b_select[port] <= int'(refresh_port) == port;
      end
      b_inc_hi <= a_inc_hi;
      b_carry  <= a_carry;
      for (int kind = 0; kind < KINDS; kind++) begin
        b_burst[kind]   <= shape[refresh_port][kind][BURST_W-1:0];
        b_nonzero[kind] <= shape[refresh_port][kind][BURST_W+:RATE_W] != '0;
      end
    end
  end

  // ==========================================================================
  // Stage B: whole-byte add merged with this cycle's charges
  // ==========================================================================

  logic [OVH_W-1:0]            refresh_overhead;
  logic [KINDS-1:0]            charge_uses;
  logic [KINDS-1:0]            xcharge_uses;
  logic                        refresh_charge;
  logic                        refresh_xcharge;
  logic [KINDS-1:0][INT_W-1:0] refresh_level;
  logic [KINDS-1:0]            refresh_ok;
  logic [KINDS-1:0]            refresh_clear;

  assign charge_uses[CIR] = charge_valid && charge_cir;
  assign charge_uses[PIR] = charge_valid;
  assign charge_uses[XCAP] = 1'b0;
  assign xcharge_uses[CIR] = 1'b0;
  assign xcharge_uses[PIR] = xcharge_valid;
  assign xcharge_uses[XCAP] = xcharge_valid;

  // Charges of the refreshed port
  assign refresh_charge = charge_valid && charge_port == b_port;
  assign refresh_xcharge = xcharge_valid && xcharge_port == b_port;

  // Only a charge of b_port is taken here, so its overhead is selected by the
  // registered one-hot b_select and stays off the charge port's path.
  always_comb begin
    refresh_overhead = '0;
    for (int port = 0; port < PORTS; port++) begin
      refresh_overhead |= b_select[port] ? overhead[port] : '0;
    end
  end

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      sum_t base;
      sum_t added;
      frame_t first;
      frame_t second;
      sum_t plain;
      sum_t room;
      sum_t floor_room;
      logic [INT_W-1:0] remain;
      logic excess;
      logic below;

      // Bounds from the bucket alone
      base = widen(b_base[kind]);
      added = sum_t'({1'b0, b_inc_hi[kind]}) + sum_t'({1'b0, b_carry[kind]});
      plain = base + added;
      room = plain - sum_t'({1'b0, b_burst[kind]});
      floor_room = base - widen(INT_MIN);

      first = frame(charge_uses[kind] && refresh_charge, charge_length, refresh_overhead);
      second = frame(xcharge_uses[kind] && refresh_xcharge, xcharge_length, refresh_overhead);

      // Charges first, then the refresh, each with its own limit. The three
      // limits are compared with the charges side by side rather than on the
      // final level, and the sign of the unclamped sum gives the new ok bit.
      remain = INT_W'(take(plain, first, second));
      excess = !short_of(room, first, second);
      below = short_of(floor_room, first, second);

      refresh_clear[kind] = !below && excess;
      if (below) begin
        refresh_level[kind] = INT_MIN | INT_W'(added);
      end else if (excess) begin
        refresh_level[kind] = INT_W'(b_burst[kind]);
      end else begin
        refresh_level[kind] = remain;
      end
      refresh_ok[kind] = b_nonzero[kind] && !short_of(plain, first, second);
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
        logic   charge_hit;
        logic   xcharge_hit;
        frame_t first;
        frame_t second;

        // A commit and an express start on one port are taken together
        charge_hit = charge_uses[kind] && int'(charge_port) == port;
        xcharge_hit = xcharge_uses[kind] && int'(xcharge_port) == port;
        first = frame(charge_hit, charge_length, overhead[port]);
        second = frame(xcharge_hit, xcharge_length, overhead[port]);
        charged[port][kind] = charge_hit || xcharge_hit;
        charged_level[port][kind] = charge_bucket(int_q[port][kind], first, second);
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

  // Stage B reads the refreshed bucket from b_base rather than from int_q, to
  // keep the port select off its adders. b_base is loaded with the value that
  // the update above writes, so a charge in this cycle is not lost. a_base
  // selects its port from registers ahead of the adders, where the late
  // charge meets no port select.
  logic [KINDS-1:0][INT_W-1:0] a_base;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      frame_t first;
      frame_t second;

      first = frame(charge_uses[kind] && charge_port == refresh_port, charge_length,
                    overhead[refresh_port]);
      second = frame(xcharge_uses[kind] && xcharge_port == refresh_port, xcharge_length,
                     overhead[refresh_port]);
      a_base[kind] = charge_bucket(int_q[refresh_port][kind], first, second);
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        if (b_valid && b_port == refresh_port) begin
          b_base[kind] <= refresh_level[kind];
        end else begin
          b_base[kind] <= a_base[kind];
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
          if (a_valid && int'(refresh_port) == port) begin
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

  bqt_shp_port_charge_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> int'(charge_port) < PORTS)
  else $error("bqt_shp_port: charge of port %0d", charge_port);

  bqt_shp_port_xcharge_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) xcharge_valid |-> int'(xcharge_port) < PORTS)
  else $error("bqt_shp_port: express charge of port %0d", xcharge_port);

`endif

endmodule
