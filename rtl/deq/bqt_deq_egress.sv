// ============================================================================
// bqt_deq_egress.sv
// Egress FIFO and AXI4-Stream output register
// ============================================================================

module bqt_deq_egress
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG          = BQT_CFG_FULL,
    localparam int unsigned PORTS        = CFG.ports,
    localparam int unsigned PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Space reserved at each read grant
    input  logic reserve,
    output logic space_ok,

    // Beats with their read data
    input logic                              beat_valid,
    input logic           [      DATA_W-1:0] beat_data,
    input logic           [PORT_INDEX_W-1:0] beat_port,
    input logic                              beat_last,
    input logic           [      LAST_W-1:0] beat_last_bytes,
    input bqt_tuser_out_t                    beat_user,

    // Egress stream
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [     DATA_W-1:0] m_axis_tdata,
    output logic [     KEEP_W-1:0] m_axis_tkeep,
    output logic                   m_axis_tlast,
    output logic [     PORT_W-1:0] m_axis_tdest,
    output logic [TUSER_OUT_W-1:0] m_axis_tuser
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // Eight entries cover the six cycles from grant to FIFO exit at one read a
  // cycle, and keep the data array at 4,096 bits.
  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  // ==========================================================================
  // FIFO
  // ==========================================================================

  logic [ DEPTH-1:0][     DATA_W-1:0] fifo_data;
  logic [ DEPTH-1:0][     KEEP_W-1:0] fifo_keep;
  logic [ DEPTH-1:0]                  fifo_last;
  logic [ DEPTH-1:0][     PORT_W-1:0] fifo_dest;
  logic [ DEPTH-1:0][TUSER_OUT_W-1:0] fifo_user;
  logic [ PTR_W-1:0]                  wr_ptr;
  logic [ PTR_W-1:0]                  rd_ptr;
  logic [FILL_W-1:0]                  count;
  logic [FILL_W-1:0]                  reserved;
  logic [KEEP_W-1:0]                  beat_keep;
  logic                               pop;

  always_comb begin
    beat_keep = '1;
    if (beat_last) begin
      for (int i = 0; i < KEEP_W; i++) begin
        beat_keep[i] = LAST_W'(i) < beat_last_bytes;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      fifo_data[wr_ptr] <= beat_data;
      fifo_keep[wr_ptr] <= beat_keep;
      fifo_last[wr_ptr] <= beat_last;
      fifo_dest[wr_ptr] <= PORT_W'(beat_port);
      fifo_user[wr_ptr] <= beat_user;
    end
  end

  assign pop      = count != '0 && (!m_axis_tvalid || m_axis_tready);
  assign space_ok = reserved < FILL_W'(DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr   <= '0;
      rd_ptr   <= '0;
      count    <= '0;
      reserved <= '0;
    end else begin
      if (beat_valid) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count    <= count + FILL_W'(beat_valid) - FILL_W'(pop);
      reserved <= reserved + FILL_W'(reserve) - FILL_W'(pop);
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tkeep  <= '0;
      m_axis_tlast  <= 1'b0;
      m_axis_tdest  <= '0;
      m_axis_tuser  <= '0;
    end else if (!m_axis_tvalid || m_axis_tready) begin
      m_axis_tvalid <= count != '0;
      if (pop) begin
        m_axis_tkeep <= fifo_keep[rd_ptr];
        m_axis_tlast <= fifo_last[rd_ptr];
        m_axis_tdest <= fifo_dest[rd_ptr];
        m_axis_tuser <= fifo_user[rd_ptr];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      m_axis_tdata <= fifo_data[rd_ptr];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_deq_egress_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> count < FILL_W'(DEPTH))
  else $error("egress FIFO overflows");

  bqt_deq_egress_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) count <= reserved && reserved <= FILL_W'(DEPTH))
  else $error("egress FIFO holds %0d beats against %0d reserved", count, reserved);

  bqt_deq_egress_reserve_with_space :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> space_ok)
  else $error("egress space reserved while full");

  bqt_deq_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tdest
  ) && $stable(
      m_axis_tuser
  ))
  else $error("egress beat changed or dropped before its handshake");

  bqt_deq_axis_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> &m_axis_tkeep)
  else $error("egress beat before the last with partial tkeep");
`endif

endmodule
