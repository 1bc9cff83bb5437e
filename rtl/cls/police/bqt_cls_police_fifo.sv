// ============================================================================
// bqt_cls_police_fifo.sv
// Record FIFO of frames waiting for their decision
// ============================================================================

module bqt_cls_police_fifo
  import bqt_cls_pkg::*;
#(
    parameter  bqt_cls_cfg_t CFG      = BQT_CLS_CFG_FULL,
    parameter  type          police_t = logic,
    parameter  type          record_t = logic,
    localparam int unsigned  DEPTH    = CFG.records,
    localparam int unsigned  TAG_W    = index_w(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Frames from the lookup
    input logic    push,
    input police_t push_police,
    input record_t push_record,

    // Oldest frame not yet issued
    output logic                head_valid,
    output police_t             head,
    output logic    [TAG_W-1:0] head_tag,
    input  logic                pop,
    output logic                waiting,

    // Egress fields of an issued frame, the cycle after the release
    input  logic                release_valid,
    input  logic    [TAG_W-1:0] release_tag,
    output record_t             release_record
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned POLICE_W = $bits(police_t);
  localparam int unsigned RECORD_W = $bits(record_t);
  localparam int unsigned COUNT_W = index_w(DEPTH + 1);

  function automatic logic [TAG_W-1:0] next_tag(logic [TAG_W-1:0] tag);
    return (int'(tag) == DEPTH - 1) ? '0 : tag + 1'b1;
  endfunction

  // ==========================================================================
  // Pointers
  // ==========================================================================

  // Both RAMs take every frame at the write pointer. The policing half is
  // read once into the head register, the egress half once at the decision,
  // and an entry is free again after that second read.
  logic [  TAG_W-1:0] write_ptr;
  logic [  TAG_W-1:0] fetch_ptr;
  logic [  TAG_W-1:0] release_ptr;
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] staged;
  logic               fetch;
  logic               fetch_pending;
  logic [  TAG_W-1:0] fetch_tag;
  logic               head_free;
  logic               direct;

  // A frame that finds the FIFO empty goes straight to the head register
  assign head_free = !head_valid || pop;
  assign direct    = push && staged == '0 && !fetch_pending && head_free;
  assign fetch     = staged != '0 && !fetch_pending && head_free;
  assign waiting   = head_valid || fetch_pending || staged != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr     <= '0;
      fetch_ptr     <= '0;
      release_ptr   <= '0;
      held          <= '0;
      staged        <= '0;
      fetch_pending <= 1'b0;
      fetch_tag     <= '0;
    end else begin
      if (push) begin
        write_ptr <= next_tag(write_ptr);
      end
      if (direct || fetch) begin
        fetch_ptr <= next_tag(fetch_ptr);
      end
      if (release_valid) begin
        release_ptr <= next_tag(release_ptr);
      end
      held          <= held + COUNT_W'(push) - COUNT_W'(release_valid);
      staged        <= staged + COUNT_W'(push && !direct) - COUNT_W'(fetch);
      fetch_pending <= fetch;
      fetch_tag     <= fetch_ptr;
    end
  end

  // ==========================================================================
  // Head register
  // ==========================================================================

  police_t police_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else begin
      head_valid <= direct || fetch_pending || (head_valid && !pop);
    end
  end

  always_ff @(posedge clk) begin
    if (direct) begin
      head     <= push_police;
      head_tag <= write_ptr;
    end else if (fetch_pending) begin
      head     <= police_rdata;
      head_tag <= fetch_tag;
    end
  end

  // ==========================================================================
  // RAMs
  // ==========================================================================

  bqt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(POLICE_W)
  ) u_police (
      .clk  (clk),
      .re   (fetch),
      .raddr(fetch_ptr),
      .rdata(police_rdata),
      .we   (push),
      .waddr(write_ptr),
      .wdata(push_police),
      .wmask({POLICE_W{1'b1}})
  );

  bqt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(RECORD_W)
  ) u_record (
      .clk  (clk),
      .re   (release_valid),
      .raddr(release_tag),
      .rdata(release_record),
      .we   (push),
      .waddr(write_ptr),
      .wdata(push_record),
      .wmask({RECORD_W{1'b1}})
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  bqt_cls_police_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> int'(held) < DEPTH)
  else $error("bqt_cls_police_fifo: push into a full record FIFO");

  bqt_cls_police_fifo_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("bqt_cls_police_fifo: pop without a head");

  bqt_cls_police_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> release_tag == release_ptr && held != '0)
  else
    $error(
        "bqt_cls_police_fifo: frame %0d decided out of order, %0d expected",
        release_tag,
        release_ptr
    );

  bqt_cls_police_fifo_fetch_order :
  assert property (@(posedge clk) disable iff (!rst_n) direct |-> fetch_ptr == write_ptr)
  else $error("bqt_cls_police_fifo: frame passed the head register ahead of older ones");

  bqt_cls_police_fifo_counts :
  assert property (@(posedge clk) disable iff (!rst_n) staged <= held)
  else $error("bqt_cls_police_fifo: %0d frames staged of %0d held", staged, held);

`endif

endmodule
