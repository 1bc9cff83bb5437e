// ============================================================================
// bqt_cls_buf_formal.sv
// Frame buffer and egress proof harness
// ============================================================================

module bqt_cls_buf_formal
  import bqt_pkg::DATA_W;
  import bqt_pkg::KEEP_W;
  import bqt_pkg::TUSER_IN_W;
  import bqt_pkg::PORT_W;
  import bqt_cls_pkg::*;
#(
    parameter int unsigned N            = 8,
    parameter int unsigned R            = 4,
    parameter int unsigned M            = 3,
    parameter int unsigned T            = 3,
    parameter bit          WAIT         = 1'b0,
    parameter int unsigned DATA_CHECK_W = 2,
    parameter int unsigned USER_CHECK_W = 2
) (
    input logic clk,

    // Ingress, with tkeep given as a byte count and a hole at byte 0
    input logic                   s_axis_tvalid,
    input logic [     DATA_W-1:0] s_axis_tdata,
    input logic [            6:0] s_axis_bytes,
    input logic                   s_axis_hole,
    input logic                   s_axis_tlast,
    input logic [CLS_TUSER_W-1:0] s_axis_tuser,

    // Policer stand-in
    input logic decide,
    input logic keep,

    // Egress
    input logic m_axis_tready,

    // Tracked frame
    input logic       pick,
    input logic [7:0] pick_beat
);

  localparam bqt_cls_cfg_t CFG = '{
      ports:           4,
      services:        16,
      flow_sets:       16,
      profiles:        8,
      cos_maps:        4,
      buffer_beats:    N,
      records:         R,
      max_frame_bytes: M * KEEP_W
  };

  // ==========================================================================
  // Reset and input rules
  // ==========================================================================

  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first_q <= 1'b0;
  assign rst_n = !first_q;

  logic                    s_axis_tready;
  logic [      KEEP_W-1:0] s_axis_tkeep;
  logic                    s_held_q;
  logic [      DATA_W-1:0] s_data_q;
  logic [             6:0] s_bytes_q;
  logic                    s_hole_q;
  logic                    s_last_q;
  logic                    s_error_q;
  logic [USER_CHECK_W-1:0] s_stamp_q;

  // tkeep is contiguous from byte 0 over the given bytes, or has byte 0
  // cleared, which the keep rule refuses on any beat
  always_comb begin
    for (int i = 0; i < KEEP_W; i++) s_axis_tkeep[i] = i < int'(s_axis_bytes);
    if (s_axis_hole) s_axis_tkeep[0] = 1'b0;
  end

  // A beat offered stays unchanged until it is accepted
  always_ff @(posedge clk) begin
    s_held_q  <= rst_n && s_axis_tvalid && !s_axis_tready;
    s_data_q  <= s_axis_tdata;
    s_bytes_q <= s_axis_bytes;
    s_hole_q  <= s_axis_hole;
    s_last_q  <= s_axis_tlast;
    s_error_q <= s_axis_tuser[CLS_TUSER_W-1];
    s_stamp_q <= s_axis_tuser[PORT_W+:USER_CHECK_W];
  end

  always_comb begin
    if (s_held_q) begin
      assume (s_axis_tvalid && s_axis_tdata[DATA_CHECK_W-1:0] == s_data_q[DATA_CHECK_W-1:0] &&
              s_axis_bytes == s_bytes_q && s_axis_hole == s_hole_q && s_axis_tlast == s_last_q &&
              s_axis_tuser[CLS_TUSER_W-1] == s_error_q && s_axis_tuser[PORT_W+:USER_CHECK_W] == s_stamp_q);
    end
    assume (int'(pick_beat) < M && int'(s_axis_bytes) <= KEEP_W);
  end

  // ==========================================================================
  // Units
  // ==========================================================================

  logic [TIME_W-1:0] now;
  bqt_cls_hdr_t      hdr;
  bqt_cls_rd_req_t   rd_req;
  bqt_cls_rd_rsp_t   rd_rsp;
  bqt_cls_free_t     frame_free;
  bqt_cls_decision_t decision;

  logic                  m_axis_tvalid;
  logic [    DATA_W-1:0] m_axis_tdata;
  logic [    KEEP_W-1:0] m_axis_tkeep;
  logic                  m_axis_tlast;
  logic [TUSER_IN_W-1:0] m_axis_tuser;

  bqt_cls_buf #(
      .CFG(CFG)
  ) u_buf (
      .core_ready(1'b1),
      .*
  );

  bqt_cls_egress #(
      .CFG(CFG)
  ) u_egress (
      .*
  );

  // ==========================================================================
  // Policer stand-in
  // ==========================================================================

  // Records wait in arrival order and are decided whenever the inputs say,
  // at the latest T cycles after their last beat in the wait task. Frames
  // that section 4.8 of the specification drops before policing are never
  // kept.
  typedef struct packed {
    logic [BEATS_W-1:0]      beats;
    logic [LAST_BYTES_W-1:0] last_bytes;
    logic                    keep_allowed;
    logic [USER_CHECK_W-1:0] user;
  } pending_t;

  localparam int unsigned SLOTS = R + 1;
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);

  pending_t               pending_q[SLOTS];
  logic     [COUNT_W-1:0] pending_count_q;
  pending_t               arriving;
  logic                   pop;
  logic                   due;

  assign arriving.beats        = hdr.frame.beats;
  assign arriving.last_bytes   = hdr.frame.last_bytes;
  assign arriving.keep_allowed = !(hdr.frame.mac_error || hdr.frame.too_long ||
      hdr.frame.keep_error || hdr.frame.runt);
  assign arriving.user         = hdr.frame.timestamp[USER_CHECK_W-1:0];

  logic decided_q;

  assign pop = rst_n && decide && pending_count_q != '0;

  // The wait task decides at most once a slot, as the policer does
  always_ff @(posedge clk) decided_q <= pop;

  always_comb begin
    if (rst_n && due) assume (decide);
    if (WAIT && decided_q) assume (!decide);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_count_q <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (pop) pending_q[i] <= (i + 1 < SLOTS) ? pending_q[i+1] : pending_q[i];
        if (hdr.valid && COUNT_W'(i) == pending_count_q - COUNT_W'(pop)) pending_q[i] <= arriving;
      end
      pending_count_q <= pending_count_q + COUNT_W'(hdr.valid) - COUNT_W'(pop);
    end
  end

  always_comb begin
    decision            = '0;
    decision.valid      = pop;
    decision.keep       = keep && pending_q[0].keep_allowed;
    decision.beats      = pending_q[0].beats;
    decision.last_bytes = pending_q[0].last_bytes;
    decision.tuser      = TUSER_IN_W'(pending_q[0].user);
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  bqt_cls_buf_check #(
      .N     (N),
      .R     (R),
      .M     (M),
      .T     (T),
      .DATA_W(DATA_CHECK_W),
      .KEEP_W(KEEP_W),
      .USER_W(USER_CHECK_W),
      .WAIT  (WAIT)
  ) u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (s_axis_tvalid),
      .s_ready   (s_axis_tready),
      .s_last    (s_axis_tlast),
      .s_data    (s_axis_tdata[DATA_CHECK_W-1:0]),
      .s_keep    (s_axis_tkeep),
      .dec_valid (decision.valid),
      .dec_keep  (decision.keep),
      .dec_beats (decision.beats),
      .dec_user  (decision.tuser[USER_CHECK_W-1:0]),
      .rd_valid  (rd_req.valid),
      .rd_addr   (rd_req.addr),
      .free_valid(frame_free.valid),
      .free_last (frame_free.last),
      .free_beats(frame_free.beats),
      .m_valid   (m_axis_tvalid),
      .m_ready   (m_axis_tready),
      .m_last    (m_axis_tlast),
      .m_data    (m_axis_tdata[DATA_CHECK_W-1:0]),
      .m_keep    (m_axis_tkeep),
      .m_user    (m_axis_tuser[USER_CHECK_W-1:0]),
      .pick      (pick),
      .pick_beat (pick_beat),
      .live      (1'b1),
      .due       (due)
  );

  // ==========================================================================
  // Strengthening invariants
  // ==========================================================================

  // The checks above hold after any traffic only because the units' pointers,
  // counts and queues agree with the checker's own count of the frames. The
  // assertions below state that agreement, so that one step of induction
  // closes. They name the units' internal registers and are proven with the
  // checks.
`define BQT_CLS_BUF_HOLD(name, prop) \
  name : assert property (@(posedge clk) !rst_n || (prop));

  localparam int unsigned PTR_W = $clog2(N);
  localparam int unsigned SUM_W = 8;
  localparam int unsigned QUEUE = R + 1;

  // Fields of an egress queue word, most significant first: keep, beats,
  // last bytes and tuser
  localparam int unsigned USER_AT = 0;
  localparam int unsigned BYTES_AT = TUSER_IN_W;
  localparam int unsigned BEATS_AT = BYTES_AT + LAST_BYTES_W;
  localparam int unsigned KEEP_AT = BEATS_AT + BEATS_W;

  function automatic logic [PTR_W-1:0] ring_add(logic [PTR_W-1:0] ptr, logic [SUM_W-1:0] step);
    return PTR_W'((SUM_W'(ptr) + step) % SUM_W'(N));
  endfunction

  function automatic logic [KEEP_W-1:0] thermometer(logic [LAST_BYTES_W-1:0] bytes);
    logic [KEEP_W-1:0] mask;
    for (int i = 0; i < KEEP_W; i++) mask[i] = i < int'(bytes);
    return mask;
  endfunction

  // Decided frames held by egress, oldest first: the front registers, the
  // queue RAM read in flight, then the queue RAM
  logic                          held_keep     [QUEUE];
  logic [             BEATS_W-1:0] held_count_of [QUEUE];
  logic [        LAST_BYTES_W-1:0] held_bytes    [QUEUE];
  logic [        USER_CHECK_W-1:0] held_user     [QUEUE];
  logic [KEEP_AT:0]                held_word     [QUEUE];
  logic [               SUM_W-1:0] held_count;
  logic [               SUM_W-1:0] held_beats    [QUEUE];
  logic [               SUM_W-1:0] pending_free;
  logic                            pending_last;

  assign held_count   = SUM_W'(u_egress.front_count_q) + SUM_W'(u_egress.ram_pending_q) +
      SUM_W'(u_egress.ram_count_q);
  assign pending_free = frame_free.valid ? SUM_W'(frame_free.beats) : '0;
  assign pending_last = frame_free.valid && frame_free.last;

  always_comb begin
    for (int i = 0; i < QUEUE; i++) begin
      int ram_index;
      ram_index = (int'(u_egress.ram_rd_q) + R + i - int'(u_egress.front_count_q) -
                   int'(u_egress.ram_pending_q)) % R;
      if (i < int'(u_egress.front_count_q)) held_word[i] = u_egress.front_q[i];
      else if (i == int'(u_egress.front_count_q) && u_egress.ram_pending_q) held_word[i] = u_egress.stored;
      else held_word[i] = u_egress.u_queue.g_flops.mem[ram_index];
      held_keep[i]     = held_word[i][KEEP_AT];
      held_count_of[i] = held_word[i][BEATS_AT+:BEATS_W];
      held_bytes[i]    = held_word[i][BYTES_AT+:LAST_BYTES_W];
      held_user[i]     = held_word[i][USER_AT+:USER_CHECK_W];
      held_beats[i]    = SUM_W'(held_count_of[i]);
      if (i == 0 && held_keep[0]) held_beats[i] = SUM_W'(held_count_of[0]) - SUM_W'(u_egress.beat_next_q) + 1'b1;
    end
  end

  // Undecided frames, oldest first: the stand-in's records, then the one
  // that the buffer presents this cycle
  pending_t             undecided     [QUEUE];
  logic     [SUM_W-1:0] undecided_count;

  assign undecided_count = SUM_W'(pending_count_q) + SUM_W'(u_buf.hdr_valid_q);

  always_comb begin
    for (int i = 0; i < QUEUE; i++) begin
      undecided[i] = (i < int'(pending_count_q)) ? pending_q[i] : arriving;
    end
  end

  // Beats and last beats in the output pipeline, oldest first: the output
  // register, the skid entries and the read data
  logic [             3:0] pipe_valid;
  logic                    pipe_last  [4];
  logic [LAST_BYTES_W-1:0] pipe_bytes [4];
  logic [USER_CHECK_W-1:0] pipe_user  [4];
  logic [DATA_CHECK_W-1:0] pipe_data  [4];

  always_comb begin
    pipe_valid[0] = m_axis_tvalid;
    pipe_last[0]  = m_axis_tlast;
    pipe_bytes[0] = '0;
    pipe_user[0]  = m_axis_tuser[USER_CHECK_W-1:0];
    pipe_data[0]  = m_axis_tdata[DATA_CHECK_W-1:0];
    for (int i = 1; i <= 2; i++) begin
      logic entry;
      entry         = (i == 1) ? u_egress.skid_rd_q : !u_egress.skid_rd_q;
      pipe_valid[i] = int'(u_egress.skid_count_q) >= i;
      pipe_last[i]  = u_egress.skid_q[entry].last;
      pipe_bytes[i] = u_egress.skid_q[entry].last_bytes;
      pipe_user[i]  = u_egress.skid_q[entry].tuser[USER_CHECK_W-1:0];
      pipe_data[i]  = u_egress.skid_q[entry].data[DATA_CHECK_W-1:0];
    end
    pipe_valid[3] = u_egress.meta_valid_q;
    pipe_last[3]  = u_egress.meta_last_q;
    pipe_bytes[3] = u_egress.meta_bytes_q;
    pipe_user[3]  = u_egress.meta_user_q[USER_CHECK_W-1:0];
    pipe_data[3]  = rd_rsp.data[DATA_CHECK_W-1:0];
  end

  // Sums over the queues
  logic [SUM_W-1:0] held_beats_total;
  logic [SUM_W-1:0] held_kept;
  logic [SUM_W-1:0] undecided_beats_total;
  logic [SUM_W-1:0] pipe_lasts;

  always_comb begin
    held_beats_total      = pending_free;
    held_kept             = '0;
    undecided_beats_total = '0;
    pipe_lasts            = '0;
    for (int i = 0; i < QUEUE; i++) begin
      if (SUM_W'(i) < held_count) begin
        held_beats_total = held_beats_total + held_beats[i];
        held_kept        = held_kept + SUM_W'(held_keep[i]);
      end
      if (SUM_W'(i) < undecided_count) undecided_beats_total = undecided_beats_total + SUM_W'(undecided[i].beats);
    end
    for (int i = 0; i < 4; i++) pipe_lasts = pipe_lasts + SUM_W'(pipe_valid[i] && pipe_last[i]);
  end

  // Buffer against the checker
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_write_pointer, u_buf.wr_ptr_q == u_check.wr_ptr_q)
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_free_pointer, u_buf.free_ptr_q == u_check.free_ptr_q)
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_used, SUM_W'(u_buf.used_q) == SUM_W'(u_check.used))
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_ring,
                    u_check.wr_ptr_q == ring_add(u_check.free_ptr_q, SUM_W'(u_check.used)) &&
                    int'(u_check.done_q) + int'(u_check.open_beats_q) <= N &&
                    (!frame_free.valid || frame_free.beats != '0 && int'(frame_free.beats) <= M &&
                     (u_egress.meta_valid_q || frame_free.last)))
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_open,
                    u_check.open_q == (u_buf.prior_q != '0) &&
                    SUM_W'(u_check.index_q) == SUM_W'(u_check.open_beats_q) &&
                    int'(u_check.open_beats_q) == ((int'(u_buf.prior_q) < M) ? int'(u_buf.prior_q) : M))
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_records,
                    SUM_W'(u_buf.records_q) == SUM_W'(u_check.records_q) &&
                    SUM_W'(u_check.records_q) == SUM_W'(pending_last) + held_count + undecided_count +
                    SUM_W'(u_check.open_q) &&
                    SUM_W'(u_check.complete_q) + SUM_W'(u_check.open_q) == SUM_W'(u_check.records_q) &&
                    SUM_W'(u_check.undecided_q) == undecided_count && u_check.records_q <= R)
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_beats,
                    SUM_W'(u_check.done_q) == held_beats_total + undecided_beats_total)
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_owed, SUM_W'(u_check.owed_q) == held_kept + pipe_lasts)

  // Egress reads from the oldest beat not yet handed back
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_read_pointer,
                    u_egress.rd_ptr_q == ring_add(u_check.free_ptr_q, pending_free))

  // Egress queue and pipeline shapes
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_queue,
                    u_egress.front_count_q <= 2'd2 && int'(u_egress.ram_count_q) <= R &&
                    int'(u_egress.ram_wr_q) == (int'(u_egress.ram_rd_q) + int'(u_egress.ram_count_q)) % R &&
                    (!u_egress.ram_pending_q || u_egress.front_count_q <= 2'd1) &&
                    (u_egress.ram_count_q == '0 || u_egress.front_count_q != '0 || u_egress.ram_pending_q))
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_pipe,
                    int'(m_axis_tvalid) + int'(u_egress.skid_count_q) + int'(u_egress.meta_valid_q) <= 3 &&
                    u_egress.skid_count_q <= 2'd2 &&
                    u_egress.skid_wr_q == (u_egress.skid_rd_q ^ u_egress.skid_count_q[0]) &&
                    u_buf.rd_valid_q == u_egress.meta_valid_q &&
                    (!u_egress.meta_valid_q || frame_free.valid && frame_free.beats == 8'd1 &&
                     frame_free.last == u_egress.meta_last_q))
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_head,
                    (u_egress.front_count_q != '0 && held_keep[0]) ?
                    u_egress.beat_next_q != '0 && u_egress.beat_next_q <= held_count_of[0] :
                    u_egress.beat_next_q == 8'd1)

  // Beats after the youngest last beat in the pipeline belong to the head
  // frame, which is kept and has been read that far
  logic [2:0] pipe_open;

  always_comb begin
    pipe_open = '0;
    for (int i = 0; i < 4; i++) begin
      if (pipe_valid[i]) pipe_open = pipe_last[i] ? 3'd0 : pipe_open + 1'b1;
    end
  end

  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_pipe_open,
                    pipe_open == '0 || held_count != '0 && held_keep[0] &&
                    int'(pipe_open) < int'(u_egress.beat_next_q))

  // Every record holds between one and M beats, and a kept one its last
  // beat's bytes
  logic records_sane;

  always_comb begin
    records_sane = !u_buf.hdr_valid_q || u_buf.beats_q != '0 && int'(u_buf.beats_q) <= M &&
        (!arriving.keep_allowed || arriving.last_bytes != '0 && int'(arriving.last_bytes) <= KEEP_W);
    for (int i = 0; i < QUEUE; i++) begin
      if (SUM_W'(i) < held_count) begin
        records_sane &= held_count_of[i] != '0 && int'(held_count_of[i]) <= M;
        records_sane &= !held_keep[i] || held_bytes[i] != '0 && int'(held_bytes[i]) <= KEEP_W;
      end
      if (i < int'(pending_count_q)) begin
        records_sane &= pending_q[i].beats != '0 && int'(pending_q[i].beats) <= M;
        records_sane &= !pending_q[i].keep_allowed ||
            pending_q[i].last_bytes != '0 && int'(pending_q[i].last_bytes) <= KEEP_W;
      end
    end
    for (int i = 1; i < 4; i++) begin
      if (pipe_valid[i] && pipe_last[i]) records_sane &= pipe_bytes[i] != '0 &&
          int'(pipe_bytes[i]) <= KEEP_W;
    end
  end

  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_records_sane, records_sane)
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_pending, int'(pending_count_q) <= R)

  // No read meets the write of the same word
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_collide,
                    !(u_buf.write && rd_req.valid && PTR_W'(rd_req.addr) == u_buf.wr_ptr_q) &&
                    !(u_egress.to_ram && u_egress.ram_read && u_egress.ram_wr_q == u_egress.ram_rd_q))

  // ==========================================================================
  // Tracked frame invariants
  // ==========================================================================

  // Where the tracked frame stands: arriving, waiting for its decision at
  // place decide_ahead_q among the undecided, held by egress at place
  // position, or read out and waiting for its last free
  logic             tracking;
  logic             arriving_frame;
  logic             undecided_frame;
  logic             decided_frame;
  logic             own_pending;
  logic             frame_held;
  logic [SUM_W-1:0] position;
  logic             frame_head;
  logic             head_ahead;
  logic [SUM_W-1:0] frame_reads;
  logic [SUM_W-1:0] behind_beats;
  logic [SUM_W-1:0] frame_start;
  logic [SUM_W-1:0] kept_ahead;
  pending_t         waiting_record;

  assign tracking        = u_check.track_q;
  assign arriving_frame  = tracking && u_check.arriving_q;
  assign undecided_frame = tracking && !u_check.arriving_q && !u_check.decided_q;
  assign decided_frame   = tracking && u_check.decided_q;
  assign own_pending     = tracking && !u_check.released_q && u_check.free_ahead_q == '0 && frame_free.valid;
  assign frame_held      = decided_frame && !u_check.released_q &&
      !(u_check.free_ahead_q == '0 && pending_last);
  assign position        = SUM_W'(u_check.free_ahead_q) - SUM_W'(pending_last);
  assign frame_head      = frame_held && position == '0;
  assign head_ahead      = tracking && (!u_check.decided_q || frame_held && position != '0);
  assign waiting_record  = undecided[u_check.decide_ahead_q];

  // Reads of the tracked frame, and beats of the frames behind it
  always_comb begin
    frame_reads = '0;
    if (decided_frame && u_check.kept_q) begin
      if (frame_head) frame_reads = SUM_W'(u_egress.beat_next_q) - 1'b1;
      else if (!frame_held) frame_reads = SUM_W'(u_check.beats_q);
    end
    behind_beats = SUM_W'(u_check.open_beats_q);
    for (int i = 0; i < QUEUE; i++) begin
      if (SUM_W'(i) < undecided_count && (decided_frame || undecided_frame && i > int'(u_check.decide_ahead_q))) begin
        behind_beats = behind_beats + SUM_W'(undecided[i].beats);
      end
    end
    for (int i = 0; i < QUEUE; i++) begin
      if (SUM_W'(i) < held_count && decided_frame && (!frame_held || SUM_W'(i) > position)) begin
        behind_beats = behind_beats + held_beats[i];
      end
    end
    if (arriving_frame) behind_beats = '0;
    frame_start = SUM_W'(N) + SUM_W'(N) + SUM_W'(u_check.wr_ptr_q) - behind_beats - SUM_W'(u_check.beats_q);
    kept_ahead = '0;
    for (int i = 0; i < QUEUE; i++) begin
      if (SUM_W'(i) < held_count && (!decided_frame || frame_held && SUM_W'(i) < position)) begin
        kept_ahead = kept_ahead + SUM_W'(held_keep[i]);
      end
    end
  end

  // Ghost of the output pipeline: whether each beat is the tracked frame's,
  // with its place in the frame, or a beat of a frame ahead of it
  logic             meta_own_q;
  logic             meta_ahead_q;
  logic [      7:0] meta_index_q;
  logic             skid_own_q   [2];
  logic             skid_ahead_q [2];
  logic [      7:0] skid_index_q [2];
  logic             out_own_q;
  logic             out_ahead_q;
  logic [      7:0] out_index_q;

  always_ff @(posedge clk) begin
    logic             skid_own   [2];
    logic             skid_ahead [2];
    logic [      7:0] skid_index [2];
    logic             next_own;
    logic             next_ahead;
    logic [      7:0] next_index;
    skid_own   = skid_own_q;
    skid_ahead = skid_ahead_q;
    skid_index = skid_index_q;
    next_own   = out_own_q;
    next_ahead = out_ahead_q;
    next_index = out_index_q;
    if (u_egress.push_skid) begin
      skid_own[u_egress.skid_wr_q]   = meta_own_q;
      skid_ahead[u_egress.skid_wr_q] = meta_ahead_q;
      skid_index[u_egress.skid_wr_q] = meta_index_q;
    end
    if (u_egress.load_skid) begin
      next_own   = skid_own_q[u_egress.skid_rd_q];
      next_ahead = skid_ahead_q[u_egress.skid_rd_q];
      next_index = skid_index_q[u_egress.skid_rd_q];
    end else if (u_egress.load_arrived) begin
      next_own   = meta_own_q;
      next_ahead = meta_ahead_q;
      next_index = meta_index_q;
    end
    meta_own_q   <= u_egress.read && frame_head;
    meta_ahead_q <= u_check.start || u_egress.read && head_ahead;
    meta_index_q <= u_egress.beat_next_q - 1'b1;
    if (u_check.start) begin
      skid_own   = '{1'b0, 1'b0};
      skid_ahead = '{1'b1, 1'b1};
      next_own   = 1'b0;
      next_ahead = 1'b1;
    end
    skid_own_q   <= skid_own;
    skid_ahead_q <= skid_ahead;
    skid_index_q <= skid_index;
    out_own_q    <= next_own;
    out_ahead_q  <= next_ahead;
    out_index_q  <= next_index;
  end

  logic             pipe_own   [4];
  logic             pipe_ahead [4];
  logic [      7:0] pipe_index [4];
  logic [SUM_W-1:0] own_beats;
  logic [SUM_W-1:0] ahead_lasts;
  logic             pipe_sane;

  always_comb begin
    pipe_own[0]   = out_own_q;
    pipe_ahead[0] = out_ahead_q;
    pipe_index[0] = out_index_q;
    pipe_own[1]   = skid_own_q[u_egress.skid_rd_q];
    pipe_ahead[1] = skid_ahead_q[u_egress.skid_rd_q];
    pipe_index[1] = skid_index_q[u_egress.skid_rd_q];
    pipe_own[2]   = skid_own_q[!u_egress.skid_rd_q];
    pipe_ahead[2] = skid_ahead_q[!u_egress.skid_rd_q];
    pipe_index[2] = skid_index_q[!u_egress.skid_rd_q];
    pipe_own[3]   = meta_own_q;
    pipe_ahead[3] = meta_ahead_q;
    pipe_index[3] = meta_index_q;

    // Beats of frames ahead come first, then the tracked frame's in order,
    // then those of frames behind
    own_beats   = '0;
    ahead_lasts = '0;
    pipe_sane   = 1'b1;
    for (int i = 0; i < 4; i++) begin
      if (pipe_valid[i]) begin
        pipe_sane &= !(pipe_own[i] && pipe_ahead[i]);
        pipe_sane &= pipe_own[i] || pipe_ahead[i] || decided_frame && !frame_held;
        pipe_sane &= !pipe_own[i] || decided_frame && u_check.kept_q;
        for (int j = 0; j < i; j++) begin
          if (pipe_valid[j]) begin
            pipe_sane &= !(pipe_ahead[i] && !pipe_ahead[j]);
            pipe_sane &= !(pipe_own[i] && !pipe_own[j] && !pipe_ahead[j]);
          end
        end
        if (pipe_own[i]) begin
          pipe_sane &= SUM_W'(pipe_index[i]) == SUM_W'(u_check.out_index_q) + own_beats;
          pipe_sane &= pipe_last[i] == (SUM_W'(pipe_index[i]) + 1'b1 == SUM_W'(u_check.beats_q));
          pipe_sane &= pipe_user[i] == u_check.user_q;
          if (pipe_index[i] == u_check.beat_q) begin
            pipe_sane &= pipe_data[i] == u_check.data_q;
            if (i == 0) pipe_sane &= m_axis_tkeep == u_check.keep_q;
            else pipe_sane &= pipe_last[i] ? thermometer(pipe_bytes[i]) == u_check.keep_q :
                u_check.keep_q == '1;
          end
          own_beats = own_beats + 1'b1;
        end
        if (pipe_ahead[i] && pipe_last[i]) ahead_lasts = ahead_lasts + 1'b1;
      end
    end
    // A frame ahead whose last beat is not in the pipeline is still held
    for (int i = 0; i < 4; i++) begin
      if (pipe_valid[i] && pipe_ahead[i] && !pipe_last[i]) begin
        logic closed;
        closed = 1'b0;
        for (int j = i + 1; j < 4; j++) closed |= pipe_valid[j] && pipe_ahead[j] && pipe_last[j];
        pipe_sane &= closed || held_count != '0 && head_ahead && held_keep[0];
      end
    end
  end

  // Buffer word of the tracked beat
  logic [DATA_W-1:0] slot_word;

  assign slot_word = u_buf.u_beats.g_flops.mem[u_check.slot_q];

  // Record and tkeep of the tracked frame wherever it waits
  logic keep_sane;

  always_comb begin
    keep_sane = 1'b1;
    if (arriving_frame && u_check.have_beat_q && u_check.keep_q != '1) keep_sane = u_buf.keep_error_q;
    if (tracking && !u_check.arriving_q && u_check.have_beat_q) begin
      if (undecided_frame && waiting_record.keep_allowed) begin
        keep_sane = (SUM_W'(u_check.beat_q) + 1'b1 == SUM_W'(u_check.beats_q)) ?
            u_check.keep_q == thermometer(waiting_record.last_bytes) : u_check.keep_q == '1;
      end
      if (frame_held && held_keep[position]) begin
        keep_sane = (SUM_W'(u_check.beat_q) + 1'b1 == SUM_W'(u_check.beats_q)) ?
            u_check.keep_q == thermometer(held_bytes[position]) : u_check.keep_q == '1;
      end
    end
  end

  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_track_decide,
                    !tracking || (decided_frame || !u_check.sent_q && !u_check.released_q) &&
                    !(u_check.arriving_q && u_check.decided_q) &&
                    (arriving_frame ? SUM_W'(u_check.decide_ahead_q) == undecided_count :
                     undecided_frame ? SUM_W'(u_check.decide_ahead_q) < undecided_count :
                     u_check.decide_ahead_q == '0))
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_track_free,
                    !tracking ||
                    (arriving_frame ? SUM_W'(u_check.free_ahead_q) == SUM_W'(pending_last) + held_count + undecided_count :
                     undecided_frame ? SUM_W'(u_check.free_ahead_q) == SUM_W'(pending_last) + held_count +
                                       SUM_W'(u_check.decide_ahead_q) :
                     u_check.released_q || !frame_held || position < held_count))
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_track_record,
                    !tracking ||
                    (arriving_frame ? u_check.beats_q == u_check.open_beats_q :
                     u_check.beats_q != '0 && int'(u_check.beats_q) <= M) &&
                    (!undecided_frame || SUM_W'(waiting_record.beats) == SUM_W'(u_check.beats_q)) &&
                    (!frame_held || SUM_W'(held_count_of[position]) == SUM_W'(u_check.beats_q) &&
                     held_keep[position] == u_check.kept_q &&
                     held_user[position] == u_check.user_q) &&
                    (!u_check.decided_q || u_check.kept_q || u_check.sent_q))
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_track_beat,
                    !tracking ||
                    int'(u_check.beat_q) < M &&
                    u_check.have_beat_q == (SUM_W'(u_check.beat_q) < SUM_W'(u_check.beats_q)) &&
                    u_check.beat_live_q == (u_check.have_beat_q &&
                                            SUM_W'(u_check.beat_q) >= SUM_W'(u_check.freed_q)) &&
                    (!u_check.beat_live_q ||
                     u_check.slot_q == ring_add(PTR_W'(frame_start % SUM_W'(N)), SUM_W'(u_check.beat_q)) &&
                     slot_word[DATA_CHECK_W-1:0] == u_check.data_q))
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_track_frees,
                    !tracking ||
                    u_check.freed_q <= u_check.beats_q &&
                    (!u_check.released_q || u_check.freed_q == u_check.beats_q) &&
                    (decided_frame || u_check.freed_q == '0 && !u_check.released_q) &&
                    (!decided_frame || !u_check.kept_q ||
                     SUM_W'(u_check.freed_q) + (own_pending ? SUM_W'(frame_free.beats) : '0) == frame_reads) &&
                    (!decided_frame || u_check.kept_q || u_check.released_q ||
                     (frame_held ? u_check.freed_q == '0 :
                      own_pending && SUM_W'(frame_free.beats) == SUM_W'(u_check.beats_q))) &&
                    (u_check.beat_read_q == (decided_frame && u_check.kept_q && u_check.have_beat_q &&
                                             SUM_W'(u_check.beat_q) < frame_reads)))
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_track_send,
                    !tracking ||
                    SUM_W'(u_check.out_index_q) <= SUM_W'(u_check.beats_q) &&
                    (decided_frame || u_check.out_index_q == '0) &&
                    (u_check.sent_q ? own_beats == '0 && (!u_check.kept_q ||
                                      SUM_W'(u_check.out_index_q) == SUM_W'(u_check.beats_q) &&
                                      !frame_held) :
                     SUM_W'(u_check.send_ahead_q) == kept_ahead + ahead_lasts &&
                     (!decided_frame || !u_check.kept_q || u_check.out_index_q < u_check.beats_q) &&
                     SUM_W'(u_check.out_index_q) + own_beats == frame_reads))
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_track_pipe, !tracking || pipe_sane)
  `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_track_keep, !tracking || keep_sane)

  // ==========================================================================
  // Wait invariants
  // ==========================================================================

  if (WAIT) begin : g_wait_invariants

    // Beats written since each undecided frame's last beat, at most one a
    // cycle, and the ages behind the oldest no older than it
    logic wait_sane;

    always_comb begin
      logic [SUM_W-1:0] since;
      wait_sane = 1'b1;
      since     = SUM_W'(u_check.open_beats_q);
      for (int i = QUEUE - 1; i >= 0; i--) begin
        if (SUM_W'(i) < undecided_count) begin
          if (int'(u_check.g_wait.age_q[i]) <= T) wait_sane &= since <= SUM_W'(u_check.g_wait.age_q[i]);
          wait_sane &= u_check.g_wait.age_q[i] != '0;
          if (i > 0) wait_sane &= u_check.g_wait.age_q[i] <= u_check.g_wait.age_q[i-1];
          since = since + SUM_W'(undecided[i].beats);
        end
      end
    end

    `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_wait_ages, wait_sane)
    `BQT_CLS_BUF_HOLD(bqt_cls_buf_formal_wait_drained,
                      (!u_check.g_wait.ready_always_q || u_egress.skid_count_q == '0) &&
                      (u_egress.skid_count_q == '0 || m_axis_tvalid) &&
                      (u_check.g_wait.ready_run_q == '0 ||
                       int'(m_axis_tvalid) + int'(u_egress.skid_count_q) + int'(u_egress.meta_valid_q) <= 2) &&
                      (u_check.g_wait.ready_run_q < 2'd2 || u_egress.skid_count_q <= 2'd1) &&
                      (u_check.g_wait.sop_wait_q == '0 || !u_check.g_wait.sop_ready_q ||
                       int'(u_check.g_wait.ready_run_q) >= ((int'(u_check.g_wait.sop_wait_q) < 3) ?
                                                            int'(u_check.g_wait.sop_wait_q) : 3)))

  end

`undef BQT_CLS_BUF_HOLD

  // ==========================================================================
  // Cover points
  // ==========================================================================

`ifdef BQT_CLS_BUF_COVER
  // A tracked kept frame's third beat leaves, a tracked dropped frame is
  // freed, the buffer and the records fill, egress queues decisions in its
  // RAM, and a frame longer than M beats is dropped
  bqt_cls_buf_formal_cover_sent :
  cover property (@(posedge clk) rst_n && u_check.own_output && u_check.have_beat_q &&
                  u_check.out_index_q == u_check.beat_q && u_check.beat_q == 8'd2 && m_axis_tlast);
  bqt_cls_buf_formal_cover_dropped :
  cover property (@(posedge clk) rst_n && u_check.own_free && !u_check.kept_q && u_check.beats_q == 3'd3);
  bqt_cls_buf_formal_cover_full :
  cover property (@(posedge clk) rst_n && u_check.used == N && s_axis_tvalid && !s_axis_tready);
  bqt_cls_buf_formal_cover_records :
  cover property (@(posedge clk) rst_n && u_check.records_q == R && s_axis_tvalid && !u_check.open_q &&
                  !s_axis_tready);
  bqt_cls_buf_formal_cover_queue :
  cover property (@(posedge clk) rst_n && u_egress.ram_count_q == 2);
  bqt_cls_buf_formal_cover_long :
  cover property (@(posedge clk) rst_n && hdr.valid && hdr.frame.too_long && u_check.track_q &&
                  !u_check.arriving_q && u_check.decide_ahead_q == '0);
  bqt_cls_buf_formal_cover_sop_wait :
  cover property (@(posedge clk) rst_n && u_check.g_wait.refused && u_check.g_wait.ready_since &&
                  int'(u_check.g_wait.sop_wait_q) == 3);
`endif

endmodule
