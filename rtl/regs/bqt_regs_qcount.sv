// ============================================================================
// bqt_regs_qcount.sv
// Per-queue counter pair in RAM
// ============================================================================

module bqt_regs_qcount
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG      = BQT_CFG_FULL,
    parameter  int unsigned FIRST_W  = 32,
    parameter  int unsigned SECOND_W = 32,
    localparam int unsigned DEPTH    = cfg_queues(CFG),
    localparam int unsigned QUEUE_IW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned WIDTH    = FIRST_W + SECOND_W
) (
    input logic clk,
    input logic rst_n,

    // Post-reset clear
    input logic                sweep_valid,
    input logic [QUEUE_IW-1:0] sweep_queue,

    // Counter update, at most one a slot
    input logic                event_valid,
    input logic [QUEUE_IW-1:0] event_queue,
    input logic [   LEN_W-1:0] event_first,
    input logic [   LEN_W-1:0] event_second,

    // Register read in a cycle without an update
    input  logic                read_valid,
    input  logic [QUEUE_IW-1:0] read_queue,
    output logic                read_grant,
    output logic [   WIDTH-1:0] read_data
);

  // ==========================================================================
  // RAM
  // ==========================================================================

  logic                ram_re;
  logic [QUEUE_IW-1:0] ram_raddr;
  logic [   WIDTH-1:0] ram_rdata;
  logic                ram_we;
  logic [QUEUE_IW-1:0] ram_waddr;
  logic [   WIDTH-1:0] ram_wdata;
  logic                collide;

  logic                wr_valid_q;
  logic [QUEUE_IW-1:0] wr_queue_q;
  logic [   WIDTH-1:0] wr_data_q;

  assign read_grant = read_valid & !event_valid;
  assign ram_re     = event_valid | read_valid;
  assign ram_raddr  = event_valid ? event_queue : read_queue;
  assign ram_we     = sweep_valid | wr_valid_q;
  assign ram_waddr  = sweep_valid ? sweep_queue : wr_queue_q;
  assign ram_wdata  = sweep_valid ? '0 : wr_data_q;
  assign collide    = ram_re & ram_we & (ram_waddr == ram_raddr);

  bqt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .wmask({WIDTH{1'b1}})
  );

  // ==========================================================================
  // Read stage
  // ==========================================================================

  // A read that meets a write to the same word returns undefined data, so
  // the written word is kept and used in its place
  logic                event_q;
  logic [QUEUE_IW-1:0] event_queue_q;
  logic [   LEN_W-1:0] event_first_q;
  logic [   LEN_W-1:0] event_second_q;
  logic                collide_q;
  logic [   WIDTH-1:0] collide_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q        <= 1'b0;
      event_queue_q  <= '0;
      event_first_q  <= '0;
      event_second_q <= '0;
      collide_q      <= 1'b0;
      collide_data_q <= '0;
    end else begin
      event_q   <= event_valid;
      collide_q <= collide;
      if (event_valid) begin
        event_queue_q  <= event_queue;
        event_first_q  <= event_first;
        event_second_q <= event_second;
      end
      if (collide) begin
        collide_data_q <= ram_wdata;
      end
    end
  end

  assign read_data = collide_q ? collide_data_q : ram_rdata;

  // ==========================================================================
  // Update stage
  // ==========================================================================

  logic [ FIRST_W-1:0] old_first;
  logic [SECOND_W-1:0] old_second;
  logic [ FIRST_W-1:0] new_first;
  logic [SECOND_W-1:0] new_second;

  assign old_first  = read_data[FIRST_W-1:0];
  assign old_second = read_data[WIDTH-1:FIRST_W];
  assign new_first  = FIRST_W'(wide_count_add(WIDE_COUNT_W'(old_first), event_first_q));
  assign new_second = SECOND_W'(wide_count_add(WIDE_COUNT_W'(old_second), event_second_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      wr_queue_q <= '0;
      wr_data_q  <= '0;
    end else begin
      wr_valid_q <= event_q;
      if (event_q) begin
        wr_queue_q <= event_queue_q;
        wr_data_q  <= {new_second, new_first};
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_qcount_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid |=> !event_valid)
  else $error("two counter updates in consecutive cycles");

  bqt_qcount_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> !event_valid && !wr_valid_q)
  else $error("counter update during the sweep");

  bqt_qcount_read_served :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && !read_grant |=> read_grant)
  else $error("register read waited more than one cycle");
`endif

endmodule
