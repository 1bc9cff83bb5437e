// ============================================================================
// bqt_sched_owed.sv
// Owed DWRR turns of one scheduler level
// ============================================================================

module bqt_sched_owed #(
    parameter int unsigned COUNT   = 256,
    parameter int unsigned INDEX_W = 8,
    // Cycles from the parent's search to the marks of the same decision
    parameter int unsigned SEARCH_LEAD = 5
) (
    input logic clk,
    input logic rst_n,

    // Turn of the commit in C2
    input logic               mark,
    input logic [INDEX_W-1:0] mark_from,
    input logic [INDEX_W-1:0] mark_first,
    input logic [INDEX_W-1:0] mark_last,
    input logic [INDEX_W-1:0] child,
    input logic               turn_end,
    input logic               out_of_turn,
    input logic               empty,

    // Children searched for the parent in this cycle, with their work and
    // whether their shaping lets them be served, as the search sees them
    input logic [COUNT-1:0] sample,
    input logic [COUNT-1:0] work,
    input logic [COUNT-1:0] conforms,

    output logic [COUNT-1:0] waiting
);

  // ==========================================================================
  // State at the search
  // ==========================================================================

  // A port has one decision in flight, so the children of its parents are
  // searched once between two commits, and each child's flag holds the state
  // that the search of the committing decision saw
  logic [COUNT-1:0] blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked <= '0;
    end else begin
      for (int unsigned c = 0; c < COUNT; c++) begin
        if (sample[c]) begin
          blocked[c] <= work[c] && !conforms[c];
        end
      end
    end
  end

  // ==========================================================================
  // Registered turn
  // ==========================================================================

  // The marks are made a cycle after the commit, which is still before the
  // parent's next search of the same port
  logic               mark_q;
  logic [INDEX_W-1:0] from_q;
  logic [INDEX_W-1:0] first_q;
  logic [INDEX_W-1:0] last_q;
  logic [INDEX_W-1:0] child_q;
  logic               drop_q;
  logic               empty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q  <= 1'b0;
      from_q  <= '0;
      first_q <= '0;
      last_q  <= '0;
      child_q <= '0;
      drop_q  <= 1'b0;
      empty_q <= 1'b0;
    end else begin
      mark_q  <= mark;
      from_q  <= mark_from;
      first_q <= mark_first;
      last_q  <= mark_last;
      child_q <= child;
      drop_q  <= turn_end && out_of_turn;
      empty_q <= empty;
    end
  end

  // ==========================================================================
  // Counts of owed turns
  // ==========================================================================

  // A child that had work and was shaped out at the search, and that the
  // excess pointer passes over, is owed a turn, up to two, held as
  // waiting and spare. The child served loses its count when it empties and
  // one turn when an out of turn visit ends.
  logic [COUNT-1:0] passed;
  logic [COUNT-1:0] spare;

  always_comb begin
    for (int unsigned c = 0; c < COUNT; c++) begin
      logic after_from;
      logic before_to;
      after_from = INDEX_W'(c) >= from_q;
      before_to = INDEX_W'(c) < child_q;
      passed[c]  = mark_q && INDEX_W'(c) >= first_q && INDEX_W'(c) <= last_q &&
          ((child_q < from_q) ? (after_from || before_to) : (after_from && before_to)) &&
          blocked[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= '0;
      spare   <= '0;
    end else begin
      for (int unsigned c = 0; c < COUNT; c++) begin
        if (passed[c]) begin
          waiting[c] <= 1'b1;
          spare[c]   <= waiting[c];
        end else if (child_q == INDEX_W'(c)) begin
          if (empty_q) begin
            waiting[c] <= 1'b0;
            spare[c]   <= 1'b0;
          end else if (drop_q) begin
            waiting[c] <= spare[c];
            spare[c]   <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (COUNT <= 2 ** INDEX_W)
    else $fatal(1, "bqt_sched_owed index too narrow");
    assert (SEARCH_LEAD >= 2)
    else $fatal(1, "bqt_sched_owed search lead too short");
  end

  bqt_sched_owed_spare_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (spare & ~waiting) == '0)
  else $error("child owed a second turn without the first");

  // Every child marked was searched by the marking decision and by no other
  // search since
  logic [SEARCH_LEAD:1][COUNT-1:0] sample_history;
  logic [COUNT-1:0] searched_since;

  always_ff @(posedge clk) begin
    sample_history[1] <= sample;
    for (int unsigned k = 2; k <= SEARCH_LEAD; k++) begin
      sample_history[k] <= sample_history[k-1];
    end
  end

  always_comb begin
    searched_since = '0;
    for (int unsigned k = 1; k < SEARCH_LEAD; k++) begin
      searched_since |= sample_history[k];
    end
  end

  bqt_sched_owed_marks_own_search :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (passed & ~(sample_history[SEARCH_LEAD] & ~searched_since)) == '0)
  else $error("child marked from a flag that the marking decision did not write");

  bqt_sched_owed_cov_spare :
  cover property (@(posedge clk) disable iff (!rst_n) (spare & waiting) != '0);
`endif

endmodule
