// ============================================================================
// bqt_cls_egress.sv
// Classifier decision FIFO and frame output
// ============================================================================

module bqt_cls_egress
  import bqt_pkg::DATA_W;
  import bqt_pkg::KEEP_W;
  import bqt_pkg::TUSER_IN_W;
  import bqt_cls_pkg::*;
#(
    parameter bqt_cls_cfg_t CFG        = BQT_CLS_CFG_FULL,
    parameter type          decision_t = bqt_cls_decision_t,
    parameter type          rd_req_t   = bqt_cls_rd_req_t,
    parameter type          rd_rsp_t   = bqt_cls_rd_rsp_t,
    parameter type          free_t     = bqt_cls_free_t
) (
    input logic clk,
    input logic rst_n,

    // Decisions in arrival order
    input decision_t decision,

    // Frame buffer
    output rd_req_t rd_req,
    input  rd_rsp_t rd_rsp,
    output free_t   frame_free,

    // Egress stream
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [    DATA_W-1:0] m_axis_tdata,
    output logic [    KEEP_W-1:0] m_axis_tkeep,
    output logic                  m_axis_tlast,
    output logic [TUSER_IN_W-1:0] m_axis_tuser
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned RECORDS = CFG.records;
  localparam int unsigned SLOT_W = index_w(RECORDS);
  localparam int unsigned FILL_W = $clog2(RECORDS + 1);
  localparam int unsigned DEPTH = CFG.buffer_beats;
  localparam int unsigned ADDR_W = index_w(DEPTH);

  // Every beat read has a place in the output register or one of the two
  // skid entries. Three such credits keep one read a cycle going while
  // m_axis_tready is high, with no path from it to the read request.
  localparam int unsigned CREDITS = 3;
  localparam int unsigned CREDIT_W = 2;

  typedef struct packed {
    logic                    keep;
    logic [BEATS_W-1:0]      beats;
    logic [LAST_BYTES_W-1:0] last_bytes;
    logic [TUSER_IN_W-1:0]   tuser;
  } entry_t;

  typedef struct packed {
    logic [DATA_W-1:0]       data;
    logic                    last;
    logic [LAST_BYTES_W-1:0] last_bytes;
    logic [TUSER_IN_W-1:0]   tuser;
  } beat_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  function automatic logic [SLOT_W-1:0] slot_next(logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(RECORDS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // ==========================================================================
  // Decision queue
  // ==========================================================================

  // The head frame and the one behind it sit in flops, the rest in the RAM.
  // A decision skips the RAM when nothing is stored or being read there, so
  // that a frame with none ahead starts its reads the next cycle.
  entry_t              arriving;
  entry_t              stored;
  entry_t              front_q       [2];
  entry_t              push_entry;
  logic   [       1:0] front_count_q;
  logic   [       1:0] after_pop;
  logic   [SLOT_W-1:0] ram_wr_q;
  logic   [SLOT_W-1:0] ram_rd_q;
  logic   [FILL_W-1:0] ram_count_q;
  logic                ram_pending_q;
  logic                ram_read;
  logic                to_ram;
  logic                bypass;
  logic                push;
  logic                pop;

  assign arriving.keep = decision.keep;
  assign arriving.beats = decision.beats;
  assign arriving.last_bytes = decision.last_bytes;
  assign arriving.tuser = decision.tuser;

  assign after_pop = front_count_q - 2'(pop);
  assign bypass = decision.valid && ram_count_q == '0 && !ram_pending_q && after_pop != 2'd2;
  assign to_ram = decision.valid && !bypass;
  assign push = bypass || ram_pending_q;
  assign push_entry = ram_pending_q ? stored : arriving;

  // A RAM read lands in the front the next cycle, behind any read in flight
  assign ram_read = ram_count_q != '0 && (after_pop + 2'(ram_pending_q)) < 2'd2;

  bqt_ram_1r1w #(
      .DEPTH(RECORDS),
      .WIDTH(ENTRY_W)
  ) u_queue (
      .clk  (clk),
      .re   (ram_read),
      .raddr(ram_rd_q),
      .rdata(stored),
      .we   (to_ram),
      .waddr(ram_wr_q),
      .wdata(arriving),
      .wmask({ENTRY_W{1'b1}})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_count_q <= '0;
      ram_wr_q      <= '0;
      ram_rd_q      <= '0;
      ram_count_q   <= '0;
      ram_pending_q <= 1'b0;
    end else begin
      front_count_q <= after_pop + 2'(push);
      if (to_ram) begin
        ram_wr_q <= slot_next(ram_wr_q);
      end
      if (ram_read) begin
        ram_rd_q <= slot_next(ram_rd_q);
      end
      ram_count_q   <= ram_count_q + FILL_W'(to_ram) - FILL_W'(ram_read);
      ram_pending_q <= ram_read;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      front_q[0] <= front_q[1];
    end
    if (push && after_pop == 2'd0) begin
      front_q[0] <= push_entry;
    end
    if (push && after_pop == 2'd1) begin
      front_q[1] <= push_entry;
    end
  end

  // ==========================================================================
  // Head frame
  // ==========================================================================

  entry_t                    head;
  logic                      head_valid;
  logic                      head_last;
  logic   [     BEATS_W-1:0] beat_next_q;
  logic   [      ADDR_W-1:0] rd_ptr_q;
  logic   [    CREDIT_W-1:0] credits;
  logic                      read;
  logic                      drop;
  logic                      free_valid_q;
  logic                      free_last_q;
  logic   [     BEATS_W-1:0] free_beats_q;
  logic                      meta_valid_q;
  logic                      meta_last_q;
  logic   [LAST_BYTES_W-1:0] meta_bytes_q;
  logic   [  TUSER_IN_W-1:0] meta_user_q;
  logic   [             1:0] skid_count_q;

  assign head       = front_q[0];
  assign head_valid = front_count_q != '0;
  assign head_last  = beat_next_q == head.beats;
  assign credits    = CREDIT_W'(m_axis_tvalid) + CREDIT_W'(skid_count_q) + CREDIT_W'(meta_valid_q);
  assign read       = head_valid && head.keep && credits < CREDIT_W'(CREDITS);
  assign drop       = head_valid && !head.keep;
  assign pop        = drop || (read && head_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_next_q  <= BEATS_W'(1);
      rd_ptr_q     <= '0;
      free_valid_q <= 1'b0;
      meta_valid_q <= 1'b0;
    end else begin
      if (read) begin
        beat_next_q <= head_last ? BEATS_W'(1) : beat_next_q + 1'b1;
        rd_ptr_q    <= (rd_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end else if (drop) begin
        rd_ptr_q <= ADDR_W'(buffer_add(CFG, BEATS_W'(rd_ptr_q), head.beats));
      end
      free_valid_q <= read || drop;
      meta_valid_q <= read;
    end
  end

  // Each beat read is handed back the cycle after its read, once the RAM
  // output holds its data, so a write into the freed word cannot reach it.
  always_ff @(posedge clk) begin
    if (read || drop) begin
      free_last_q  <= pop;
      free_beats_q <= drop ? head.beats : BEATS_W'(1);
    end
    if (read) begin
      meta_last_q  <= head_last;
      meta_bytes_q <= head.last_bytes;
      meta_user_q  <= head.tuser;
    end
  end

  always_comb begin
    rd_req       = '0;
    rd_req.valid = read;
    rd_req.addr  = BEATS_W'(rd_ptr_q);
  end

  always_comb begin
    frame_free       = '0;
    frame_free.valid = free_valid_q;
    frame_free.last  = free_last_q;
    frame_free.beats = free_beats_q;
  end

  // ==========================================================================
  // Skid entries
  // ==========================================================================

  beat_t arrived;
  beat_t skid_q       [2];
  beat_t next_beat;
  logic  skid_rd_q;
  logic  skid_wr_q;
  logic  out_free;
  logic  load_skid;
  logic  load_arrived;
  logic  push_skid;

  assign arrived.data       = rd_rsp.data;
  assign arrived.last       = meta_last_q;
  assign arrived.last_bytes = meta_bytes_q;
  assign arrived.tuser      = meta_user_q;

  assign out_free           = !m_axis_tvalid || m_axis_tready;
  assign load_skid          = out_free && skid_count_q != '0;
  assign load_arrived       = out_free && skid_count_q == '0 && meta_valid_q;
  assign push_skid          = meta_valid_q && !load_arrived;
  assign next_beat          = load_skid ? skid_q[skid_rd_q] : arrived;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count_q <= '0;
      skid_rd_q    <= 1'b0;
      skid_wr_q    <= 1'b0;
    end else begin
      skid_count_q <= skid_count_q + 2'(push_skid) - 2'(load_skid);
      if (push_skid) begin
        skid_wr_q <= !skid_wr_q;
      end
      if (load_skid) begin
        skid_rd_q <= !skid_rd_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_skid) begin
      skid_q[skid_wr_q] <= arrived;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  logic [KEEP_W-1:0] next_keep;

  always_comb begin
    next_keep = '1;
    if (next_beat.last) begin
      for (int i = 0; i < KEEP_W; i++) begin
        next_keep[i] = LAST_BYTES_W'(i) < next_beat.last_bytes;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tkeep  <= '0;
      m_axis_tlast  <= 1'b0;
      m_axis_tuser  <= '0;
    end else if (out_free) begin
      m_axis_tvalid <= skid_count_q != '0 || meta_valid_q;
      if (load_skid || load_arrived) begin
        m_axis_tkeep <= next_keep;
        m_axis_tlast <= next_beat.last;
        m_axis_tuser <= next_beat.tuser;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_skid || load_arrived) begin
      m_axis_tdata <= next_beat.data;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_cls_egress_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) to_ram |-> ram_count_q < FILL_W'(RECORDS))
  else $error("bqt_cls_egress: decision FIFO overflows");

  bqt_cls_egress_front_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(front_count_q) - int'(pop) + int'(push) <= 2)
  else $error("bqt_cls_egress: decision front overflows");

  bqt_cls_egress_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision.valid |-> decision.beats != '0 && int'(decision.beats) <= DEPTH &&
      (!decision.keep || (decision.last_bytes != '0 && decision.last_bytes <= LAST_BYTES_W'(KEEP_W))))
  else
    $error(
        "bqt_cls_egress: decision of %0d beats, %0d last bytes", decision.beats, decision.last_bytes
    );

  bqt_cls_egress_response :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp.valid == meta_valid_q)
  else $error("bqt_cls_egress: read data out of step with its request");

  bqt_cls_egress_skid_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(m_axis_tvalid) + int'(skid_count_q) + int'(meta_valid_q) <= CREDITS &&
      int'(skid_count_q) + int'(push_skid) - int'(load_skid) <= 2)
  else $error("bqt_cls_egress: skid entries overflow");

  bqt_cls_egress_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("bqt_cls_egress: beat changed or dropped before its handshake");

  bqt_cls_egress_axis_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> (m_axis_tlast ? (m_axis_tkeep[0] &&
      (m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0) : &m_axis_tkeep))
  else $error("bqt_cls_egress: tkeep %h not contiguous from byte 0", m_axis_tkeep);

  // Frame open on the output and the tuser of its beats
  logic                  out_open_q;
  logic [TUSER_IN_W-1:0] out_user_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      out_open_q <= !m_axis_tlast;
      out_user_q <= m_axis_tuser;
    end
  end

  bqt_cls_egress_tuser_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && out_open_q |-> m_axis_tuser == out_user_q)
  else $error("bqt_cls_egress: tuser changed inside a frame");
`endif

endmodule
