// ============================================================================
// tb.sv
// Cell allocator and buffer unit testbench
// ============================================================================

module tb
  import bqt_pkg::*;
#(
    parameter bit SMALL = 1'b0
);

  // ==========================================================================
  // Configuration
  // ==========================================================================

  localparam bqt_cfg_t CFG_SMALL = '{
      ports: 2,
      sites: 4,
      services: 8,
      banks: 2,
      bank_cells: 8,
      max_frame_cells: 144,
      express_depth: 16,
      desc_depth: 2,
      wred_profiles: 16,
      lossless_classes: 2
  };

  localparam bqt_cfg_t CFG = SMALL ? CFG_SMALL : BQT_CFG_FULL;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned BANK_CELLS = CFG.bank_cells;
  localparam int unsigned CELLS = cfg_cells(CFG);
  localparam int unsigned INDEX_BITS = $clog2(BANK_CELLS);

  // A freed cell is offered again from the third cycle after its return
  localparam int unsigned OFFER_BOUND = 3;
  localparam int unsigned READ_LATENCY = 3;
  localparam longint unsigned WATCHDOG = SMALL ? 200_000 : 400_000;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
  logic                           init_done;
  logic                           alloc_req;
  bqt_alloc_rsp_t                 alloc_rsp;
  bqt_read_bank_t                 read_bank;
  bqt_free_t                      free_in;
  logic             [COUNT_W-1:0] free_cells;
  bqt_cell_wr_t                   cell_wr;
  bqt_cell_rd_req_t               rd_req;
  bqt_cell_rd_rsp_t               rd_rsp;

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

  bqt_cbuf #(
      .CFG(CFG)
  ) u_cbuf (
      .clk    (clk),
      .rst_n  (rst_n),
      .cell_wr(cell_wr),
      .rd_req (rd_req),
      .rd_rsp (rd_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Reference state
  // ==========================================================================

  typedef enum int {
    CELL_FREE,
    CELL_TAKEN,
    CELL_OWNED,
    CELL_READING,
    CELL_FREEING
  } cell_state_e;

  typedef struct {
    int unsigned       id;
    longint unsigned   due;
    logic [DATA_W-1:0] data;
  } read_t;

  typedef struct {
    int unsigned     id;
    longint unsigned due;
  } pending_t;

  cell_state_e                  state             [CELLS];
  logic            [DATA_W-1:0] contents          [CELLS];
  bit                           ready             [CELLS];
  int unsigned                  ready_count       [BANKS];
  int unsigned                  owned_list        [    $];
  int unsigned                  owned_count;
  int unsigned                  owned_place       [CELLS];
  read_t                        reads             [    $];
  pending_t                     pending           [    $];

  longint unsigned              cycle;
  int                           errors;
  int unsigned                  allocations;
  int unsigned                  frees;
  int unsigned                  reads_checked;
  int unsigned                  offer_gaps;
  int unsigned                  read_bank_blocks;

  // Traffic mix of the current phase, in percent
  int unsigned                  alloc_percent;
  int unsigned                  free_percent;
  int unsigned                  read_percent;
  int unsigned                  idle_bank_percent;
  bit                           model_ready;

  int                           planned_read;

  function automatic int unsigned bank_of(int unsigned id);
    return id >> INDEX_BITS;
  endfunction

  function automatic logic [DATA_W-1:0] random_data(int unsigned id);
    logic [DATA_W-1:0] value;
    for (int unsigned i = 0; i < DATA_W; i += 32) value[i+:32] = $urandom();
    value[31:0] = id;
    return value;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void model_reset();
    foreach (state[i]) begin
      state[i] = CELL_FREE;
      ready[i] = 1'b1;
    end
    foreach (ready_count[b]) ready_count[b] = BANK_CELLS;
    owned_list.delete();
    owned_count = 0;
    reads.delete();
    pending.delete();
    planned_read = -1;
  endfunction

  function automatic void own(int unsigned id);
    owned_place[id] = owned_list.size();
    owned_list.push_back(id);
    owned_count = owned_list.size();
  endfunction

  function automatic void disown(int unsigned id);
    int unsigned place;
    int unsigned last;
    place = owned_place[id];
    last = owned_list[owned_list.size()-1];
    owned_list[place] = last;
    owned_place[last] = place;
    void'(owned_list.pop_back());
    owned_count = owned_list.size();
  endfunction

  // Some bank other than the read bank has a cell free long enough
  logic ready_elsewhere;

  always_comb begin
    ready_elsewhere = 1'b0;
    if (model_ready) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (ready_count[b] != 0 && !(read_bank.valid && int'(read_bank.bank) == b)) begin
          ready_elsewhere = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Traffic and checks
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      model_ready <= 1'b0;
      alloc_req   <= 1'b0;
      read_bank   <= '0;
      free_in     <= '0;
      cell_wr     <= '0;
      rd_req      <= '0;
    end else if (!init_done) begin
      if (int'(free_cells) > CELLS) fail("free cell count beyond the buffer during the fill");
    end else begin
      bit             taken;
      int unsigned    taken_cell;
      int             next_read;
      bqt_free_t      next_free;
      bqt_read_bank_t next_bank;

      // Outputs of this cycle
      if (int'(free_cells) != CELLS - owned_list.size()) begin
        fail($sformatf("free_cells %0d, expected %0d", free_cells, CELLS - owned_list.size()));
      end
      if (alloc_rsp.valid && read_bank.valid && bank_of(
              int'(alloc_rsp.cell_id)
          ) == int'(read_bank.bank)) begin
        fail($sformatf("offer %0d in read bank %0d", alloc_rsp.cell_id, read_bank.bank));
      end
      if (ready_elsewhere && !alloc_rsp.valid) begin
        fail("no offer although another bank has a free cell");
      end
      if (!alloc_rsp.valid) begin
        offer_gaps++;
        if (read_bank.valid && ready_count[int'(read_bank.bank)] != 0) read_bank_blocks++;
      end
      if (reads.size() != 0 && reads[0].due == cycle) begin
        read_t expected;
        expected = reads.pop_front();
        if (!rd_rsp.valid) begin
          fail($sformatf("no read data for cell %0d", expected.id));
        end else if (rd_rsp.data !== expected.data) begin
          fail($sformatf("cell %0d read %h, expected %h", expected.id, rd_rsp.data, expected.data));
        end
        state[expected.id] = CELL_OWNED;
        reads_checked++;
      end else if (rd_rsp.valid) begin
        fail("read data without a request");
      end

      // Events of this cycle
      taken = alloc_req && alloc_rsp.valid;
      if (taken) begin
        taken_cell = int'(alloc_rsp.cell_id);
        if (taken_cell >= CELLS) begin
          fail($sformatf("cell %0d beyond the buffer", taken_cell));
          taken = 1'b0;
        end else if (state[taken_cell] != CELL_FREE) begin
          fail($sformatf("cell %0d handed out twice", taken_cell));
          taken = 1'b0;
        end else begin
          state[taken_cell] = CELL_TAKEN;
          if (ready[taken_cell]) begin
            ready[taken_cell] = 1'b0;
            ready_count[bank_of(taken_cell)]--;
          end
          own(taken_cell);
          allocations++;
        end
      end
      if (cell_wr.valid) begin
        state[int'(cell_wr.cell_id)] = CELL_OWNED;
        contents[int'(cell_wr.cell_id)] = cell_wr.data;
      end
      if (rd_req.valid) begin
        read_t entry;
        entry.id   = int'(rd_req.cell_id);
        entry.due  = cycle + longint'(READ_LATENCY);
        entry.data = contents[int'(rd_req.cell_id)];
        reads.push_back(entry);
      end
      if (free_in.valid) begin
        pending_t entry;
        state[int'(free_in.cell_id)] = CELL_FREE;
        disown(int'(free_in.cell_id));
        entry.id  = int'(free_in.cell_id);
        entry.due = cycle + longint'(OFFER_BOUND);
        pending.push_back(entry);
        frees++;
      end

      // Next write, for the cell taken now
      if (taken) begin
        cell_wr <= '{valid: 1'b1, cell_id: CELL_W'(taken_cell), data: random_data(taken_cell)};
      end else begin
        cell_wr <= '0;
      end

      // Next read, announced by the read bank a cycle ahead
      if (planned_read >= 0) begin
        rd_req <= '{valid: 1'b1, cell_id: CELL_W'(planned_read)};
      end else begin
        rd_req <= '0;
      end
      next_read = -1;
      next_bank = '0;
      if (owned_list.size() != 0 && $urandom_range(99, 0) < read_percent) begin
        int unsigned id;
        id = owned_list[$urandom_range(owned_list.size()-1, 0)];
        if (state[id] == CELL_OWNED) begin
          next_read = id;
          state[id] = CELL_READING;
          next_bank = '{valid: 1'b1, bank: BANK_W'(bank_of(id))};
        end
      end
      if (next_read < 0 && $urandom_range(99, 0) < idle_bank_percent) begin
        next_bank = '{valid: 1'b1, bank: BANK_W'($urandom_range(BANKS - 1, 0))};
      end
      planned_read = next_read;
      read_bank <= next_bank;

      // Next free, of a written cell with no read in flight
      next_free = '0;
      if (owned_list.size() != 0 && $urandom_range(99, 0) < free_percent) begin
        int unsigned id;
        id = owned_list[$urandom_range(owned_list.size()-1, 0)];
        if (state[id] == CELL_OWNED) begin
          next_free = '{valid: 1'b1, cell_id: CELL_W'(id)};
          state[id] = CELL_FREEING;
        end
      end
      free_in   <= next_free;
      alloc_req <= ($urandom_range(99, 0) < alloc_percent);

      // Cells freed long enough ago count as ready from the next cycle
      while (pending.size() != 0 && pending[0].due <= cycle + 1) begin
        pending_t entry;
        entry = pending.pop_front();
        if (state[entry.id] == CELL_FREE && !ready[entry.id]) begin
          ready[entry.id] = 1'b1;
          ready_count[bank_of(entry.id)]++;
        end
      end
      model_ready <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  // ==========================================================================
  // Properties shared with the formal proof
  // ==========================================================================

  bqt_tb_offer_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done)
      !(ready_elsewhere && !alloc_rsp.valid))
  else $error("no offer although another bank has a cell free for %0d cycles", OFFER_BOUND);

  bqt_tb_conservation :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done || !model_ready)
      int'(free_cells) + owned_count == CELLS)
  else $error("free and owned cells do not add up to %0d", CELLS);

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic phase(string name, int unsigned alloc, int unsigned free, int unsigned read,
                       int unsigned idle_bank, int unsigned cycles);
    alloc_percent     = alloc;
    free_percent      = free;
    read_percent      = read;
    idle_bank_percent = idle_bank;
    repeat (cycles) @(posedge clk);
    $display("%s at cycle %0d: %0d owned, %0d free, %0d allocations, %0d frees, %0d reads", name,
             cycle, owned_list.size(), free_cells, allocations, frees, reads_checked);
  endtask

  task automatic wait_init();
    longint unsigned start;
    start = cycle;
    while (!init_done) begin
      @(posedge clk);
      if (cycle - start > 64'(BANK_CELLS) + 64'd4) begin
        fail("free lists not filled in time");
        break;
      end
    end
    @(posedge clk);
    if (int'(free_cells) != CELLS) fail($sformatf("%0d free cells after the fill", free_cells));
  endtask

  task automatic drain();
    alloc_percent = 0;
    read_percent  = 20;
    free_percent  = 100;
    while (owned_list.size() != 0) @(posedge clk);
    repeat (8) @(posedge clk);
    if (int'(free_cells) != CELLS) fail($sformatf("%0d free cells after the drain", free_cells));
  endtask

  initial begin
    int unsigned scale;
    errors            = 0;
    cycle             = 0;
    allocations       = 0;
    frees             = 0;
    reads_checked     = 0;
    offer_gaps        = 0;
    read_bank_blocks  = 0;
    alloc_percent     = 0;
    free_percent      = 0;
    read_percent      = 0;
    idle_bank_percent = 0;
    scale             = SMALL ? 1 : 20;

    // Reset is released away from the clock edge
    #1 rst_n = 1'b0;
    #22 rst_n = 1'b1;
    wait_init();

    phase("random", 60, 55, 50, 20, 1000 * scale);
    phase("fill", 95, 10, 30, 30, CELLS + 500 * scale);
    phase("full", 50, 50, 50, 50, 500 * scale);
    phase("drain", 10, 90, 40, 20, CELLS + 500 * scale);
    phase("busy", 100, 100, 100, 0, 1000 * scale);
    drain();

    // Reset in mid-traffic
    phase("refill", 90, 40, 50, 20, CELLS / 2);
    @(negedge clk);
    #2 rst_n = 1'b0;
    #20 rst_n = 1'b1;
    wait_init();
    phase("after", 60, 55, 50, 20, 1000 * scale);
    drain();

    $display(
        "%0d allocations, %0d frees, %0d reads, %0d cycles without offer (%0d by the read bank)",
        allocations, frees, reads_checked, offer_gaps, read_bank_blocks);
    if (allocations == 0 || reads_checked == 0) fail("no traffic");
    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #1;
    while (cycle < WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG);
  end

endmodule
