// ============================================================================
// calloc_formal.sv
// Proof harness of the cell allocator at two banks
// ============================================================================

module calloc_formal
  import bqt_pkg::*;
(
    input logic              clk,
    input logic              alloc_req,
    input logic              read_valid,
    input logic [BANK_W-1:0] read_number,
    input logic              free_valid,
    input logic [CELL_W-1:0] free_cell
);

  // ==========================================================================
  // Configuration
  // ==========================================================================

  localparam bqt_cfg_t CFG = '{
      ports: 2,
      sites: 4,
      services: 8,
      banks: 2,
      bank_cells: 4,
      max_frame_cells: 144,
      express_depth: 16,
      desc_depth: 2,
      wred_profiles: 16,
      lossless_classes: 2
  };

  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned BANK_CELLS = CFG.bank_cells;
  localparam int unsigned CELLS = cfg_cells(CFG);

  // ==========================================================================
  // Design
  // ==========================================================================

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic                         init_done;
  bqt_alloc_rsp_t               alloc_rsp;
  bqt_read_bank_t               read_bank;
  bqt_free_t                    free_in;
  logic           [COUNT_W-1:0] free_cells;

  assign read_bank = '{valid: read_valid, bank: read_number};
  assign free_in   = '{valid: free_valid, cell_id: free_cell};

  bqt_calloc #(
      .CFG(CFG)
  ) u_calloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .alloc_req (alloc_req),
      .alloc_rsp (alloc_rsp),
      .read_bank (read_bank),
      .free_in   (free_in),
      .free_cells(free_cells)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Cells held by the environment, and those it has returned once
  logic [  CELLS-1:0] owned = '0;
  logic [  CELLS-1:0] reused = '0;
  logic               taken;
  logic [COUNT_W-1:0] owned_count;

  assign taken = alloc_req && alloc_rsp.valid;

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < CELLS; c++) begin
      if (taken && alloc_rsp.cell_id == CELL_W'(c)) begin
        owned[c] <= 1'b1;
      end else if (free_valid && free_cell == CELL_W'(c)) begin
        owned[c]  <= 1'b0;
        reused[c] <= 1'b1;
      end
    end
  end

  always_comb begin
    owned_count = '0;
    for (int unsigned c = 0; c < CELLS; c++) begin
      owned_count += COUNT_W'(owned[c]);
    end
  end

  // Only held cells are returned, and the read bank is a real bank
  always_comb begin
    assume (!free_valid || (int'(free_cell) < CELLS && owned[free_cell]));
    assume (!read_valid || int'(read_number) < BANKS);
  end

  // ==========================================================================
  // Reachable corners
  // ==========================================================================

  // The properties are the allocator's own assertions. These corners show
  // that the assumptions leave them something to hold on.
  always_comb begin
    if (rst_n) begin
      cover (owned == '1);
      cover (taken && reused[alloc_rsp.cell_id]);
      cover (init_done && read_valid && !alloc_rsp.valid && free_cells != '0);
      cover (owned_count == COUNT_W'(CELLS - 1) && taken);
    end
  end

endmodule
