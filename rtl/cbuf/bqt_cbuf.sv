// ============================================================================
// bqt_cbuf.sv
// Eight-bank cell buffer with registered crossbars
// ============================================================================

module bqt_cbuf
  import bqt_pkg::*;
#(
    parameter bqt_cfg_t CFG           = BQT_CFG_FULL,
    parameter type      cell_wr_t     = bqt_cell_wr_t,
    parameter type      cell_rd_req_t = bqt_cell_rd_req_t,
    parameter type      cell_rd_rsp_t = bqt_cell_rd_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  cell_wr_t     cell_wr,
    input  cell_rd_req_t rd_req,
    output cell_rd_rsp_t rd_rsp
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned BANK_CELLS = CFG.bank_cells;
  localparam int unsigned INDEX_BITS = $clog2(BANK_CELLS);
  localparam int unsigned BANK_BITS = $clog2(BANKS);

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [BANK_BITS-1:0] bank_t;

  // ==========================================================================
  // Write crossbar
  // ==========================================================================

  logic                write_valid_q;
  bank_t               write_bank_q;
  index_t              write_index_q;
  logic   [DATA_W-1:0] write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_bank_q  <= '0;
    end else begin
      write_valid_q <= cell_wr.valid;
      write_bank_q  <= cell_wr.cell_id[INDEX_BITS+:BANK_BITS];
    end
  end

  always_ff @(posedge clk) begin
    if (cell_wr.valid) begin
      write_index_q <= cell_wr.cell_id[INDEX_BITS-1:0];
      write_data_q  <= cell_wr.data;
    end
  end

  // ==========================================================================
  // Read request
  // ==========================================================================

  logic   read_valid_q;
  bank_t  read_bank_q;
  index_t read_index_q;
  logic   data_valid_q;
  bank_t  data_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_bank_q  <= '0;
      data_valid_q <= 1'b0;
      data_bank_q  <= '0;
    end else begin
      read_valid_q <= rd_req.valid;
      read_bank_q  <= rd_req.cell_id[INDEX_BITS+:BANK_BITS];
      data_valid_q <= read_valid_q;
      data_bank_q  <= read_bank_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_req.valid) begin
      read_index_q <= rd_req.cell_id[INDEX_BITS-1:0];
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic [BANKS-1:0][DATA_W-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank

    logic   write_here;
    logic   read_here;
    index_t address;

    assign write_here = write_valid_q && (write_bank_q == bank_t'(b));
    assign read_here  = read_valid_q && (read_bank_q == bank_t'(b));

    // A write wins a collision, which the allocator never lets happen
    assign address    = write_here ? write_index_q : read_index_q;

    bqt_ram_sp #(
        .DEPTH(BANK_CELLS),
        .WIDTH(DATA_W)
    ) u_bank (
        .clk  (clk),
        .en   (write_here || read_here),
        .we   (write_here),
        .addr (address),
        .wdata(write_data_q),
        .rdata(bank_rdata[b])
    );

  end

  // ==========================================================================
  // Read crossbar
  // ==========================================================================

  logic              rsp_valid_q;
  logic [DATA_W-1:0] rsp_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= data_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      rsp_data_q <= bank_rdata[data_bank_q];
    end
  end

  always_comb begin
    rd_rsp       = '0;
    rd_rsp.valid = rsp_valid_q;
    rd_rsp.data  = rsp_data_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert ((1 << BANK_BITS) == BANKS && (1 << INDEX_BITS) == BANK_CELLS)
    else $fatal(1, "bqt_cbuf needs powers of two");
  end

  bqt_cbuf_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_valid_q && read_valid_q && (write_bank_q == read_bank_q)))
  else $error("cell write and read in bank %0d in one cycle", write_bank_q);

  bqt_cbuf_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cell_wr.valid || (int'(cell_wr.cell_id) < cfg_cells(
      CFG
  )))
  else $error("cell write %0d beyond the buffer", cell_wr.cell_id);

  bqt_cbuf_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rd_req.valid || (int'(rd_req.cell_id) < cfg_cells(
      CFG
  )))
  else $error("cell read %0d beyond the buffer", rd_req.cell_id);

  // Coverage
  bqt_cbuf_cov_write_beside_read :
  cover property (@(posedge clk) disable iff (!rst_n) write_valid_q && read_valid_q);
`endif

endmodule
