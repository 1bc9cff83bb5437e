// ============================================================================
// bqt_sched_pick.sv
// Two-level round-robin search from a pointer
// ============================================================================

module bqt_sched_pick #(
    parameter int unsigned COUNT   = 256,
    parameter int unsigned GROUP   = 16,
    parameter int unsigned INDEX_W = 8,
    parameter int unsigned DATA_W  = 1
) (
    input logic clk,
    input logic rst_n,

    // Candidates, searched every cycle
    input logic [COUNT-1:0] committed,
    input logic [COUNT-1:0] eligible,
    input logic [COUNT-1:0] waiting,
    input logic [INDEX_W-1:0] committed_ptr,
    input logic [INDEX_W-1:0] excess_ptr,
    input logic [COUNT-1:0][DATA_W-1:0] data,

    // Result one cycle later
    output logic               committed_found,
    output logic [INDEX_W-1:0] committed_index,
    output logic               waiting_found,
    output logic [INDEX_W-1:0] waiting_index,
    output logic               excess_found,
    output logic [INDEX_W-1:0] excess_index,
    output logic [ DATA_W-1:0] committed_data,
    output logic [ DATA_W-1:0] waiting_data,
    output logic [ DATA_W-1:0] excess_data
);

  localparam int unsigned GROUPS = (COUNT + GROUP - 1) / GROUP;
  localparam int unsigned SLOTS = GROUPS * GROUP;
  localparam int unsigned LOW_W = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int unsigned SHIFT = (GROUP > 1) ? $clog2(GROUP) : 0;

  typedef struct packed {
    logic              from_any;
    logic [LOW_W-1:0]  from_low;
    logic [DATA_W-1:0] from_data;
    logic              any;
    logic [LOW_W-1:0]  low;
    logic [DATA_W-1:0] data;
  } group_t;

  // ==========================================================================
  // Level 1 group results
  // ==========================================================================

  // Each group also registers the data of its three winners, so that the
  // second level selects among groups only and no full-width select follows
  // the pick.
  logic   [ SLOTS-1:0]             committed_slots;
  logic   [ SLOTS-1:0]             eligible_slots;
  logic   [ SLOTS-1:0]             waiting_slots;
  logic   [ SLOTS-1:0][DATA_W-1:0] data_slots;
  logic   [ SLOTS-1:0]             committed_from;
  logic   [ SLOTS-1:0]             excess_from;
  group_t [GROUPS-1:0]             committed_group_d;
  group_t [GROUPS-1:0]             committed_group_q;
  group_t [GROUPS-1:0]             waiting_group_d;
  group_t [GROUPS-1:0]             waiting_group_q;
  group_t [GROUPS-1:0]             excess_group_d;
  group_t [GROUPS-1:0]             excess_group_q;

  function automatic group_t scan_group(input logic [GROUP-1:0] candidates,
                                        input logic [GROUP-1:0] from,
                                        input logic [GROUP-1:0][DATA_W-1:0] values);
    group_t result;
    result = '0;
    for (int i = GROUP - 1; i >= 0; i--) begin
      if (candidates[i]) begin
        result.any  = 1'b1;
        result.low  = LOW_W'(i);
        result.data = values[i];
      end
      if (candidates[i] && from[i]) begin
        result.from_any  = 1'b1;
        result.from_low  = LOW_W'(i);
        result.from_data = values[i];
      end
    end
    return result;
  endfunction

  // The pointer is decoded by group and by lane, so that no pointer bit
  // drives a compare in every slot. It comes from a table read late in the
  // cycle.
  function automatic logic [SLOTS-1:0] at_or_after(input logic [INDEX_W-1:0] index);
    logic [INDEX_W-1:0] high;
    logic [INDEX_W-1:0] lane;
    logic [ GROUPS-1:0] group_after;
    logic [ GROUPS-1:0] group_at;
    logic [  GROUP-1:0] lane_from;
    logic [  SLOTS-1:0] mask;
    high = index >> SHIFT;
    lane = index & INDEX_W'(GROUP - 1);
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_after[g] = INDEX_W'(g) > high;
      group_at[g]    = INDEX_W'(g) == high;
    end
    for (int unsigned l = 0; l < GROUP; l++) begin
      lane_from[l] = INDEX_W'(l) >= lane;
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned l = 0; l < GROUP; l++) begin
        mask[g*GROUP+l] = group_after[g] || (group_at[g] && lane_from[l]);
      end
    end
    return mask;
  endfunction

  always_comb begin
    committed_slots = SLOTS'(committed);
    eligible_slots  = SLOTS'(eligible);
    waiting_slots   = SLOTS'(eligible & waiting);
    data_slots      = '0;
    for (int unsigned i = 0; i < COUNT; i++) begin
      data_slots[i] = data[i];
    end
    committed_from = at_or_after(committed_ptr);
    excess_from    = at_or_after(excess_ptr);
    for (int unsigned g = 0; g < GROUPS; g++) begin
      committed_group_d[g] = scan_group(committed_slots[g*GROUP+:GROUP],
                                        committed_from[g*GROUP+:GROUP], data_slots[g*GROUP+:GROUP]);
      waiting_group_d[g] = scan_group(waiting_slots[g*GROUP+:GROUP], excess_from[g*GROUP+:GROUP],
                                      data_slots[g*GROUP+:GROUP]);
      excess_group_d[g] = scan_group(eligible_slots[g*GROUP+:GROUP], excess_from[g*GROUP+:GROUP],
                                     data_slots[g*GROUP+:GROUP]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_group_q <= '0;
      waiting_group_q   <= '0;
      excess_group_q    <= '0;
    end else begin
      committed_group_q <= committed_group_d;
      waiting_group_q   <= waiting_group_d;
      excess_group_q    <= excess_group_d;
    end
  end

  // ==========================================================================
  // Level 2 first group from the pointer, with wrap
  // ==========================================================================

  function automatic logic [INDEX_W+DATA_W:0] pick_group(input group_t [GROUPS-1:0] groups);
    logic               from_found;
    logic [INDEX_W-1:0] from_index;
    logic [ DATA_W-1:0] from_data;
    logic               any_found;
    logic [INDEX_W-1:0] any_index;
    logic [ DATA_W-1:0] any_data;
    from_found = 1'b0;
    from_index = '0;
    from_data  = '0;
    any_found  = 1'b0;
    any_index  = '0;
    any_data   = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (groups[g].from_any) begin
        from_found = 1'b1;
        from_index = INDEX_W'(g * GROUP + int'(groups[g].from_low));
        from_data  = groups[g].from_data;
      end
      if (groups[g].any) begin
        any_found = 1'b1;
        any_index = INDEX_W'(g * GROUP + int'(groups[g].low));
        any_data  = groups[g].data;
      end
    end
    return {
      from_found | any_found, from_found ? from_index : any_index, from_found ? from_data : any_data
    };
  endfunction

  assign {committed_found, committed_index, committed_data} = pick_group(committed_group_q);
  assign {waiting_found, waiting_index, waiting_data}       = pick_group(waiting_group_q);
  assign {excess_found, excess_index, excess_data}          = pick_group(excess_group_q);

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
                   (waiting_found -> 32'(waiting_index) < COUNT) &&
                   (excess_found -> 32'(excess_index) < COUNT))
  else $error("pick outside the candidate range");

  // Callers pass committed candidates as a subset of the eligible ones
  bqt_sched_pick_committed_subset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (committed_found || waiting_found) |-> excess_found)
  else $error("committed or waiting candidate without an eligible one");
`endif

endmodule
