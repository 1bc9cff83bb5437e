// ============================================================================
// bqt_cls_buf.sv
// Classifier ingress checks, header capture and frame buffer
// ============================================================================

module bqt_cls_buf
  import bqt_pkg::DATA_W;
  import bqt_pkg::KEEP_W;
  import bqt_pkg::PORT_W;
  import bqt_pkg::TS_W;
  import bqt_cls_pkg::*;
#(
    parameter bqt_cls_cfg_t CFG      = BQT_CLS_CFG_FULL,
    parameter type          hdr_t    = bqt_cls_hdr_t,
    parameter type          rd_req_t = bqt_cls_rd_req_t,
    parameter type          rd_rsp_t = bqt_cls_rd_rsp_t,
    parameter type          free_t   = bqt_cls_free_t
) (
    input logic clk,
    input logic rst_n,
    input logic core_ready,

    // Ingress stream
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [     DATA_W-1:0] s_axis_tdata,
    input  logic [     KEEP_W-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic [CLS_TUSER_W-1:0] s_axis_tuser,

    // Cycle count and frame header
    output logic [TIME_W-1:0] now,
    output hdr_t              hdr,

    // Egress reads and frees
    input  rd_req_t rd_req,
    output rd_rsp_t rd_rsp,
    input  free_t   frame_free
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned DEPTH = CFG.buffer_beats;
  localparam int unsigned ADDR_W = index_w(DEPTH);
  localparam int unsigned USED_W = $clog2(DEPTH + 1);
  localparam int unsigned RECORDS = CFG.records;
  localparam int unsigned RECORD_W = $clog2(RECORDS + 1);
  localparam int unsigned MAX_BEATS = cfg_max_beats(CFG);
  localparam int unsigned TAIL_BYTES = CFG.max_frame_bytes - KEEP_W * (MAX_BEATS - 1);
  localparam int unsigned BYTE_SHIFT = $clog2(KEEP_W);
  localparam int unsigned RUNT_BYTES = 14;

  // Beats seen in the frame, saturating well past every limit they feed
  localparam int unsigned COUNT_W = LEN_W - BYTE_SHIFT + 1;
  localparam int unsigned SUM_W = COUNT_W + BYTE_SHIFT + 1;
  localparam logic [SUM_W-1:0] LEN_MAX = SUM_W'((1 << LEN_W) - 1);

  // ==========================================================================
  // Accept
  // ==========================================================================

  bqt_cls_tuser_t                user;
  logic           [ COUNT_W-1:0] prior_q;
  logic           [  USED_W-1:0] used_q;
  logic           [RECORD_W-1:0] records_q;
  logic                          hdr_valid_q;
  logic                          first;
  logic                          discard;
  logic                          buffer_full;
  logic                          records_full;
  logic                          accept;
  logic                          sop;
  logic                          eop;
  logic                          write;

  assign user = bqt_cls_tuser_t'(s_axis_tuser);
  assign first = prior_q == '0;
  assign discard = prior_q >= COUNT_W'(MAX_BEATS);
  assign buffer_full = used_q == USED_W'(DEPTH);
  assign records_full = records_q == RECORD_W'(RECORDS);

  // A one-beat frame offered right after a last beat waits a cycle, so that
  // last beats are at least a slot apart. Discarded beats need no space.
  assign s_axis_tready = core_ready && !(buffer_full && !discard) && !(records_full && first) &&
      !(hdr_valid_q && s_axis_tvalid && s_axis_tlast);

  assign accept = s_axis_tvalid && s_axis_tready;
  assign sop = accept && first;
  assign eop = accept && s_axis_tlast;
  assign write = accept && !discard;

  // ==========================================================================
  // Beat checks
  // ==========================================================================

  logic [LAST_BYTES_W-1:0] beat_bytes;
  logic                    keep_whole;
  logic                    keep_tail;
  logic                    keep_error_q;
  logic                    frame_keep_error;
  logic [       SUM_W-1:0] length_sum;

  always_comb begin
    beat_bytes = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      beat_bytes += LAST_BYTES_W'(s_axis_tkeep[i]);
    end
  end

  assign keep_whole = &s_axis_tkeep;
  assign keep_tail = s_axis_tkeep[0] && !(|(s_axis_tkeep[KEEP_W-1:1] & ~s_axis_tkeep[KEEP_W-2:0]));
  assign frame_keep_error = keep_error_q || (s_axis_tlast ? !keep_tail : !keep_whole);
  assign length_sum = {prior_q, BYTE_SHIFT'(0)} + SUM_W'(beat_bytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_q      <= '0;
      keep_error_q <= 1'b0;
    end else if (accept) begin
      if (s_axis_tlast) begin
        prior_q      <= '0;
        keep_error_q <= 1'b0;
      end else begin
        prior_q      <= (prior_q == '1) ? prior_q : prior_q + 1'b1;
        keep_error_q <= frame_keep_error;
      end
    end
  end

  // ==========================================================================
  // Cycle count
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // ==========================================================================
  // Header and frame record
  // ==========================================================================

  logic [      DATA_W-1:0] kept_data;
  logic [       HDR_W-1:0] header_q;
  logic [      PORT_W-1:0] port_q;
  logic [        TS_W-1:0] timestamp_q;
  logic [       LEN_W-1:0] length_q;
  logic [     BEATS_W-1:0] beats_q;
  logic [LAST_BYTES_W-1:0] last_bytes_q;
  logic [      TIME_W-1:0] time_stamp_q;
  logic                    mac_error_q;
  logic                    too_long_q;
  logic                    keep_flag_q;
  logic                    runt_q;
  logic [     BEATS_W-1:0] frame_beats;

  for (genvar k = 0; k < KEEP_W; k++) begin : g_kept
    assign kept_data[8*k+:8] = s_axis_tdata[8*k+:8] & {8{s_axis_tkeep[k]}};
  end

  // The SOP fields and the first two beats stay put until the next SOP is
  // accepted, which is never before the cycle that presents the header.
  always_ff @(posedge clk) begin
    if (sop) begin
      header_q    <= {DATA_W'(0), kept_data};
      port_q      <= user.port;
      timestamp_q <= user.timestamp;
    end else if (accept && prior_q == COUNT_W'(1)) begin
      header_q[DATA_W+:DATA_W] <= kept_data;
    end
  end

  assign frame_beats = discard ? BEATS_W'(MAX_BEATS) : BEATS_W'(prior_q) + 1'b1;

  always_ff @(posedge clk) begin
    if (eop) begin
      length_q <= (length_sum > LEN_MAX) ? LEN_W'(LEN_MAX) : LEN_W'(length_sum);
      beats_q <= frame_beats;
      last_bytes_q <= discard ? LAST_BYTES_W'(KEEP_W) : beat_bytes;
      time_stamp_q <= now;
      mac_error_q <= user.error;
      // Length above the limit, split by beat count to keep the adder off
      // the path. A null last beat after a whole maximum frame adds no byte.
      too_long_q <= prior_q > COUNT_W'(MAX_BEATS) ||
          (prior_q == COUNT_W'(MAX_BEATS) && (beat_bytes != '0 || TAIL_BYTES < KEEP_W)) ||
          (prior_q == COUNT_W'(MAX_BEATS - 1) && beat_bytes > LAST_BYTES_W'(TAIL_BYTES));
      keep_flag_q <= frame_keep_error;
      runt_q <= first && beat_bytes < LAST_BYTES_W'(RUNT_BYTES);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_q <= 1'b0;
    end else begin
      hdr_valid_q <= eop;
    end
  end

  always_comb begin
    hdr                  = '0;
    hdr.valid            = hdr_valid_q;
    hdr.hdr              = header_q;
    hdr.frame.port       = port_q;
    hdr.frame.timestamp  = timestamp_q;
    hdr.frame.length     = length_q;
    hdr.frame.beats      = beats_q;
    hdr.frame.last_bytes = last_bytes_q;
    hdr.frame.time_stamp = time_stamp_q;
    hdr.frame.mac_error  = mac_error_q;
    hdr.frame.too_long   = too_long_q;
    hdr.frame.keep_error = keep_flag_q;
    hdr.frame.runt       = runt_q;
  end

  // ==========================================================================
  // Space and records
  // ==========================================================================

  logic [ADDR_W-1:0] wr_ptr_q;
  logic [ADDR_W-1:0] free_ptr_q;
  logic [USED_W-1:0] freed;
  logic              frame_done;

  assign freed = frame_free.valid ? USED_W'(frame_free.beats) : '0;
  assign frame_done = frame_free.valid && frame_free.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= '0;
      free_ptr_q <= '0;
      used_q     <= '0;
      records_q  <= '0;
    end else begin
      if (write) begin
        wr_ptr_q <= (wr_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (frame_free.valid) begin
        free_ptr_q <= ADDR_W'(buffer_add(CFG, BEATS_W'(free_ptr_q), frame_free.beats));
      end
      used_q    <= used_q + USED_W'(write) - freed;
      records_q <= records_q + RECORD_W'(sop) - RECORD_W'(frame_done);
    end
  end

  // ==========================================================================
  // Beat RAM
  // ==========================================================================

  logic [ADDR_W-1:0] rd_addr;
  logic              rd_valid_q;

  assign rd_addr = ADDR_W'(rd_req.addr);

  bqt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_beats (
      .clk  (clk),
      .re   (rd_req.valid),
      .raddr(rd_addr),
      .rdata(rd_rsp.data),
      .we   (write),
      .waddr(wr_ptr_q),
      .wdata(s_axis_tdata),
      .wmask({DATA_W{1'b1}})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_req.valid;
    end
  end

  assign rd_rsp.valid = rd_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (MAX_BEATS >= 1 && MAX_BEATS <= DEPTH && MAX_BEATS < (1 << BEATS_W))
    else $fatal(1, "bqt_cls_buf: %0d-beat frames do not fit the buffer", MAX_BEATS);
    assert (DEPTH <= (1 << BEATS_W))
    else $fatal(1, "bqt_cls_buf: %0d beats exceed the read address", DEPTH);
    assert (HDR_W == 2 * DATA_W)
    else $fatal(1, "bqt_cls_buf: header is not two beats");
  end

  // Beats written per frame, in arrival order, to check the frees
  logic        [BEATS_W-1:0] written_beats[RECORDS];
  int unsigned               done_head_q;
  int unsigned               done_tail_q;
  int unsigned               done_count_q;
  int unsigned               done_beats_q;
  int unsigned               head_freed_q;
  int unsigned               head_freed;

  assign head_freed = head_freed_q + int'(frame_free.beats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_head_q  <= 0;
      done_tail_q  <= 0;
      done_count_q <= 0;
      done_beats_q <= 0;
      head_freed_q <= 0;
    end else begin
      if (eop) begin
        written_beats[done_tail_q] <= frame_beats;
        done_tail_q                <= (done_tail_q + 1) % RECORDS;
      end
      if (frame_done) begin
        done_head_q  <= (done_head_q + 1) % RECORDS;
        head_freed_q <= 0;
      end else if (frame_free.valid) begin
        head_freed_q <= head_freed;
      end
      done_count_q <= done_count_q + int'(eop) - int'(frame_done);
      done_beats_q <= done_beats_q + (eop ? int'(frame_beats) : 0) - int'(freed);
    end
  end

  // Beats from the free pointer up to an address, around the ring
  function automatic int unsigned ring_distance(logic [ADDR_W-1:0] from, logic [ADDR_W-1:0] to);
    return (to >= from) ? int'(to) - int'(from) : int'(to) + DEPTH - int'(from);
  endfunction

  bqt_cls_buf_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> !buffer_full)
  else $error("bqt_cls_buf: beat written into a full buffer");

  bqt_cls_buf_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sop |-> !records_full) and (frame_done |-> records_q != '0))
  else $error("bqt_cls_buf: frame records out of range (%0d)", records_q);

  bqt_cls_buf_free_known :
  assert property (@(posedge clk) disable iff (!rst_n) frame_free.valid |-> done_count_q != 0)
  else $error("bqt_cls_buf: frame freed before its last beat");

  bqt_cls_buf_free_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_free.valid && done_count_q != 0 |-> frame_free.beats != '0 &&
      head_freed <= int'(written_beats[done_head_q]) &&
      frame_free.last == (head_freed == int'(written_beats[done_head_q])))
  else
    $error(
        "bqt_cls_buf: %0d of %0d beats freed, last %b",
        head_freed,
        written_beats[done_head_q],
        frame_free.last
    );

  bqt_cls_buf_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req.valid |-> int'(rd_req.addr) < DEPTH && ring_distance(
      free_ptr_q, rd_addr
  ) < done_beats_q)
  else $error("bqt_cls_buf: read of beat %0d outside the complete frames", rd_req.addr);

  bqt_cls_buf_pacing :
  assert property (@(posedge clk) disable iff (!rst_n) eop |=> !eop)
  else $error("bqt_cls_buf: last beats in consecutive cycles");
`endif

endmodule
