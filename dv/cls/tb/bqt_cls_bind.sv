// ============================================================================
// bqt_cls_bind.sv
// Proof properties bound into the classifier
// ============================================================================

// Frame buffer and egress, tracking one frame at a time picked at random
module bqt_cls_buf_track
  import bqt_pkg::DATA_W;
  import bqt_pkg::KEEP_W;
  import bqt_pkg::TUSER_IN_W;
  import bqt_cls_pkg::*;
#(
    parameter bqt_cls_cfg_t CFG = BQT_CLS_CFG_FULL
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  live,
    input logic                  s_valid,
    input logic                  s_ready,
    input logic                  s_last,
    input logic [    DATA_W-1:0] s_data,
    input logic [    KEEP_W-1:0] s_keep,
    input bqt_cls_decision_t     decision,
    input bqt_cls_rd_req_t       rd_req,
    input bqt_cls_free_t         frame_free,
    input logic                  m_valid,
    input logic                  m_ready,
    input logic                  m_last,
    input logic [    DATA_W-1:0] m_data,
    input logic [    KEEP_W-1:0] m_keep,
    input logic [TUSER_IN_W-1:0] m_user
);

  localparam int unsigned M = cfg_max_beats(CFG);

  logic       pick;
  logic [7:0] pick_beat;
  logic       due;

  always_ff @(posedge clk) begin
    pick      <= $urandom_range(3) == 0;
    pick_beat <= 8'($urandom_range(1) ? $urandom_range(M - 1) : $urandom_range(3));
  end

  // Tracked frames and beats compared on m_axis, reported at the end
  int unsigned frames_q;
  int unsigned beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q <= 0;
      beats_q  <= 0;
    end else begin
      if (u_check.start) frames_q <= frames_q + 1;
      if (u_check.own_output && u_check.have_beat_q && u_check.out_index_q == u_check.beat_q) begin
        beats_q <= beats_q + 1;
      end
    end
  end

  final begin
    $display("%m: %0d frames tracked, %0d tracked beats compared on m_axis", frames_q, beats_q);
  end

  // T is the bound from a last beat to its decision in section 4.10 of the
  // specification
  bqt_cls_buf_check #(
      .N     (CFG.buffer_beats),
      .R     (CFG.records),
      .M     (M),
      .T     (28),
      .DATA_W(DATA_W),
      .KEEP_W(KEEP_W),
      .USER_W(TUSER_IN_W),
      .WAIT  (1'b1)
  ) u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (s_valid),
      .s_ready   (s_ready),
      .s_last    (s_last),
      .s_data    (s_data),
      .s_keep    (s_keep),
      .dec_valid (decision.valid),
      .dec_keep  (decision.keep),
      .dec_beats (decision.beats),
      .dec_user  (decision.tuser),
      .rd_valid  (rd_req.valid),
      .rd_addr   (rd_req.addr),
      .free_valid(frame_free.valid),
      .free_last (frame_free.last),
      .free_beats(frame_free.beats),
      .m_valid   (m_valid),
      .m_ready   (m_ready),
      .m_last    (m_last),
      .m_data    (m_data),
      .m_keep    (m_keep),
      .m_user    (m_user),
      .pick      (pick),
      .pick_beat (pick_beat),
      .live      (live),
      .due       (due)
  );

endmodule

bind bqt_cls_top bqt_cls_buf_track #(
    .CFG(CFG)
) u_buf_track (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .live      (core_ready),
    .s_valid   (s_axis_tvalid),
    .s_ready   (s_axis_tready),
    .s_last    (s_axis_tlast),
    .s_data    (s_axis_tdata),
    .s_keep    (s_axis_tkeep),
    .decision  (decision),
    .rd_req    (rd_req),
    .frame_free(frame_free),
    .m_valid   (m_axis_tvalid),
    .m_ready   (m_axis_tready),
    .m_last    (m_axis_tlast),
    .m_data    (m_axis_tdata),
    .m_keep    (m_axis_tkeep),
    .m_user    (m_axis_tuser)
);
