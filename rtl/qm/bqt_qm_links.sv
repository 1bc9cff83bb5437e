// ============================================================================
// bqt_qm_links.sv
// Next-cell table with write forwarding
// ============================================================================

module bqt_qm_links
  import bqt_pkg::*;
#(
    parameter bqt_cfg_t CFG           = BQT_CFG_FULL,
    parameter type      link_wr_t     = bqt_link_wr_t,
    parameter type      link_rd_req_t = bqt_link_rd_req_t,
    parameter type      link_rd_rsp_t = bqt_link_rd_rsp_t
) (
    input  logic         clk,
    input  logic         rst_n,
    input  link_wr_t     link_wr,
    input  link_rd_req_t link_rd_req,
    output link_rd_rsp_t link_rd_rsp
);

  localparam int unsigned CELLS = cfg_cells(CFG);
  localparam int unsigned CIDX_W = $clog2(CELLS);

  // ==========================================================================
  // Table
  // ==========================================================================

  logic [CIDX_W-1:0] read_cell;
  logic [CIDX_W-1:0] write_cell;
  logic [CIDX_W-1:0] table_rdata;

  assign read_cell  = link_rd_req.cell_id[CIDX_W-1:0];
  assign write_cell = link_wr.cell_id[CIDX_W-1:0];

  bqt_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CIDX_W)
  ) u_next (
      .clk  (clk),
      .re   (link_rd_req.valid),
      .raddr(read_cell),
      .rdata(table_rdata),
      .we   (link_wr.valid),
      .waddr(write_cell),
      .wdata(link_wr.next[CIDX_W-1:0]),
      .wmask({CIDX_W{1'b1}})
  );

  // ==========================================================================
  // Read pipeline
  // ==========================================================================

  // A write to the cell being read in the same cycle leaves the macro output
  // undefined, so the written link is taken from the write port instead.
  logic              read_q;
  logic              bypass_q;
  logic [CIDX_W-1:0] bypass_next_q;
  logic              rsp_valid_q;
  logic [CIDX_W-1:0] rsp_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q      <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      read_q      <= link_rd_req.valid;
      rsp_valid_q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    bypass_q      <= link_wr.valid && (write_cell == read_cell);
    bypass_next_q <= link_wr.next[CIDX_W-1:0];
    if (read_q) begin
      rsp_next_q <= bypass_q ? bypass_next_q : table_rdata;
    end
  end

  always_comb begin
    link_rd_rsp       = '0;
    link_rd_rsp.valid = rsp_valid_q;
    link_rd_rsp.next  = CELL_W'(rsp_next_q);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reads and writes
  bqt_qm_link_rsp_latency :
  assert property (link_rd_req.valid |-> ##2 link_rd_rsp.valid)
  else $error("bqt_qm_links: link read not answered two cycles later");

  bqt_qm_link_rsp_from_read :
  assert property (link_rd_rsp.valid |-> $past(link_rd_req.valid, 2))
  else $error("bqt_qm_links: link response without a read two cycles earlier");

  bqt_qm_link_rd_range :
  assert property (link_rd_req.valid |-> int'(link_rd_req.cell_id) < CELLS)
  else $error("bqt_qm_links: link read of cell %0d beyond the buffer", link_rd_req.cell_id);

  bqt_qm_link_wr_range :
  assert property (link_wr.valid |-> int'(link_wr.cell_id) < CELLS && int'(link_wr.next) < CELLS)
  else $error("bqt_qm_links: link write outside the buffer");
`endif

endmodule
