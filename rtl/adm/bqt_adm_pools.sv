// ============================================================================
// bqt_adm_pools.sv
// Pool counters, lossless pairs and XOFF
// ============================================================================

module bqt_adm_pools
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG     = BQT_CFG_FULL,
    parameter  type         xfree_t = bqt_xfree_t,
    parameter  int unsigned PAIR_W  = 5,
    parameter  int unsigned RES_W   = 5,
    localparam int unsigned PAIRS   = cfg_pairs(CFG)
) (
    input logic clk,
    input logic rst_n,

    // Charges per accepted beat
    input logic                    charge_beat,
    input logic      [CELLS_W-1:0] charge_cells_beat,
    input logic      [CELLS_W-1:0] charge_cells_held,
    input bqt_pool_e               charge_pool,
    input logic                    charge_lossless,
    input logic      [ PAIR_W-1:0] charge_pair,
    input logic      [ PORT_W-1:0] charge_xport,

    // Releases per frame
    input logic                    release_valid,
    input logic      [CELLS_W-1:0] release_cells,
    input bqt_pool_e               release_pool,
    input logic                    release_lossless,
    input logic      [ PAIR_W-1:0] release_pair,
    input logic      [ PORT_W-1:0] release_xport,

    // Express entries
    input logic                reserve_valid,
    input logic   [PORT_W-1:0] reserve_port,
    input xfree_t              xfree,

    // Configuration
    input logic [       7:0]              lossless_cfg,
    input logic [ PAIRS-1:0][COUNT_W-1:0] xoff_thresh,
    input logic [ PAIRS-1:0][COUNT_W-1:0] xon_thresh,
    input logic                           hwm_clear,
    input logic [PAIR_W-1:0]              hwm_clear_pair,

    // Occupancy
    output logic [  COUNT_W-1:0]              shared_used,
    output logic [  COUNT_W-1:0]              headroom_used,
    output logic [  COUNT_W-1:0]              express_used,
    output logic [CFG.ports-1:0][COUNT_W-1:0] express_port_used,
    output logic [    PAIRS-1:0][COUNT_W-1:0] pair_shared,
    output logic [    PAIRS-1:0][COUNT_W-1:0] pair_headroom,
    output logic [    PAIRS-1:0]              pair_xoff,
    output logic [    PAIRS-1:0][       31:0] xoff_count,
    output logic [    PAIRS-1:0][COUNT_W-1:0] headroom_hwm,
    output logic [CFG.ports-1:0][  RES_W-1:0] reserved,

    // Flow control
    output logic [CFG.ports-1:0][NUM_PRIOS-1:0] pfc_xoff
);

  localparam int unsigned WIDE_W = COUNT_W + 2;
  localparam int unsigned CLASSES = CFG.lossless_classes;

  typedef logic [WIDE_W-1:0] wide_t;

  // ==========================================================================
  // Pools
  // ==========================================================================

  logic [COUNT_W-1:0] shared_q;
  logic [COUNT_W-1:0] headroom_q;
  logic [COUNT_W-1:0] express_q;

  function automatic wide_t amount(logic hit, logic [CELLS_W-1:0] cells);
    return hit ? wide_t'(cells) : '0;
  endfunction

  logic [CELLS_W-1:0] charge_cells;

  assign charge_cells = charge_beat ? charge_cells_beat : charge_cells_held;

  wide_t shared_add, shared_sub;
  wide_t headroom_add, headroom_sub;
  wide_t express_add, express_sub;

  assign shared_add   = amount(charge_pool == POOL_SHARED, charge_cells);
  assign shared_sub   = amount(release_valid && (release_pool == POOL_SHARED), release_cells);
  assign headroom_add = amount(charge_pool == POOL_HEADROOM, charge_cells);
  assign headroom_sub = amount(release_valid && (release_pool == POOL_HEADROOM), release_cells);
  assign express_add  = amount(charge_pool == POOL_EXPRESS, charge_cells);
  assign express_sub  = amount(release_valid && (release_pool == POOL_EXPRESS), release_cells);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_q   <= '0;
      headroom_q <= '0;
      express_q  <= '0;
    end else begin
      shared_q   <= COUNT_W'(wide_t'(shared_q) + shared_add - shared_sub);
      headroom_q <= COUNT_W'(wide_t'(headroom_q) + headroom_add - headroom_sub);
      express_q  <= COUNT_W'(wide_t'(express_q) + express_add - express_sub);
    end
  end

  assign shared_used   = shared_q;
  assign headroom_used = headroom_q;
  assign express_used  = express_q;

  // ==========================================================================
  // Express cells per egress port
  // ==========================================================================

  logic [CFG.ports-1:0][COUNT_W-1:0] xport_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xport_q <= '0;
    end else begin
      for (int p = 0; p < CFG.ports; p++) begin
        xport_q[p] <= COUNT_W
            '(wide_t'(xport_q[p]) + amount((charge_xport == PORT_W'(p)), express_add[CELLS_W-1:0]) -
              amount((release_xport == PORT_W'(p)), express_sub[CELLS_W-1:0]));
      end
    end
  end

  assign express_port_used = xport_q;

  // ==========================================================================
  // Lossless pairs
  // ==========================================================================

  logic [PAIRS-1:0][COUNT_W-1:0] pair_shared_q;
  logic [PAIRS-1:0][COUNT_W-1:0] pair_headroom_q;
  logic [PAIRS-1:0][COUNT_W-1:0] pair_shared_next;
  logic [PAIRS-1:0][COUNT_W-1:0] pair_headroom_next;
  logic [PAIRS-1:0]              xoff_q;
  logic [PAIRS-1:0]              xoff_next;
  logic [PAIRS-1:0][       31:0] xoff_count_q;
  logic [PAIRS-1:0][COUNT_W-1:0] hwm_q;

  // The threshold tests add the cycle's change to the distance between the
  // registered count and each threshold, which is formed from flops alongside
  // the charge decode. The test is then one add for its sign bit, where
  // adding, saturating and comparing in turn missed the clock.
  function automatic wide_t distance(logic [COUNT_W-1:0] count, logic [COUNT_W-1:0] level);
    return wide_t'(count) - wide_t'(level);
  endfunction

  // A release that names a pair it was never charged to, after a change of
  // the lossless classes, stops at zero. A negative sum also reads as below
  // every threshold, which matches the count of zero except for an XOFF
  // threshold of zero, tested apart.
  function automatic logic xoff_step(logic state, wide_t to_xoff, wide_t to_xon, wide_t to_empty,
                                     logic zero_xoff, wide_t shared_delta,
                                     wide_t headroom_delta);
    wide_t above_xoff;
    wide_t above_xon;
    wide_t above_empty;
    logic  reach_xoff;
    logic  within_xon;
    logic  headroom_busy;

    above_xoff = to_xoff + shared_delta;
    above_xon = to_xon + shared_delta;
    above_empty = to_empty + headroom_delta;
    reach_xoff = !above_xoff[WIDE_W-1] || zero_xoff;
    within_xon = above_xon[WIDE_W-1];
    headroom_busy = !above_empty[WIDE_W-1];

    if (state) return !(within_xon && !headroom_busy);
    return reach_xoff || headroom_busy;
  endfunction

  // Both outcomes of the late beat charge are tested and the beat selects
  // between them, which keeps its decode off the threshold adds.
  always_comb begin
    for (int i = 0; i < PAIRS; i++) begin
      wide_t shared_release;
      wide_t headroom_release;
      wide_t shared_held;
      wide_t shared_beat;
      wide_t headroom_held;
      wide_t headroom_beat;
      wide_t shared_sum;
      wide_t headroom_sum;
      wide_t to_xoff;
      wide_t to_xon;
      wide_t to_empty;
      logic  zero_xoff;
      logic  charge_hit;
      logic  release_hit;
      logic  shared_hit;
      logic  headroom_hit;

      charge_hit = charge_lossless && (charge_pair == PAIR_W'(i));
      release_hit = release_valid && release_lossless && (release_pair == PAIR_W'(i));
      shared_hit = charge_hit && (charge_pool == POOL_SHARED);
      headroom_hit = charge_hit && (charge_pool == POOL_HEADROOM);
      shared_release = amount(release_hit && (release_pool == POOL_SHARED), release_cells);
      headroom_release = amount(release_hit && (release_pool == POOL_HEADROOM), release_cells);

      shared_held = amount(shared_hit, charge_cells_held) - shared_release;
      shared_beat = amount(shared_hit, charge_cells_beat) - shared_release;
      headroom_held = amount(headroom_hit, charge_cells_held) - headroom_release;
      headroom_beat = amount(headroom_hit, charge_cells_beat) - headroom_release;

      shared_sum = wide_t'(pair_shared_q[i]) + (charge_beat ? shared_beat : shared_held);
      headroom_sum = wide_t'(pair_headroom_q[i]) + (charge_beat ? headroom_beat : headroom_held);
      pair_shared_next[i] = shared_sum[WIDE_W-1] ? '0 : shared_sum[COUNT_W-1:0];
      pair_headroom_next[i] = headroom_sum[WIDE_W-1] ? '0 : headroom_sum[COUNT_W-1:0];

      to_xoff = distance(pair_shared_q[i], xoff_thresh[i]);
      to_xon = distance(pair_shared_q[i], xon_thresh[i]) - 1'b1;
      to_empty = distance(pair_headroom_q[i], '0) - 1'b1;
      zero_xoff = xoff_thresh[i] == '0;

      xoff_next[i] = charge_beat ?
          xoff_step(xoff_q[i], to_xoff, to_xon, to_empty, zero_xoff, shared_beat, headroom_beat) :
          xoff_step(xoff_q[i], to_xoff, to_xon, to_empty, zero_xoff, shared_held, headroom_held);
    end
  end

  // Counts and high-water marks follow the registered state a cycle later,
  // which keeps their adders off the charge path.
  logic [PAIRS-1:0] xoff_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_shared_q   <= '0;
      pair_headroom_q <= '0;
      xoff_q          <= '0;
      xoff_last_q     <= '0;
      xoff_count_q    <= '0;
      hwm_q           <= '0;
    end else begin
      pair_shared_q   <= pair_shared_next;
      pair_headroom_q <= pair_headroom_next;
      xoff_q          <= xoff_next;
      xoff_last_q     <= xoff_q;
      for (int i = 0; i < PAIRS; i++) begin
        if (xoff_q[i] && !xoff_last_q[i]) xoff_count_q[i] <= xoff_count_q[i] + 1'b1;
        if (hwm_clear && (hwm_clear_pair == PAIR_W'(i))) hwm_q[i] <= '0;
        else if (pair_headroom_q[i] > hwm_q[i]) hwm_q[i] <= pair_headroom_q[i];
      end
    end
  end

  assign pair_shared = pair_shared_q;
  assign pair_headroom = pair_headroom_q;
  assign pair_xoff = xoff_q;
  assign xoff_count = xoff_count_q;
  assign headroom_hwm = hwm_q;

  // ==========================================================================
  // Flow control output
  // ==========================================================================

  // The priority of each enabled class is decoded a cycle ahead, off the
  // XOFF path. A LOSSLESS write reaches the output one cycle later.
  logic [  CLASSES-1:0][NUM_PRIOS-1:0] class_prio_q;
  logic [CFG.ports-1:0][NUM_PRIOS-1:0] pfc_xoff_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_prio_q <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        for (int q = 0; q < NUM_PRIOS; q++) begin
          class_prio_q[c][q] <= lossless_cfg[4*c+3] && (lossless_cfg[4*c+:PRIO_W] == PRIO_W'(q));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfc_xoff_q <= '0;
    end else begin
      for (int p = 0; p < CFG.ports; p++) begin
        for (int q = 0; q < NUM_PRIOS; q++) begin
          logic level;
          level = 1'b0;
          for (int c = 0; c < CLASSES; c++) begin
            level = level || (class_prio_q[c][q] && xoff_next[p*CLASSES+c]);
          end
          pfc_xoff_q[p][q] <= level;
        end
      end
    end
  end

  assign pfc_xoff = pfc_xoff_q;

  // ==========================================================================
  // Express entries
  // ==========================================================================

  logic [CFG.ports-1:0][RES_W-1:0] reserved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      for (int p = 0; p < CFG.ports; p++) begin
        reserved_q[p] <= reserved_q[p]
            + RES_W'(reserve_valid && (reserve_port == PORT_W'(p)))
            - RES_W'(xfree.valid && (xfree.port == PORT_W'(p)));
      end
    end
  end

  assign reserved = reserved_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  function automatic wide_t xport_total(logic [CFG.ports-1:0][COUNT_W-1:0] counts);
    wide_t total;
    total = '0;
    for (int p = 0; p < CFG.ports; p++) total = total + wide_t'(counts[p]);
    return total;
  endfunction

  bqt_adm_shared_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) wide_t'(shared_q) + shared_add >= shared_sub)
  else $error("shared pool underflow");

  bqt_adm_headroom_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
        wide_t'(headroom_q) + headroom_add >= headroom_sub)
  else $error("headroom pool underflow");

  bqt_adm_express_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
        wide_t'(express_q) + express_add >= express_sub)
  else $error("express pool underflow");

  bqt_adm_xport_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
        express_sub != '0 |-> (PORT_W + 1)'(release_xport) < (PORT_W + 1)'(CFG.ports)
        && wide_t'(xport_q[release_xport]) + amount(
      charge_xport == release_xport, express_add[CELLS_W-1:0]
  ) >= express_sub)
  else $error("express port count underflow");

  bqt_adm_xport_sum :
  assert property (@(posedge clk) disable iff (!rst_n) xport_total(xport_q) == wide_t'(express_q))
  else $error("express port counts differ from the express pool");

  bqt_adm_xfree_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
        xfree.valid |-> (PORT_W + 1)'(xfree.port) < (PORT_W + 1)'(CFG.ports)
        && reserved_q[xfree.port] != '0)
  else $error("express entry freed without a reservation");

  bqt_adm_reserve_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
        reserve_valid |-> reserved_q[reserve_port] < RES_W'(CFG.express_depth))
  else $error("express reservation beyond the FIFO depth");

  // Coverage of pool and pair states
  logic [CFG.ports-1:0] express_entries_full;

  always_comb begin
    for (int p = 0; p < CFG.ports; p++) begin
      express_entries_full[p] = reserved_q[p] == RES_W'(CFG.express_depth);
    end
  end

  bqt_adm_cov_headroom_taken :
  cover property (@(posedge clk) disable iff (!rst_n) headroom_q == '0 && headroom_add != '0);

  bqt_adm_cov_headroom_emptied :
  cover property (@(posedge clk) disable iff (!rst_n)
      headroom_q != '0 && wide_t'(headroom_q) + headroom_add == headroom_sub);

  bqt_adm_cov_headroom_beside_shared :
  cover property (@(posedge clk) disable iff (!rst_n) headroom_q != '0 && shared_add != '0);

  bqt_adm_cov_express_emptied :
  cover property (@(posedge clk) disable iff (!rst_n)
      express_q != '0 && wide_t'(express_q) + express_add == express_sub);

  bqt_adm_cov_express_entries_full :
  cover property (@(posedge clk) disable iff (!rst_n) express_entries_full != '0);

  bqt_adm_cov_pair_xoff_set :
  cover property (@(posedge clk) disable iff (!rst_n) (pair_xoff & ~$past(pair_xoff)) != '0);

  bqt_adm_cov_pair_xoff_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) (~pair_xoff & $past(pair_xoff)) != '0);

  bqt_adm_cov_charge_and_release :
  cover property (@(posedge clk) disable iff (!rst_n) charge_cells != '0 && release_valid);
`endif

endmodule
