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
  localparam int unsigned CIR = 0;
  localparam int unsigned PIR = 1;
  localparam int unsigned XCAP = 2;

  localparam logic [INT_W-1:0] INT_MIN = {1'b1, {(INT_W - 1) {1'b0}}};
  localparam logic [INT_W-1:0] BURST_RESET = INT_W'(16383);

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t widen(logic [INT_W-1:0] value);
    return SUM_W'($signed(value));
  endfunction

  function automatic sum_t amount(logic use_it, logic [LEN_W-1:0] length, logic [OVH_W-1:0] extra);
    return use_it ? sum_t'({1'b0, length}) + sum_t'({1'b0, extra}) : '0;
  endfunction

  // Subtract whole bytes, holding at the most negative level
  function automatic logic [INT_W-1:0] charge_bucket(logic [INT_W-1:0] value, sum_t taken);
    sum_t diff;
    diff = widen(value) - taken;
    if (diff < widen(INT_MIN)) return INT_MIN;
    return diff[INT_W-1:0];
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
  logic [ KINDS-1:0][INC_HI_W-1:0]             b_inc_hi;
  logic [ KINDS-1:0]                           b_carry;
  logic [ KINDS-1:0][ BURST_W-1:0]             b_burst;
  logic [ KINDS-1:0]                           b_nonzero;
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
      b_port   <= refresh_port;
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

  logic [OVH_W-1:0]            charge_overhead;
  logic [OVH_W-1:0]            xcharge_overhead;
  logic [KINDS-1:0]            charge_uses;
  logic [KINDS-1:0]            xcharge_uses;
  logic [KINDS-1:0][INT_W-1:0] refresh_level;
  logic [KINDS-1:0]            refresh_ok;
  logic [KINDS-1:0]            refresh_clear;

  assign charge_overhead = overhead[charge_port];
  assign xcharge_overhead = overhead[xcharge_port];

  assign charge_uses[CIR] = charge_valid && charge_cir;
  assign charge_uses[PIR] = charge_valid;
  assign charge_uses[XCAP] = 1'b0;
  assign xcharge_uses[CIR] = 1'b0;
  assign xcharge_uses[PIR] = xcharge_valid;
  assign xcharge_uses[XCAP] = xcharge_valid;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      sum_t base;
      sum_t taken;
      sum_t added;
      logic [INT_W-1:0] sum;
      sum_t excess;
      sum_t below;

      base = widen(int_q[b_port][kind]);
      taken = amount(charge_uses[kind] && charge_port == b_port, charge_length, charge_overhead) +
          amount(xcharge_uses[kind] && xcharge_port == b_port, xcharge_length, xcharge_overhead);
      added = sum_t'({1'b0, b_inc_hi[kind]}) + sum_t'({1'b0, b_carry[kind]});

      // Charges first, then the refresh, each with its own limit
      sum = INT_W'(base + added - taken);
      excess = base + added - taken - sum_t'({1'b0, b_burst[kind]});
      below = base - taken - widen(INT_MIN);

      refresh_clear[kind] = below >= 0 && excess >= 0;
      if (below < 0) begin
        refresh_level[kind] = INT_MIN | INT_W'(added);
      end else if (excess >= 0) begin
        refresh_level[kind] = INT_W'(b_burst[kind]);
      end else begin
        refresh_level[kind] = sum;
      end
      refresh_ok[kind] = b_nonzero[kind] && !refresh_level[kind][INT_W-1];
    end
  end

  // ==========================================================================
  // Charges of ports without a refresh
  // ==========================================================================

  logic [KINDS-1:0][INT_W-1:0] charge_level;
  logic [KINDS-1:0][INT_W-1:0] xcharge_level;
  logic                        same_port;

  // A commit and an express start on one port are taken together
  assign same_port = charge_valid && xcharge_valid && charge_port == xcharge_port;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      charge_level[kind] = charge_bucket(
        int_q[charge_port][kind],
        amount(
          1'b1, charge_length, charge_overhead
        ) + amount(
          xcharge_uses[kind] && same_port, xcharge_length, xcharge_overhead)
      );
      xcharge_level[kind] =
          charge_bucket(int_q[xcharge_port][kind], amount(1'b1, xcharge_length, xcharge_overhead));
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
          if (b_valid && int'(b_port) == port) begin
            int_q[port][kind] <= refresh_level[kind];
            ok_q[port][kind]  <= refresh_ok[kind];
          end else if (charge_uses[kind] && int'(charge_port) == port) begin
            int_q[port][kind] <= charge_level[kind];
            ok_q[port][kind]  <= ok_q[port][kind] && !charge_level[kind][INT_W-1];
          end else if (xcharge_uses[kind] && int'(xcharge_port) == port) begin
            int_q[port][kind] <= xcharge_level[kind];
            ok_q[port][kind]  <= ok_q[port][kind] && !xcharge_level[kind][INT_W-1];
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
          if (a_valid && int'(refresh_port) == port) begin
            frac_q[port][kind] <= a_frac[kind];
          end else if (b_valid && int'(b_port) == port && refresh_clear[kind]) begin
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
