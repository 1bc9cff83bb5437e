// ============================================================================
// bqt_cls_buf_check.sv
// Frame buffer and egress tracked-frame checks
// ============================================================================

// The proof reads a clocked assertion of one expression only, so each check
// is written once and expands to that form there and to an implication in
// the simulator.
`ifdef FORMAL
`define BQT_CLS_BUF_CHECK(name, cond, prop) \
  name : assert property (@(posedge clk) !rst_n || !(cond) || (prop));
`else
`define BQT_CLS_BUF_CHECK(name, cond, prop) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (cond) |-> (prop)) \
  else $error("bqt_cls_buf_check: %s failed", `"name`");
`endif

module bqt_cls_buf_check #(
    parameter int unsigned N      = 64,
    parameter int unsigned R      = 16,
    parameter int unsigned M      = 32,
    parameter int unsigned T      = 28,
    parameter int unsigned DATA_W = 512,
    parameter int unsigned KEEP_W = 64,
    parameter int unsigned USER_W = 103,
    parameter bit          WAIT   = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Ingress
    input logic              s_valid,
    input logic              s_ready,
    input logic              s_last,
    input logic [DATA_W-1:0] s_data,
    input logic [KEEP_W-1:0] s_keep,

    // Decisions
    input logic              dec_valid,
    input logic              dec_keep,
    input logic [       7:0] dec_beats,
    input logic [USER_W-1:0] dec_user,

    // Buffer reads and frees
    input logic       rd_valid,
    input logic [7:0] rd_addr,
    input logic       free_valid,
    input logic       free_last,
    input logic [7:0] free_beats,

    // Egress
    input logic              m_valid,
    input logic              m_ready,
    input logic              m_last,
    input logic [DATA_W-1:0] m_data,
    input logic [KEEP_W-1:0] m_keep,
    input logic [USER_W-1:0] m_user,

    // Tracked frame and beat, taken at a SOP
    input logic       pick,
    input logic [7:0] pick_beat,

    // The post-reset sweep is over, so the waits are bounded
    input logic live,

    // The oldest undecided frame ended T cycles ago
    output logic due
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned PTR_W = $clog2(N);
  localparam int unsigned CNT_W = $clog2(N + 1) + 1;
  localparam int unsigned REC_W = $clog2(R + 2) + 1;
  localparam int unsigned AGE_W = $clog2(T + 2);
  localparam int unsigned H = (M < N - R + 1) ? M : N - R + 1;
  localparam int unsigned WAIT_W = $clog2(H + 3);

  function automatic logic [PTR_W-1:0] ring_add(logic [PTR_W-1:0] ptr, logic [7:0] step);
    logic [PTR_W+8:0] sum;
    sum = (PTR_W + 9)'(ptr) + (PTR_W + 9)'(step);
    if (sum >= (PTR_W + 9)'(N)) sum = sum - (PTR_W + 9)'(N);
    return PTR_W'(sum);
  endfunction

  function automatic logic [CNT_W-1:0] ring_distance(logic [PTR_W-1:0] from, logic [PTR_W-1:0] to);
    return (to >= from) ? CNT_W'(to) - CNT_W'(from) : CNT_W'(to) + CNT_W'(N) - CNT_W'(from);
  endfunction

  // ==========================================================================
  // Events
  // ==========================================================================

  logic             open_q;
  logic [      7:0] index_q;
  logic             s_take;
  logic             sop;
  logic             eop;
  logic             written;
  logic             m_take;
  logic             m_end;
  logic             record_free;

  assign s_take      = s_valid && s_ready;
  assign sop         = s_take && !open_q;
  assign eop         = s_take && s_last;
  assign written     = s_take && index_q < 8'(M);
  assign m_take      = m_valid && m_ready;
  assign m_end       = m_take && m_last;
  assign record_free = free_valid && free_last;

  // ==========================================================================
  // Ring, records and frames in flight
  // ==========================================================================

  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] free_ptr_q;
  logic [CNT_W-1:0] open_beats_q;
  logic [CNT_W-1:0] done_q;
  logic [CNT_W-1:0] used;
  logic [REC_W-1:0] records_q;
  logic [REC_W-1:0] complete_q;
  logic [REC_W-1:0] undecided_q;
  logic [REC_W-1:0] owed_q;
  logic [CNT_W-1:0] freed;

  assign used  = done_q + open_beats_q;
  assign freed = free_valid ? CNT_W'(free_beats) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= 1'b0;
      index_q      <= '0;
      wr_ptr_q     <= '0;
      free_ptr_q   <= '0;
      open_beats_q <= '0;
      done_q       <= '0;
      records_q    <= '0;
      complete_q   <= '0;
      undecided_q  <= '0;
      owed_q       <= '0;
    end else begin
      if (s_take) begin
        open_q  <= !s_last;
        index_q <= s_last ? '0 : (index_q < 8'(M) ? index_q + 1'b1 : index_q);
      end
      if (written) begin
        wr_ptr_q <= ring_add(wr_ptr_q, 8'd1);
      end
      if (free_valid) begin
        free_ptr_q <= ring_add(free_ptr_q, free_beats);
      end
      open_beats_q <= eop ? '0 : open_beats_q + CNT_W'(written);
      done_q       <= done_q + (eop ? open_beats_q + CNT_W'(written) : '0) - freed;
      records_q    <= records_q + REC_W'(sop) - REC_W'(record_free);
      complete_q   <= complete_q + REC_W'(eop) - REC_W'(record_free);
      undecided_q  <= undecided_q + REC_W'(eop) - REC_W'(dec_valid);
      owed_q       <= owed_q + REC_W'(dec_valid && dec_keep) - REC_W'(m_end);
    end
  end

  // No beat is written into a slot in use, and no record is taken twice
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_write_space, written, used < CNT_W'(N))
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_sop_record, sop, records_q < REC_W'(R))

  // Frees hand back beats of complete frames not yet freed, in ring order
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_free_owned, free_valid,
                     free_beats != '0 && CNT_W'(free_beats) <= done_q && complete_q != '0)

  // Reads stay inside the complete frames not yet freed
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_read_owned, rd_valid,
                     int'(rd_addr) < N && ring_distance(free_ptr_q, PTR_W'(rd_addr)) < done_q)

  // A decision needs an ended frame, and a beat on m_axis a kept one
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_decision_frame, dec_valid, undecided_q != '0)
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_output_owed, m_valid, owed_q != '0)

  // ==========================================================================
  // Tracked frame
  // ==========================================================================

  logic              track_q;
  logic              arriving_q;
  logic              decided_q;
  logic              kept_q;
  logic              sent_q;
  logic              released_q;
  logic [       7:0] beat_q;
  logic              have_beat_q;
  logic              beat_live_q;
  logic              beat_read_q;
  logic [ PTR_W-1:0] slot_q;
  logic [DATA_W-1:0] data_q;
  logic [KEEP_W-1:0] keep_q;
  logic [USER_W-1:0] user_q;
  logic [ CNT_W-1:0] beats_q;
  logic [ CNT_W-1:0] freed_q;
  logic [ REC_W-1:0] decide_ahead_q;
  logic [ REC_W-1:0] send_ahead_q;
  logic [ REC_W-1:0] free_ahead_q;
  logic [       7:0] out_index_q;

  logic              start;
  logic              own_beat;
  logic              hit;
  logic              own_decision;
  logic              sending;
  logic              own_output;
  logic              own_free;
  logic              beat_freed;
  logic [ CNT_W-1:0] freed_next;

  assign start        = sop && pick && !track_q;
  assign own_beat     = s_take && (start || (track_q && arriving_q));
  assign hit          = own_beat && written && index_q == (start ? pick_beat : beat_q);
  assign own_decision = track_q && !decided_q && dec_valid && decide_ahead_q == '0;
  assign sending      = track_q && !sent_q && send_ahead_q == '0;
  assign own_output   = sending && m_take;
  assign own_free     = track_q && !released_q && free_valid && free_ahead_q == '0;
  assign beat_freed   = track_q && free_valid && beat_live_q &&
      ring_distance(free_ptr_q, slot_q) < CNT_W'(free_beats);
  assign freed_next   = freed_q + CNT_W'(free_beats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= 1'b0;
    end else if (start) begin
      track_q <= 1'b1;
    end else if (track_q && sent_q && released_q) begin
      track_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      // The counts of the frames ahead are taken net of this cycle's
      // events, which all belong to them
      arriving_q     <= !s_last;
      decided_q      <= 1'b0;
      sent_q         <= 1'b0;
      released_q     <= 1'b0;
      beat_q         <= pick_beat;
      beat_read_q    <= 1'b0;
      beats_q        <= CNT_W'(written);
      freed_q        <= '0;
      out_index_q    <= '0;
      decide_ahead_q <= undecided_q - REC_W'(dec_valid);
      send_ahead_q   <= owed_q + REC_W'(dec_valid && dec_keep) - REC_W'(m_end);
      free_ahead_q   <= complete_q - REC_W'(record_free);
      have_beat_q    <= hit;
      beat_live_q    <= hit;
    end else if (track_q) begin
      if (own_beat) begin
        arriving_q <= !s_last;
        beats_q    <= beats_q + CNT_W'(written);
      end
      if (hit) begin
        have_beat_q <= 1'b1;
        beat_live_q <= 1'b1;
      end else if (beat_freed) begin
        beat_live_q <= 1'b0;
      end

      if (dec_valid && decide_ahead_q != '0) begin
        decide_ahead_q <= decide_ahead_q - 1'b1;
      end
      if (own_decision) begin
        decided_q <= 1'b1;
        kept_q    <= dec_keep;
        user_q    <= dec_user;
        sent_q    <= !dec_keep;
      end

      if (own_output) begin
        out_index_q <= out_index_q + 1'b1;
        sent_q      <= m_last;
      end else if (!sent_q) begin
        send_ahead_q <= send_ahead_q + REC_W'(dec_valid && dec_keep && decide_ahead_q != '0) -
            REC_W'(m_end);
      end

      if (record_free && free_ahead_q != '0) begin
        free_ahead_q <= free_ahead_q - 1'b1;
      end
      if (own_free) begin
        freed_q    <= freed_next;
        released_q <= free_last;
      end

      if (rd_valid && beat_live_q && PTR_W'(rd_addr) == slot_q) begin
        beat_read_q <= 1'b1;
      end
    end
    if (hit) begin
      slot_q <= wr_ptr_q;
      data_q <= s_data;
      keep_q <= s_keep;
    end
  end

  // The tracked frame's decision follows its last beat and carries its beats
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_decision_ended, own_decision, !arriving_q)
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_decision_beats, own_decision, CNT_W'(dec_beats) == beats_q)

  // Once every kept frame ahead has left, the next beat out is the tracked
  // frame's, which must be decided and kept
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_output_order, sending && m_valid, decided_q && kept_q)

  // Its beats leave in order with their tuser, last, data and tkeep
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_output_last, own_output,
                     m_last == (CNT_W'(out_index_q) + 1'b1 == beats_q))
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_output_user, own_output, m_user == user_q)
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_output_data, own_output && have_beat_q && out_index_q == beat_q,
                     m_data == data_q && m_keep == keep_q)

  // Its frees follow those of the frames ahead, add up to its beats and end
  // with last
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_free_count, own_free,
                     !arriving_q && freed_next <= beats_q && free_last == (freed_next == beats_q))

  // The tracked beat's slot is freed by its own frame only, once decided,
  // and after its read when the frame is kept. It is read only as a beat of
  // a decided, kept frame.
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_slot_owner, beat_freed,
                     free_ahead_q == '0 && decided_q && (!kept_q || beat_read_q))
  `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_slot_read,
                     track_q && rd_valid && beat_live_q && PTR_W'(rd_addr) == slot_q,
                     decided_q && kept_q)

  // ==========================================================================
  // Waits
  // ==========================================================================

  if (WAIT) begin : g_wait

    logic [AGE_W-1:0] age_q     [R+1];
    logic             in_time_q;
    logic             late;
    logic             ready_always_q;
    logic [      1:0] ready_run_q;
    logic [WAIT_W-1:0] sop_wait_q;
    logic             sop_ready_q;
    logic             offered;
    logic             refused;
    logic             ready_since;

    // Cycles since the last beat of each undecided frame, oldest first
    assign late = undecided_q != '0 && int'(age_q[0]) > T;
    assign due  = undecided_q != '0 && int'(age_q[0]) >= T;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i <= R; i++) age_q[i] <= '0;
      end else begin
        for (int i = 0; i <= R; i++) begin
          logic [AGE_W-1:0] value;
          value = (dec_valid && i < R) ? age_q[i+1] : age_q[i];
          if (int'(value) <= T) value = value + 1'b1;
          if (eop && REC_W'(i) == undecided_q - REC_W'(dec_valid)) value = AGE_W'(1);
          age_q[i] <= value;
        end
      end
    end

    assign offered     = live && s_valid && !open_q;
    assign refused     = offered && !s_ready;
    assign ready_since = m_ready && (sop_wait_q == '0 || sop_ready_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_time_q      <= 1'b1;
        ready_always_q <= 1'b1;
        ready_run_q    <= '0;
        sop_wait_q     <= '0;
        sop_ready_q    <= 1'b1;
      end else begin
        in_time_q      <= in_time_q && !late;
        ready_always_q <= ready_always_q && m_ready;
        ready_run_q    <= !m_ready ? '0 : (ready_run_q == 2'd3 ? ready_run_q : ready_run_q + 1'b1);
        if (refused) begin
          sop_wait_q  <= (sop_wait_q == '1) ? sop_wait_q : sop_wait_q + 1'b1;
          sop_ready_q <= ready_since;
        end else begin
          sop_wait_q  <= '0;
          sop_ready_q <= 1'b1;
        end
      end
    end

    // While every decision comes within T cycles of its last beat: with
    // m_axis_tready always high the buffer holds at most M + T + 1 beats,
    // after three cycles of it the buffer is not full, and from its offer
    // on a SOP waits at most H + 2 cycles
    `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_peak, in_time_q && !late && ready_always_q,
                       used <= CNT_W'(M + T + 1))
    `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_full_wait, in_time_q && !late && ready_run_q == 2'd3,
                       used < CNT_W'(N))
    `BQT_CLS_BUF_CHECK(bqt_cls_buf_check_sop_wait, in_time_q && !late && refused && ready_since,
                       int'(sop_wait_q) < H + 2)

  end else begin : g_no_wait
    assign due = 1'b0;
  end

endmodule

`undef BQT_CLS_BUF_CHECK
