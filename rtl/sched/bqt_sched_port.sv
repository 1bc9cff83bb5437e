// ============================================================================
// bqt_sched_port.sv
// Port stage, descriptor room and in-flight ports
// ============================================================================

module bqt_sched_port
  import bqt_pkg::*;
  import bqt_sched_pkg::*;
#(
    parameter bqt_cfg_t CFG        = BQT_CFG_FULL,
    parameter type      desc_pop_t = bqt_desc_pop_t
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Port state
    input logic      [CFG.ports-1:0]                port_enable,
    input logic      [CFG.ports-1:0]                port_cir_ok,
    input logic      [CFG.ports-1:0]                port_pir_ok,
    input logic      [CFG.ports-1:0][NUM_PRIOS-1:0] pfc_pause,
    input logic      [CFG.ports-1:0][NUM_PRIOS-1:0] port_work,
    input desc_pop_t                                desc_pop,

    // Commit
    input logic              issue_valid,
    input logic [PORT_W-1:0] issue_port,
    input logic [PRIO_W-1:0] issue_prio,
    input logic              done_valid,
    input logic [PORT_W-1:0] done_port,

    // Decision start and per-priority masks
    output port_dec_t                                port_dec,
    output logic      [CFG.ports-1:0][NUM_PRIOS-1:0] port_room,
    output logic      [CFG.ports-1:0][NUM_PRIOS-1:0] port_mask
);

  localparam int unsigned PIDX_W = index_width(CFG.ports);
  localparam int unsigned DESC_COUNT_W = $clog2(CFG.desc_depth + 1);
  localparam logic [DESC_COUNT_W-1:0] DESC_DEPTH = DESC_COUNT_W'(CFG.desc_depth);

  // ==========================================================================
  // Descriptor counts
  // ==========================================================================

  logic [CFG.ports-1:0][NUM_PRIOS-1:0][DESC_COUNT_W-1:0] desc_count;
  logic [CFG.ports-1:0][NUM_PRIOS-1:0]                   issue_hit;
  logic [CFG.ports-1:0][NUM_PRIOS-1:0]                   return_hit;

  always_comb begin
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      for (int unsigned c = 0; c < NUM_PRIOS; c++) begin
        issue_hit[p][c] = issue_valid && issue_port == PORT_W'(p) && issue_prio == PRIO_W'(c);
        return_hit[p][c] = desc_pop.valid && desc_pop.port == PORT_W'(p) &&
            desc_pop.prio == PRIO_W'(c);
        port_room[p][c] = desc_count[p][c] < DESC_DEPTH;
      end
    end
    port_mask = ~pfc_pause & port_room;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_count <= '0;
    end else begin
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        for (int unsigned c = 0; c < NUM_PRIOS; c++) begin
          if (issue_hit[p][c] && !return_hit[p][c]) begin
            desc_count[p][c] <= desc_count[p][c] + 1'b1;
          end else if (return_hit[p][c] && !issue_hit[p][c]) begin
            desc_count[p][c] <= desc_count[p][c] - 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Ready ports
  // ==========================================================================

  logic [CFG.ports-1:0] in_flight;
  logic [CFG.ports-1:0] ready;
  logic [CFG.ports-1:0] committed;

  always_comb begin
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      ready[p] = init_done && port_enable[p] && port_pir_ok[p] && !in_flight[p] &&
          (port_work[p] & port_mask[p]) != '0;
    end
    committed = ready & port_cir_ok;
  end

  // ==========================================================================
  // Round-robin pick, one per slot
  // ==========================================================================

  logic              pick_slot;
  logic [PIDX_W-1:0] committed_ptr;
  logic [PIDX_W-1:0] ready_ptr;
  logic              committed_found;
  logic [PIDX_W-1:0] committed_index;
  logic              ready_found;
  logic [PIDX_W-1:0] ready_index;
  logic              pick_valid;
  logic [PIDX_W-1:0] pick_index;

  function automatic logic [PIDX_W:0] round_robin(input logic [CFG.ports-1:0] request,
                                                  input logic [PIDX_W-1:0] ptr);
    logic              from_found;
    logic [PIDX_W-1:0] from_index;
    logic              any_found;
    logic [PIDX_W-1:0] any_index;
    from_found = 1'b0;
    from_index = '0;
    any_found  = 1'b0;
    any_index  = '0;
    for (int p = int'(CFG.ports) - 1; p >= 0; p--) begin
      if (request[p]) begin
        any_found = 1'b1;
        any_index = PIDX_W'(p);
        if (p >= int'(ptr)) begin
          from_found = 1'b1;
          from_index = PIDX_W'(p);
        end
      end
    end
    return {any_found, from_found ? from_index : any_index};
  endfunction

  assign {committed_found, committed_index} = round_robin(committed, committed_ptr);
  assign {ready_found, ready_index}         = round_robin(ready, ready_ptr);

  assign pick_valid                         = pick_slot && ready_found;
  assign pick_index                         = committed_found ? committed_index : ready_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_slot     <= 1'b0;
      committed_ptr <= '0;
      ready_ptr     <= '0;
      port_dec      <= '0;
    end else begin
      pick_slot          <= !pick_slot;
      port_dec.valid     <= pick_valid;
      port_dec.port      <= PORT_W'(pick_index);
      port_dec.committed <= committed_found;
      if (pick_valid && committed_found) begin
        committed_ptr <= committed_index + 1'b1;
      end else if (pick_valid) begin
        ready_ptr <= ready_index + 1'b1;
      end
    end
  end

  // ==========================================================================
  // In-flight ports
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        if (pick_valid && pick_index == PIDX_W'(p)) begin
          in_flight[p] <= 1'b1;
        end else if (done_valid && done_port == PORT_W'(p)) begin
          in_flight[p] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic count_over_depth;
  logic return_unknown;

  always_comb begin
    count_over_depth = 1'b0;
    return_unknown   = 1'b0;
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      for (int unsigned c = 0; c < NUM_PRIOS; c++) begin
        count_over_depth |= desc_count[p][c] > DESC_DEPTH;
        return_unknown |= return_hit[p][c] && desc_count[p][c] == '0 && !issue_hit[p][c];
      end
    end
  end

  bqt_sched_one_decision_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) port_dec.valid |=> !port_dec.valid)
  else $error("two decisions started in one slot");

  bqt_sched_desc_count_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) !count_over_depth)
  else $error("descriptor count above depth");

  bqt_sched_desc_pop_issued :
  assert property (@(posedge clk) disable iff (!rst_n) !return_unknown)
  else $error("descriptor returned that was never issued");

  bqt_sched_issue_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_valid |-> port_room[PIDX_W'(issue_port)][issue_prio])
  else $error("descriptor issued without room");

  bqt_sched_port_single_flight :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !in_flight[pick_index])
  else $error("second decision started for a port with one in flight");

  bqt_sched_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> in_flight[PIDX_W'(done_port)])
  else $error("decision finished for a port with none in flight");

  for (genvar p = 0; p < CFG.ports; p++) begin : g_flight
    bqt_sched_port_loop_closes :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        in_flight[p]
    ) |-> ##[1:8] !in_flight[p])
    else $error("port decision stayed in flight past eight cycles");
  end
`endif

endmodule
