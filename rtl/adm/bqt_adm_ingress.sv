// ============================================================================
// bqt_adm_ingress.sv
// Ingress beats, skid buffer, cell writes and frame hand-off
// ============================================================================

module bqt_adm_ingress
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG         = BQT_CFG_FULL,
    parameter  type         alloc_rsp_t = bqt_alloc_rsp_t,
    parameter  type         cell_wr_t   = bqt_cell_wr_t,
    parameter  type         link_wr_t   = bqt_link_wr_t,
    parameter  type         enq_req_t   = bqt_enq_req_t,
    parameter  type         xdesc_t     = bqt_xdesc_t,
    parameter  int unsigned FRAMES      = 8,
    parameter  int unsigned PAIR_W      = 5,
    localparam int unsigned TAG_W       = $clog2(FRAMES)
) (
    input logic clk,
    input logic rst_n,
    input logic core_ready,

    // Ingress stream
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [    DATA_W-1:0] s_axis_tdata,
    input  logic [    KEEP_W-1:0] s_axis_tkeep,
    input  logic                  s_axis_tlast,
    input  logic [TUSER_IN_W-1:0] s_axis_tuser,

    // Cell allocation and writes
    output logic       alloc_req,
    input  alloc_rsp_t alloc_rsp,
    output cell_wr_t   cell_wr,
    output link_wr_t   link_wr,

    // Frame hand-off
    output enq_req_t enq_req,
    input  logic     enq_ready,
    output xdesc_t   xdesc,

    // Length limits
    input logic [CFG.ports-1:0][LEN_W-1:0] port_max_len,
    input logic [    LEN_W-1:0]            express_max_len,

    // New frames and their progress
    output logic                            sop_valid,
    output logic [  QID_W-1:0]              sop_qid,
    output logic [ PORT_W-1:0]              sop_port,
    output logic [ PRIO_W-1:0]              sop_prio,
    output logic [COLOR_W-1:0]              sop_color,
    output logic [  TAG_W-1:0]              sop_tag,
    output logic [ FRAMES-1:0][CELLS_W-1:0] frame_cells,
    output logic [ FRAMES-1:0]              frame_complete,

    // Decisions, with the tag of the next one a cycle ahead
    input logic                   result_early_valid,
    input logic      [ TAG_W-1:0] result_early_tag,
    input logic                   result_valid,
    input logic      [ TAG_W-1:0] result_tag,
    input logic                   result_admit,
    input bqt_pool_e              result_pool,
    input logic                   result_lossless,
    input logic      [PAIR_W-1:0] result_pair,
    input logic      [PORT_W-1:0] result_xport,

    // Pool charges
    output logic                    charge_beat,
    output logic      [CELLS_W-1:0] charge_cells_beat,
    output logic      [CELLS_W-1:0] charge_cells_held,
    output bqt_pool_e               charge_pool,
    output logic                    charge_lossless,
    output logic      [ PAIR_W-1:0] charge_pair,
    output logic      [ PORT_W-1:0] charge_xport
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned SKID_DEPTH = 16;
  localparam int unsigned SKID_W = $clog2(SKID_DEPTH);
  localparam int unsigned SKID_DATA_W = DATA_W + TUSER_IN_W;
  localparam int unsigned BYTE_W = $clog2(KEEP_W);
  localparam logic [LEN_W-1:0] FRAME_LIMIT = LEN_W'(CFG.max_frame_cells * KEEP_W);
  localparam logic [LEN_W-1:0] BEAT_BYTES = LEN_W'(KEEP_W);

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic                       in_valid_q;
  logic                       in_sop_q;
  logic                       in_last_q;
  logic          [DATA_W-1:0] in_data_q;
  logic          [KEEP_W-1:0] in_keep_q;
  bqt_tuser_in_t              in_user_q;

  logic                       expect_sop_q;
  logic                       pace_q;
  logic          [   TAG_W:0] inflight_q;
  logic          [  SKID_W:0] skid_count_q;
  logic                       skid_room;
  logic                       frame_room;
  logic                       accept;
  logic                       pop;
  logic                       head_last;

  assign skid_room = (skid_count_q + (SKID_W + 1)'(in_valid_q)) < (SKID_W + 1)'(SKID_DEPTH);
  assign frame_room = !expect_sop_q || (inflight_q < (TAG_W + 1)'(FRAMES));
  assign s_axis_tready = core_ready && alloc_rsp.valid && !pace_q && skid_room && frame_room;
  assign accept = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q   <= 1'b0;
      in_sop_q     <= 1'b0;
      in_last_q    <= 1'b0;
      expect_sop_q <= 1'b1;
      pace_q       <= 1'b0;
      inflight_q   <= '0;
    end else begin
      in_valid_q <= accept;
      if (accept) begin
        in_sop_q     <= expect_sop_q;
        in_last_q    <= s_axis_tlast;
        expect_sop_q <= s_axis_tlast;
      end
      pace_q <= accept && expect_sop_q && s_axis_tlast;
      inflight_q <= inflight_q + (TAG_W + 1)'(accept && expect_sop_q)
          - (TAG_W + 1)'(pop && head_last);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_data_q <= s_axis_tdata;
      in_keep_q <= s_axis_tkeep;
      in_user_q <= bqt_tuser_in_t'(s_axis_tuser);
    end
  end

  // ==========================================================================
  // Frame limit at SOP
  // ==========================================================================

  logic               sop_express;
  logic [  LEN_W-1:0] sop_raw_limit;
  logic [  LEN_W-1:0] sop_limit;
  logic [  LEN_W-1:0] sop_limit_less;
  logic [CELLS_W-1:0] sop_beats;
  logic [ LAST_W-1:0] sop_allow;
  logic               sop_single;

  assign sop_express = in_user_q.qid[QID_W-1] && (in_user_q.qid[QUEUE_W-1:0] < QUEUE_W'(CFG.ports));

  always_comb begin
    sop_raw_limit = FRAME_LIMIT;
    if (sop_express) begin
      sop_raw_limit = express_max_len;
    end else begin
      for (int p = 0; p < CFG.ports; p++) begin
        if (in_user_q.port == PORT_W'(p)) sop_raw_limit = port_max_len[p];
      end
    end
  end

  // A zero limit still keeps the SOP beat, with a byte count of zero
  assign sop_limit = (sop_raw_limit > FRAME_LIMIT) ? FRAME_LIMIT : sop_raw_limit;
  assign sop_limit_less = sop_limit - 1'b1;
  assign sop_single = sop_raw_limit <= BEAT_BYTES;
  assign sop_beats = (sop_limit == '0) ? CELLS_W'(1) :
      CELLS_W'(sop_limit_less[LEN_W-1:BYTE_W]) + 1'b1;
  assign sop_allow = (sop_limit == '0) ? '0 : LAST_W'(sop_limit_less[BYTE_W-1:0]) + 1'b1;

  // ==========================================================================
  // Beat checks
  // ==========================================================================

  logic [  TAG_W-1:0] next_tag_q;
  logic               kept_q;
  logic [  TAG_W-1:0] frame_tag_q;
  logic [CELLS_W-1:0] index_q;
  logic [CELLS_W-1:0] limit_q;
  logic [ LAST_W-1:0] allow_q;

  logic [  TAG_W-1:0] beat_tag;
  logic [CELLS_W-1:0] beat_index;
  logic [ LAST_W-1:0] beat_allow;
  logic               beat_kept;
  logic               beat_at_limit;
  logic [ LAST_W-1:0] beat_bytes;
  logic               keep_full;
  logic               keep_contiguous;
  logic               keep_bad;
  logic               beat_cut;
  logic               beat_error;
  logic [ LAST_W-1:0] beat_last_bytes;

  assign beat_tag = in_sop_q ? next_tag_q : frame_tag_q;
  assign beat_index = in_sop_q ? '0 : index_q;
  assign beat_allow = in_sop_q ? LAST_W'(sop_raw_limit) : allow_q;
  assign beat_kept = in_sop_q || kept_q;
  assign beat_at_limit = in_sop_q ? sop_single : (index_q == limit_q - 1'b1);

  always_comb begin
    beat_bytes = '0;
    for (int b = 0; b < KEEP_W; b++) begin
      if (in_keep_q[b]) beat_bytes = LAST_W'(b + 1);
    end
  end

  assign keep_full = &in_keep_q;
  assign keep_contiguous = in_keep_q[0] && ((in_keep_q[KEEP_W-1:1] & ~in_keep_q[KEEP_W-2:0]) == '0);
  assign keep_bad = in_last_q ? !keep_contiguous : !keep_full;
  assign beat_cut = beat_kept && beat_at_limit && (!in_last_q || (beat_bytes > beat_allow));
  assign beat_error = beat_cut || (beat_kept && keep_bad);
  assign beat_last_bytes = beat_cut ? beat_allow : beat_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag_q  <= '0;
      kept_q      <= 1'b0;
      frame_tag_q <= '0;
      index_q     <= '0;
      limit_q     <= '0;
      allow_q     <= '0;
    end else if (in_valid_q) begin
      if (in_sop_q) begin
        next_tag_q  <= next_tag_q + 1'b1;
        frame_tag_q <= next_tag_q;
        limit_q     <= sop_beats;
        allow_q     <= sop_allow;
      end
      if (beat_index != '1) index_q <= beat_index + 1'b1;
      kept_q <= beat_kept && !beat_at_limit;
    end
  end

  // ==========================================================================
  // Frame table
  // ==========================================================================

  logic [FRAMES-1:0][CELLS_W-1:0] table_cells_q;
  logic [FRAMES-1:0][ LAST_W-1:0] table_last_bytes_q;
  logic [FRAMES-1:0]              table_error_q;
  logic [FRAMES-1:0]              table_complete_q;
  logic [FRAMES-1:0]              table_decided_q;
  logic [FRAMES-1:0]              table_admit_q;
  logic [FRAMES-1:0][ POOL_W-1:0] table_pool_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_cells_q      <= '0;
      table_last_bytes_q <= '0;
      table_error_q      <= '0;
      table_complete_q   <= '0;
      table_decided_q    <= '0;
      table_admit_q      <= '0;
      table_pool_q       <= '0;
    end else begin
      if (in_valid_q) begin
        if (in_sop_q) begin
          table_cells_q[beat_tag]      <= CELLS_W'(1);
          table_last_bytes_q[beat_tag] <= beat_last_bytes;
          table_error_q[beat_tag]      <= beat_error;
          table_complete_q[beat_tag]   <= in_last_q;
          table_decided_q[beat_tag]    <= 1'b0;
        end else begin
          if (beat_kept) begin
            table_cells_q[beat_tag]      <= beat_index + 1'b1;
            table_last_bytes_q[beat_tag] <= beat_last_bytes;
          end
          table_error_q[beat_tag]    <= table_error_q[beat_tag] || beat_error;
          table_complete_q[beat_tag] <= in_last_q;
        end
      end
      if (result_valid) begin
        table_decided_q[result_tag] <= 1'b1;
        table_admit_q[result_tag]   <= result_admit;
        table_pool_q[result_tag]    <= result_pool;
      end
    end
  end

  assign frame_cells = table_cells_q;
  assign frame_complete = table_complete_q;

  assign sop_valid = in_valid_q && in_sop_q;
  assign sop_qid = in_user_q.qid;
  assign sop_port = in_user_q.port;
  assign sop_prio = in_user_q.prio;
  assign sop_color = in_user_q.color;
  assign sop_tag = next_tag_q;

  // ==========================================================================
  // Pool charges
  // ==========================================================================

  // Beats that arrive before their frame's decision are charged together in
  // the cycle the decision comes back, later beats one at a time. Both come
  // from flops, because the next decision two cycles later must see them.
  // Whether the beat in the input register is charged is known late, so the
  // cell counts with and without it leave separately and the pools select
  // after their threshold adds.
  logic                    frame_charging_q;
  bqt_pool_e               frame_pool_q;
  logic                    frame_lossless_q;
  logic      [ PAIR_W-1:0] frame_pair_q;
  logic      [ PORT_W-1:0] frame_xport_q;
  logic      [CELLS_W-1:0] bulk_cells_q;
  logic      [CELLS_W-1:0] bulk_more_q;
  logic                    bulk_charge;
  logic                    bulk_beat;
  logic                    beat_charge;
  logic                    early_beat;
  logic      [CELLS_W-1:0] early_cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_charging_q <= 1'b0;
      frame_pool_q     <= POOL_SHARED;
      frame_lossless_q <= 1'b0;
      frame_pair_q     <= '0;
      frame_xport_q    <= '0;
    end else if (in_valid_q && in_sop_q) begin
      frame_charging_q <= 1'b0;
    end else if (result_valid && (result_tag == frame_tag_q)) begin
      frame_charging_q <= result_admit;
      frame_pool_q     <= result_pool;
      frame_lossless_q <= result_lossless;
      frame_pair_q     <= result_pair;
      frame_xport_q    <= result_xport;
    end
  end

  assign early_beat  = in_valid_q && !in_sop_q && beat_kept && (frame_tag_q == result_early_tag);
  assign early_cells = table_cells_q[result_early_tag] + CELLS_W'(early_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bulk_cells_q <= '0;
      bulk_more_q  <= '0;
    end else if (result_early_valid) begin
      bulk_cells_q <= early_cells;
      bulk_more_q  <= early_cells + 1'b1;
    end
  end

  assign bulk_charge = result_valid && result_admit;
  assign bulk_beat = in_valid_q && !in_sop_q && kept_q && (frame_tag_q == result_tag);
  assign beat_charge = in_valid_q && !in_sop_q && kept_q && frame_charging_q;

  assign charge_beat = bulk_charge ? bulk_beat : beat_charge;
  assign charge_cells_beat = bulk_charge ? bulk_more_q : CELLS_W'(1);
  assign charge_cells_held = bulk_charge ? bulk_cells_q : '0;
  assign charge_pool = bulk_charge ? result_pool : frame_pool_q;
  assign charge_lossless = bulk_charge ? result_lossless : frame_lossless_q;
  assign charge_pair = bulk_charge ? result_pair : frame_pair_q;
  assign charge_xport = bulk_charge ? result_xport : frame_xport_q;

  // ==========================================================================
  // Skid buffer
  // ==========================================================================

  logic [     SKID_W-1:0]            write_pointer_q;
  logic [     SKID_W-1:0]            read_pointer_q;
  logic [SKID_DATA_W-1:0]            skid_rdata;
  logic [ SKID_DEPTH-1:0][TAG_W-1:0] skid_tag_q;
  logic [ SKID_DEPTH-1:0]            skid_sop_q;
  logic [ SKID_DEPTH-1:0]            skid_last_q;
  logic [ SKID_DEPTH-1:0]            skid_kept_q;

  bqt_ram_1r1w #(
      .DEPTH(SKID_DEPTH),
      .WIDTH(SKID_DATA_W)
  ) u_skid (
      .clk  (clk),
      .re   (pop),
      .raddr(read_pointer_q),
      .rdata(skid_rdata),
      .we   (in_valid_q),
      .waddr(write_pointer_q),
      .wdata({in_user_q, in_data_q}),
      .wmask('1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      skid_count_q    <= '0;
      skid_tag_q      <= '0;
      skid_sop_q      <= '0;
      skid_last_q     <= '0;
      skid_kept_q     <= '0;
    end else begin
      if (in_valid_q) begin
        write_pointer_q              <= write_pointer_q + 1'b1;
        skid_tag_q[write_pointer_q]  <= beat_tag;
        skid_sop_q[write_pointer_q]  <= in_sop_q;
        skid_last_q[write_pointer_q] <= in_last_q;
        skid_kept_q[write_pointer_q] <= beat_kept;
      end
      if (pop) read_pointer_q <= read_pointer_q + 1'b1;
      skid_count_q <= skid_count_q + (SKID_W + 1)'(in_valid_q) - (SKID_W + 1)'(pop);
    end
  end

  // ==========================================================================
  // Skid output
  // ==========================================================================

  logic      [  TAG_W-1:0] head_tag;
  logic                    head_sop;
  logic                    head_decided;
  logic                    head_write;
  logic                    head_handoff;
  logic                    handoff_free;

  logic                    p1_valid_q;
  logic                    p1_write_q;
  logic                    p1_sop_q;
  logic                    p1_handoff_q;
  logic      [ CELL_W-1:0] p1_cell_q;
  logic      [CELLS_W-1:0] p1_cells_q;
  logic      [ LAST_W-1:0] p1_last_bytes_q;
  logic                    p1_error_q;
  bqt_pool_e               p1_pool_q;

  logic                    handoff_valid_q;
  logic                    handoff_express_q;

  // The head entry's side fields are held in flops, looked up a cycle ahead
  // for both outcomes of this cycle's pop.
  logic      [ SKID_W-1:0] read_next;
  logic      [  TAG_W-1:0] head_tag_q;
  logic                    head_sop_q;
  logic                    head_last_q;
  logic                    head_kept_q;

  function automatic logic [TAG_W+2:0] side_at(logic [SKID_W-1:0] index);
    if (in_valid_q && (write_pointer_q == index)) begin
      return {beat_tag, in_sop_q, in_last_q, beat_kept};
    end
    return {skid_tag_q[index], skid_sop_q[index], skid_last_q[index], skid_kept_q[index]};
  endfunction

  assign read_next = read_pointer_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {head_tag_q, head_sop_q, head_last_q, head_kept_q} <= '0;
    end else begin
      {head_tag_q, head_sop_q, head_last_q, head_kept_q} <= pop ? side_at(read_next) :
          side_at(read_pointer_q);
    end
  end

  assign head_tag = head_tag_q;
  assign head_sop = head_sop_q;
  assign head_last = head_last_q;
  assign head_decided = table_decided_q[head_tag];
  assign head_write = table_admit_q[head_tag] && head_kept_q;
  assign head_handoff = table_admit_q[head_tag] && head_last;

  // One hand-off a slot, and only into a free output register
  assign handoff_free = !p1_handoff_q && !(handoff_valid_q && !handoff_express_q && !enq_ready);

  assign pop = (skid_count_q != '0) && head_decided
      && (!head_write || alloc_rsp.valid) && (!head_handoff || handoff_free);
  assign alloc_req = pop && head_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q      <= 1'b0;
      p1_write_q      <= 1'b0;
      p1_sop_q        <= 1'b0;
      p1_handoff_q    <= 1'b0;
      p1_cell_q       <= '0;
      p1_cells_q      <= '0;
      p1_last_bytes_q <= '0;
      p1_error_q      <= 1'b0;
      p1_pool_q       <= POOL_SHARED;
    end else begin
      p1_valid_q   <= pop;
      p1_write_q   <= alloc_req;
      p1_handoff_q <= pop && head_handoff;
      if (pop) begin
        p1_sop_q        <= head_sop;
        p1_cell_q       <= alloc_rsp.cell_id;
        p1_cells_q      <= table_cells_q[head_tag];
        p1_last_bytes_q <= table_last_bytes_q[head_tag];
        p1_error_q      <= table_error_q[head_tag];
        p1_pool_q       <= bqt_pool_e'(table_pool_q[head_tag]);
      end
    end
  end

  // ==========================================================================
  // Cell and link writes
  // ==========================================================================

  logic          [CELL_W-1:0] previous_cell_q;
  logic          [CELL_W-1:0] first_cell_q;
  bqt_tuser_in_t              frame_user_q;
  bqt_tuser_in_t              head_user;

  always_comb begin
    cell_wr         = '0;
    cell_wr.valid   = p1_write_q;
    cell_wr.cell_id = p1_cell_q;
    cell_wr.data    = skid_rdata[DATA_W-1:0];
  end

  always_comb begin
    link_wr         = '0;
    link_wr.valid   = p1_write_q && !p1_sop_q;
    link_wr.cell_id = previous_cell_q;
    link_wr.next    = p1_cell_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_cell_q <= '0;
      first_cell_q    <= '0;
    end else if (p1_write_q) begin
      previous_cell_q <= p1_cell_q;
      if (p1_sop_q) first_cell_q <= p1_cell_q;
    end
  end

  assign head_user = p1_sop_q ? bqt_tuser_in_t'(skid_rdata[SKID_DATA_W-1:DATA_W]) : frame_user_q;

  always_ff @(posedge clk) begin
    if (p1_valid_q && p1_sop_q) frame_user_q <= head_user;
  end

  // ==========================================================================
  // Frame hand-off
  // ==========================================================================

  logic      [QUEUE_W-1:0] handoff_queue_q;
  logic      [ PORT_W-1:0] handoff_port_q;
  logic      [ PRIO_W-1:0] handoff_prio_q;
  logic      [   TS_W-1:0] handoff_timestamp_q;
  logic      [ CELL_W-1:0] handoff_packet_q;
  logic      [  LEN_W-1:0] handoff_length_q;
  logic      [CELLS_W-1:0] handoff_cells_q;
  logic      [ LAST_W-1:0] handoff_last_bytes_q;
  logic                    handoff_error_q;
  bqt_pool_e               handoff_pool_q;
  bqt_attr_t               handoff_attr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_valid_q      <= 1'b0;
      handoff_express_q    <= 1'b0;
      handoff_queue_q      <= '0;
      handoff_port_q       <= '0;
      handoff_prio_q       <= '0;
      handoff_packet_q     <= '0;
      handoff_length_q     <= '0;
      handoff_cells_q      <= '0;
      handoff_last_bytes_q <= '0;
      handoff_error_q      <= 1'b0;
      handoff_pool_q       <= POOL_SHARED;
    end else if (p1_handoff_q) begin
      handoff_valid_q      <= 1'b1;
      handoff_express_q    <= (p1_pool_q == POOL_EXPRESS);
      handoff_queue_q      <= head_user.qid[QUEUE_W-1:0];
      handoff_port_q       <= head_user.port;
      handoff_prio_q       <= head_user.prio;
      handoff_packet_q     <= p1_sop_q ? p1_cell_q : first_cell_q;
      handoff_length_q     <= (LEN_W'(p1_cells_q - 1'b1) << BYTE_W) + LEN_W'(p1_last_bytes_q);
      handoff_cells_q      <= p1_cells_q;
      handoff_last_bytes_q <= p1_last_bytes_q;
      handoff_error_q      <= p1_error_q;
      handoff_pool_q       <= p1_pool_q;
    end else if (handoff_valid_q && (handoff_express_q || enq_ready)) begin
      handoff_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_handoff_q) handoff_timestamp_q <= head_user.timestamp;
  end

  always_comb begin
    handoff_attr            = '0;
    handoff_attr.cells      = handoff_cells_q;
    handoff_attr.last_bytes = handoff_last_bytes_q;
    handoff_attr.in_port    = handoff_port_q;
    handoff_attr.prio       = handoff_prio_q;
    handoff_attr.pool       = handoff_pool_q;
    handoff_attr.error      = handoff_error_q;
  end

  always_comb begin
    enq_req        = '0;
    enq_req.valid  = handoff_valid_q && !handoff_express_q;
    enq_req.queue  = handoff_queue_q;
    enq_req.packet = handoff_packet_q;
    enq_req.length = handoff_length_q;
    enq_req.attr   = handoff_attr;
  end

  always_comb begin
    xdesc           = '0;
    xdesc.valid     = handoff_valid_q && handoff_express_q;
    xdesc.port      = handoff_queue_q[PORT_W-1:0];
    xdesc.packet    = handoff_packet_q;
    xdesc.attr      = handoff_attr;
    xdesc.timestamp = handoff_timestamp_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_adm_tready_needs_core :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> core_ready)
  else $error("ingress ready while the core is not ready");

  bqt_adm_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
        s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid
        && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tkeep
  ) && $stable(
      s_axis_tuser
  ))
  else $error("ingress beat changed while waiting");

  bqt_adm_one_sop_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
        accept && expect_sop_q |=> !(accept && expect_sop_q))
  else $error("two SOP beats in one slot");

  bqt_adm_skid_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
        in_valid_q |-> skid_count_q < (SKID_W + 1)'(SKID_DEPTH))
  else $error("skid buffer overflow");

  bqt_adm_skid_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> skid_count_q != '0)
  else $error("skid buffer underflow");

  bqt_adm_frames_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= (TAG_W + 1)'(FRAMES))
  else $error("frame table overflow");

  bqt_adm_result_not_new_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
        result_valid && sop_valid |-> result_tag != next_tag_q)
  else $error("decision for a frame that has not started");

  bqt_adm_alloc_with_offer :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_req |-> alloc_rsp.valid)
  else $error("cell taken without an offer");

  bqt_adm_handoff_free :
  assert property (@(posedge clk) disable iff (!rst_n)
        p1_handoff_q |-> !handoff_valid_q || handoff_express_q || enq_ready)
  else $error("hand-off register overwritten");

  bqt_adm_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
        enq_req.valid && !enq_ready |=> enq_req.valid && $stable(
      enq_req
  ))
  else $error("enqueue request changed while waiting");

  bqt_adm_enq_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
        enq_req.valid && enq_ready |=> !enq_req.valid)
  else $error("two enqueues in one slot");

  bqt_adm_xdesc_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
        xdesc.valid |=> !xdesc.valid && !enq_req.valid)
  else $error("two express hand-offs in one slot");
`endif

endmodule
