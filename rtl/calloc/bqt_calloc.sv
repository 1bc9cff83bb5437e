// ============================================================================
// bqt_calloc.sv
// Per-bank free lists and write bank choice
// ============================================================================

// The proof reads the design with the synthesis macro set and keeps these
// checks through its own macro, because they are one-expression properties
`ifdef SYNTHESIS
`ifdef BQT_FORMAL
`define BQT_CALLOC_CHECKS
`endif
`else
`define BQT_CALLOC_CHECKS
`endif

module bqt_calloc
  import bqt_pkg::*;
#(
    parameter bqt_cfg_t CFG         = BQT_CFG_FULL,
    parameter type      alloc_rsp_t = bqt_alloc_rsp_t,
    parameter type      read_bank_t = bqt_read_bank_t,
    parameter type      free_t      = bqt_free_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    input  logic       alloc_req,
    output alloc_rsp_t alloc_rsp,
    input  read_bank_t read_bank,
    input  free_t      free_in,

    output logic [COUNT_W-1:0] free_cells
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned BANK_CELLS = CFG.bank_cells;
  localparam int unsigned CELLS = cfg_cells(CFG);
  localparam int unsigned INDEX_BITS = $clog2(BANK_CELLS);
  localparam int unsigned BANK_BITS = $clog2(BANKS);
  localparam int unsigned LEVEL_W = $clog2(BANK_CELLS + 1);

  // Three cells per bank keep one bank offering every cycle across the
  // two-cycle refill from its free list.
  localparam int unsigned PREFETCH = 3;
  localparam int unsigned HELD_W = 2;

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [LEVEL_W-1:0] level_t;

  // Cell IDs are {bank, index} with zeros above
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_BITS-1:0] bank_of(logic [CELL_W-1:0] cell_id);
    return cell_id[INDEX_BITS+:BANK_BITS];
  endfunction

  function automatic index_t index_of(logic [CELL_W-1:0] cell_id);
    return cell_id[INDEX_BITS-1:0];
  endfunction

  function automatic logic [BANK_BITS+INDEX_BITS-1:0] cell_number(logic [CELL_W-1:0] cell_id);
    return cell_id[BANK_BITS+INDEX_BITS-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Fill after reset
  // ==========================================================================

  logic   filling_q;
  index_t fill_index_q;
  logic   fill_last;

  assign fill_last = filling_q && (fill_index_q == index_t'(BANK_CELLS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filling_q    <= 1'b1;
      fill_index_q <= '0;
    end else if (filling_q) begin
      fill_index_q <= fill_index_q + index_t'(1);
      if (fill_last) begin
        filling_q <= 1'b0;
      end
    end
  end

  assign init_done = !filling_q;

  // ==========================================================================
  // Offer
  // ==========================================================================

  // One precomputed offer per possible read bank, and one for no read
  logic [   BANKS:0]             offer_valid_q;
  logic [   BANKS:0][ BANKS-1:0] offer_bank_q;
  logic [   BANKS:0][CELL_W-1:0] offer_cell_q;
  logic                          read_known;
  logic                          offer_valid;
  logic [ BANKS-1:0]             offer_bank;
  logic [CELL_W-1:0]             offer_cell;
  logic                          taken;
  logic [ BANKS-1:0]             taken_bank;

  assign read_known = read_bank.valid && (int'(read_bank.bank) < BANKS);

  always_comb begin
    offer_valid = offer_valid_q[BANKS];
    offer_bank  = offer_bank_q[BANKS];
    offer_cell  = offer_cell_q[BANKS];
    for (int unsigned r = 0; r < BANKS; r++) begin
      if (read_known && (read_bank.bank == BANK_W'(r))) begin
        offer_valid = offer_valid_q[r];
        offer_bank  = offer_bank_q[r];
        offer_cell  = offer_cell_q[r];
      end
    end
  end

  always_comb begin
    alloc_rsp         = '0;
    alloc_rsp.valid   = offer_valid;
    alloc_rsp.cell_id = offer_cell;
  end

  assign taken      = alloc_req && offer_valid;
  assign taken_bank = taken ? offer_bank : '0;

  // ==========================================================================
  // Free lists and prefetched cells
  // ==========================================================================

  index_t             push_index;
  logic   [BANKS-1:0] avail_next;
  index_t [BANKS-1:0] head_next;
  level_t [BANKS-1:0] bank_free_q;
  logic   [BANKS-1:0] avail_q;
`ifdef BQT_CALLOC_CHECKS
  index_t [BANKS-1:0] head_now;
`endif

  assign push_index = filling_q ? fill_index_q : index_of(free_in.cell_id);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank

    index_t              head_q;
    index_t              tail_q;
    level_t              stored_q;
    logic                fetching_q;
    logic   [HELD_W-1:0] held_q;
    index_t              prefetch_q [PREFETCH];
    logic                push;
    logic                pop;
    logic                take;
    index_t              landing;
    logic   [HELD_W-1:0] held_after;
    index_t              shifted    [PREFETCH];

    assign push = filling_q || (free_in.valid && (bank_of(free_in.cell_id) == BANK_BITS'(b)));
    assign pop  = (stored_q != '0) && ((held_q + HELD_W'(fetching_q)) < HELD_W'(PREFETCH));
    assign take = taken_bank[b];

    // Free list
    bqt_ram_1r1w #(
        .DEPTH(BANK_CELLS),
        .WIDTH(INDEX_BITS)
    ) u_fifo (
        .clk  (clk),
        .re   (pop),
        .raddr(head_q),
        .rdata(landing),
        .we   (push),
        .waddr(tail_q),
        .wdata(push_index),
        .wmask({INDEX_BITS{1'b1}})
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q         <= '0;
        tail_q         <= '0;
        stored_q       <= '0;
        fetching_q     <= 1'b0;
        held_q         <= '0;
        bank_free_q[b] <= '0;
      end else begin
        head_q         <= head_q + index_t'(pop);
        tail_q         <= tail_q + index_t'(push);
        stored_q       <= stored_q + level_t'(push) - level_t'(pop);
        fetching_q     <= pop;
        held_q         <= held_after + HELD_W'(fetching_q);
        bank_free_q[b] <= bank_free_q[b] + level_t'(push) - level_t'(take);
      end
    end

    // Prefetched cells, oldest first. A cell read from the free list lands
    // behind the cells still held.
    assign held_after = held_q - HELD_W'(take);

    always_comb begin
      for (int unsigned k = 0; k < PREFETCH; k++) begin
        shifted[k] = (take && (k + 1 < PREFETCH)) ? prefetch_q[k+1] : prefetch_q[k];
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned k = 0; k < PREFETCH; k++) begin
        if (fetching_q && (held_after == HELD_W'(k))) begin
          prefetch_q[k] <= landing;
        end else begin
          prefetch_q[k] <= shifted[k];
        end
      end
    end

    assign avail_next[b] = (held_after != '0) || fetching_q;
    assign head_next[b]  = (held_after == '0) ? landing : shifted[0];
    assign avail_q[b]    = (held_q != '0);

`ifdef BQT_CALLOC_CHECKS
    assign head_now[b] = prefetch_q[0];

    // Consecutive cycles in which the bank has free cells but none held
    logic       starved;
    logic [1:0] starved_cycles_q;

    assign starved = (bank_free_q[b] != '0) && (held_q == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        starved_cycles_q <= '0;
      end else if (!starved) begin
        starved_cycles_q <= '0;
      end else if (starved_cycles_q != '1) begin
        starved_cycles_q <= starved_cycles_q + 2'd1;
      end
    end

    bqt_calloc_bank_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_free_q[b] == stored_q + level_t'(fetching_q) + level_t'(held_q))
    else
      $error(
          "bank %0d: %0d free cells, %0d stored, %0d fetching, %0d held",
          b,
          bank_free_q[b],
          stored_q,
          fetching_q,
          held_q
      );

    bqt_calloc_pop_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n) !pop || (stored_q != '0))
    else $error("bank %0d: pop from an empty free list", b);

    bqt_calloc_push_not_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        !push || (stored_q != level_t'(BANK_CELLS)))
    else $error("bank %0d: push to a full free list", b);

    bqt_calloc_fifo_no_collision :
    assert property (@(posedge clk) disable iff (!rst_n) !(pop && push && (head_q == tail_q)))
    else $error("bank %0d: free list read and write of one entry", b);

    bqt_calloc_held_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(fetching_q && (held_after == HELD_W'(PREFETCH))))
    else $error("bank %0d: cell landed with no room", b);

    bqt_calloc_take_held :
    assert property (@(posedge clk) disable iff (!rst_n) !take || (held_q != '0))
    else $error("bank %0d: cell taken with none held", b);

    // A bank with free cells goes at most two cycles without one held
    bqt_calloc_prefetch_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !(starved && (starved_cycles_q >= 2'd2)))
    else $error("bank %0d: free cells but none prefetched for three cycles", b);
`endif

  end

  // ==========================================================================
  // Bank choice for the next cycle
  // ==========================================================================

  // Bank b is preferred over bank c when it has more free cells, ties to
  // the lower index. The counts lag the offer by one cycle.
  logic [BANKS-1:0][BANKS-1:0] better;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned c = 0; c < BANKS; c++) begin
        if (b == c) begin
          better[b][c] = 1'b1;
        end else if (b < c) begin
          better[b][c] = (bank_free_q[b] >= bank_free_q[c]);
        end else begin
          better[b][c] = (bank_free_q[b] > bank_free_q[c]);
        end
      end
    end
  end

  logic                       offer_enable;
  logic [BANKS:0]             offer_valid_next;
  logic [BANKS:0][ BANKS-1:0] offer_bank_next;
  logic [BANKS:0][CELL_W-1:0] offer_cell_next;

  assign offer_enable = !filling_q || fill_last;

  always_comb begin
    for (int unsigned r = 0; r <= BANKS; r++) begin
      logic [BANKS-1:0] candidates;
      candidates = avail_next;
      if (r < BANKS) begin
        candidates[r] = 1'b0;
      end
      offer_valid_next[r] = offer_enable && (candidates != '0);
      offer_cell_next[r]  = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        offer_bank_next[r][b] = candidates[b] && ((better[b] | ~candidates) == '1);
        if (offer_bank_next[r][b]) begin
          offer_cell_next[r] = offer_cell_next[r] | CELL_W'({BANK_BITS'(b), head_next[b]});
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= '0;
      offer_bank_q  <= '0;
    end else begin
      offer_valid_q <= offer_valid_next;
      offer_bank_q  <= offer_bank_next;
    end
  end

  always_ff @(posedge clk) begin
    offer_cell_q <= offer_cell_next;
  end

  // ==========================================================================
  // Free cell count
  // ==========================================================================

  logic [COUNT_W-1:0] free_cells_q;
  logic [COUNT_W-1:0] pushed;

  assign pushed = filling_q ? COUNT_W'(BANKS) : COUNT_W'(free_in.valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cells_q <= '0;
    end else begin
      free_cells_q <= free_cells_q + pushed - COUNT_W'(taken);
    end
  end

  assign free_cells = free_cells_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef BQT_CALLOC_CHECKS
  initial begin
    assert (BANKS >= 2 && (1 << BANK_BITS) == BANKS && (1 << INDEX_BITS) == BANK_CELLS)
    else $fatal(1, "bqt_calloc needs two or more banks and powers of two");
  end

  // Ownership of every cell, for the checks only
  logic        [CELLS-1:0] allocated_q;
  int unsigned             used_q;
  level_t      [BANKS-1:0] bank_free_prev_q;

  // The bitmap reset is a single wide constant, which is intended
  /* verilator lint_off WIDTHCONCAT */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      used_q      <= 0;
    end else begin
      if (taken) begin
        allocated_q[cell_number(alloc_rsp.cell_id)] <= 1'b1;
      end
      if (free_in.valid) begin
        allocated_q[cell_number(free_in.cell_id)] <= 1'b0;
      end
      used_q <= used_q + 32'(taken) - 32'(free_in.valid);
    end
  end
  /* verilator lint_on WIDTHCONCAT */

  always_ff @(posedge clk) begin
    bank_free_prev_q <= bank_free_q;
  end

  // Offer as seen from the current state
  logic        [BANKS-1:0] excluded;
  logic                    offer_is_head;
  logic                    offer_is_best;
  int unsigned             bank_free_sum;

  always_comb begin
    excluded = '0;
    if (read_known) begin
      excluded[BANK_BITS'(read_bank.bank)] = 1'b1;
    end
    offer_is_head = 1'b1;
    offer_is_best = 1'b1;
    bank_free_sum = 0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_free_sum += int'(bank_free_q[b]);
    end
    if (alloc_rsp.valid) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (bank_of(alloc_rsp.cell_id) == BANK_BITS'(b)) begin
          offer_is_head = (index_of(alloc_rsp.cell_id) == head_now[b]);
          for (int unsigned c = 0; c < BANKS; c++) begin
            if (avail_q[c] && !excluded[c] && c != b) begin
              if ((c < b) ? (bank_free_prev_q[c] >= bank_free_prev_q[b]) :
                  (bank_free_prev_q[c] > bank_free_prev_q[b])) begin
                offer_is_best = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  logic offer_in_read_bank;
  logic offer_allocated;
  logic free_allocated;

  assign offer_in_read_bank = excluded[bank_of(alloc_rsp.cell_id)];
  assign offer_allocated    = allocated_q[cell_number(alloc_rsp.cell_id)];
  assign free_allocated     = allocated_q[cell_number(free_in.cell_id)];

  // Cells in use per bank, and the cells freed in the last two cycles
  level_t [BANKS-1:0]             bank_used_q;
  logic   [      1:0]             freed_valid_q;
  logic   [      1:0][CELL_W-1:0] freed_cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_used_q   <= '0;
      freed_valid_q <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        logic took;
        logic gave;
        took = taken && (bank_of(alloc_rsp.cell_id) == BANK_BITS'(b));
        gave = free_in.valid && (bank_of(free_in.cell_id) == BANK_BITS'(b));
        bank_used_q[b] <= bank_used_q[b] + level_t'(took) - level_t'(gave);
      end
      freed_valid_q[0] <= free_in.valid;
      freed_valid_q[1] <= freed_valid_q[0];
    end
  end

  always_ff @(posedge clk) begin
    freed_cell_q[0] <= free_in.cell_id;
    freed_cell_q[1] <= freed_cell_q[0];
  end

  // A bank outside the read bank that holds a free cell freed three or more
  // cycles ago, or never taken, must have a cell on offer
  logic settled_elsewhere;

  always_comb begin
    settled_elsewhere = 1'b0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      level_t recent;
      recent = '0;
      for (int unsigned k = 0; k < 2; k++) begin
        logic counted;
        counted = freed_valid_q[k] && !allocated_q[cell_number(freed_cell_q[k])];
        if (k == 1 && freed_valid_q[0] && (freed_cell_q[0] == freed_cell_q[1])) begin
          counted = 1'b0;
        end
        if (counted && (bank_of(freed_cell_q[k]) == BANK_BITS'(b))) begin
          recent = recent + level_t'(1);
        end
      end
      if (!excluded[b] && (level_t'(BANK_CELLS) - bank_used_q[b] > recent)) begin
        settled_elsewhere = 1'b1;
      end
    end
  end

  // Cycles since reset, saturating past the fill
  int unsigned cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= 0;
    end else if (cycles_q <= BANK_CELLS) begin
      cycles_q <= cycles_q + 1;
    end
  end

  bqt_calloc_offer_not_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_rsp.valid && offer_in_read_bank))
  else $error("offer %0d in read bank %0d", alloc_rsp.cell_id, read_bank.bank);

  bqt_calloc_offer_unallocated :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_rsp.valid && offer_allocated))
  else $error("offer of allocated cell %0d", alloc_rsp.cell_id);

  bqt_calloc_offer_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alloc_rsp.valid || (int'(alloc_rsp.cell_id) < CELLS))
  else $error("offer of cell %0d beyond the buffer", alloc_rsp.cell_id);

  bqt_calloc_free_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) !(free_in.valid && !free_allocated))
  else $error("cell %0d freed while free", free_in.cell_id);

  bqt_calloc_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !free_in.valid || (int'(free_in.cell_id) < CELLS))
  else $error("free of cell %0d beyond the buffer", free_in.cell_id);

  bqt_calloc_free_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !(free_in.valid && filling_q))
  else $error("cell freed before the free lists were filled");

  bqt_calloc_read_bank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !read_bank.valid || (int'(read_bank.bank) < BANKS))
  else $error("read bank %0d beyond the banks", read_bank.bank);

  bqt_calloc_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      filling_q || (int'(free_cells) + used_q == CELLS))
  else $error("%0d free and %0d used cells", free_cells, used_q);

  bqt_calloc_bank_sum :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_cells) == bank_free_sum)
  else $error("%0d free cells, banks hold %0d", free_cells, bank_free_sum);

  bqt_calloc_offer_when_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      filling_q || (alloc_rsp.valid == ((avail_q & ~excluded) != '0)))
  else $error("offer %0d with banks holding %b", alloc_rsp.valid, avail_q & ~excluded);

  bqt_calloc_offer_is_head :
  assert property (@(posedge clk) disable iff (!rst_n) offer_is_head)
  else $error("offer %0d is not the oldest cell held by its bank", alloc_rsp.cell_id);

  bqt_calloc_offer_is_best :
  assert property (@(posedge clk) disable iff (!rst_n) offer_is_best)
  else $error("offer %0d is not in the bank with most free cells", alloc_rsp.cell_id);

  bqt_calloc_offer_after_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      filling_q || alloc_rsp.valid || !settled_elsewhere)
  else $error("no offer while a bank outside the read bank has a settled free cell");

  bqt_calloc_init_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !(filling_q && (cycles_q > BANK_CELLS)))
  else $error("free lists not filled after %0d cycles", BANK_CELLS);

  // Coverage
  logic offer_diverted;

  assign offer_diverted = taken && read_known && offer_valid_q[BANKS] &&
      offer_bank_q[BANKS][BANK_BITS'(read_bank.bank)];

  bqt_calloc_cov_write_diverted :
  cover property (@(posedge clk) disable iff (!rst_n) offer_diverted);

  bqt_calloc_cov_no_offer_read_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      !filling_q && read_known && !alloc_rsp.valid && avail_q != '0);
`endif

endmodule

`undef BQT_CALLOC_CHECKS
