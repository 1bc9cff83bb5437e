// ============================================================================
// bqt_sched_pick.sv
// Two-level round-robin search from a pointer
// ============================================================================

module bqt_sched_pick #(
    parameter int unsigned COUNT   = 256,
    parameter int unsigned GROUP   = 16,
    parameter int unsigned INDEX_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Candidates, searched every cycle
    input logic [  COUNT-1:0] committed,
    input logic [  COUNT-1:0] eligible,
    input logic [INDEX_W-1:0] committed_ptr,
    input logic [INDEX_W-1:0] excess_ptr,

    // Result one cycle later
    output logic               committed_found,
    output logic [INDEX_W-1:0] committed_index,
    output logic               excess_found,
    output logic [INDEX_W-1:0] excess_index
);

  localparam int unsigned GROUPS = (COUNT + GROUP - 1) / GROUP;
  localparam int unsigned SLOTS = GROUPS * GROUP;
  localparam int unsigned LOW_W = (GROUP > 1) ? $clog2(GROUP) : 1;

  typedef struct packed {
    logic             from_any;
    logic [LOW_W-1:0] from_low;
    logic             any;
    logic [LOW_W-1:0] low;
  } group_t;

  // ==========================================================================
  // Level 1 group results
  // ==========================================================================

  logic   [ SLOTS-1:0] committed_slots;
  logic   [ SLOTS-1:0] eligible_slots;
  logic   [ SLOTS-1:0] committed_from;
  logic   [ SLOTS-1:0] excess_from;

  group_t [GROUPS-1:0] committed_group_d;
  group_t [GROUPS-1:0] committed_group_q;
  group_t [GROUPS-1:0] excess_group_d;
  group_t [GROUPS-1:0] excess_group_q;

  function automatic group_t scan_group(input logic [GROUP-1:0] candidates,
                                        input logic [GROUP-1:0] from);
    group_t result;
    result = '0;
    for (int i = GROUP - 1; i >= 0; i--) begin
      if (candidates[i]) begin
        result.any = 1'b1;
        result.low = LOW_W'(i);
      end
      if (candidates[i] && from[i]) begin
        result.from_any = 1'b1;
        result.from_low = LOW_W'(i);
      end
    end
    return result;
  endfunction

  always_comb begin
    committed_slots = SLOTS'(committed);
    eligible_slots  = SLOTS'(eligible);
    for (int unsigned i = 0; i < SLOTS; i++) begin
      committed_from[i] = (i >= 32'(committed_ptr));
      excess_from[i]    = (i >= 32'(excess_ptr));
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      committed_group_d[g] =
          scan_group(committed_slots[g*GROUP+:GROUP], committed_from[g*GROUP+:GROUP]);
      excess_group_d[g] = scan_group(eligible_slots[g*GROUP+:GROUP], excess_from[g*GROUP+:GROUP]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_group_q <= '0;
      excess_group_q    <= '0;
    end else begin
      committed_group_q <= committed_group_d;
      excess_group_q    <= excess_group_d;
    end
  end

  // ==========================================================================
  // Level 2 first group from the pointer, with wrap
  // ==========================================================================

  function automatic logic [INDEX_W:0] pick_group(input group_t [GROUPS-1:0] groups);
    logic               from_found;
    logic [INDEX_W-1:0] from_index;
    logic               any_found;
    logic [INDEX_W-1:0] any_index;
    from_found = 1'b0;
    from_index = '0;
    any_found  = 1'b0;
    any_index  = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (groups[g].from_any) begin
        from_found = 1'b1;
        from_index = INDEX_W'(g * GROUP + int'(groups[g].from_low));
      end
      if (groups[g].any) begin
        any_found = 1'b1;
        any_index = INDEX_W'(g * GROUP + int'(groups[g].low));
      end
    end
    return {from_found | any_found, from_found ? from_index : any_index};
  endfunction

  assign {committed_found, committed_index} = pick_group(committed_group_q);
  assign {excess_found, excess_index}       = pick_group(excess_group_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (GROUP > 0 && (GROUP & (GROUP - 1)) == 0)
    else $fatal(1, "bqt_sched_pick needs a power-of-two group");
    assert (COUNT <= (1 << INDEX_W))
    else $fatal(1, "bqt_sched_pick index too narrow");
  end

  bqt_sched_pick_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (committed_found -> 32'(committed_index) < COUNT) &&
                   (excess_found -> 32'(excess_index) < COUNT))
  else $error("pick outside the candidate range");

  // Callers pass committed candidates as a subset of the eligible ones
  bqt_sched_pick_committed_subset :
  assert property (@(posedge clk) disable iff (!rst_n) committed_found |-> excess_found)
  else $error("committed candidate without an eligible one");
`endif

endmodule
