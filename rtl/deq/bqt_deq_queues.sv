// ============================================================================
// bqt_deq_queues.sv
// Per-port scheduled and express descriptor FIFOs
// ============================================================================

module bqt_deq_queues
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG          = BQT_CFG_FULL,
    parameter  type         desc_t       = bqt_desc_t,
    parameter  type         xdesc_t      = bqt_xdesc_t,
    localparam int unsigned PORTS        = CFG.ports,
    localparam int unsigned PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int unsigned LIST_DEPTH   = NUM_PRIOS * CFG.desc_depth,
    localparam int unsigned LIST_INDEX_W = $clog2(LIST_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Arrivals
    input desc_t                             desc,
    input xdesc_t                            xdesc,
    input logic   [PORTS-1:0][NUM_PRIOS-1:0] pfc_pause,

    // Pop at frame start
    input logic                    pop_valid,
    input logic                    pop_express,
    input logic [PORT_INDEX_W-1:0] pop_port,
    input logic [      PRIO_W-1:0] pop_prio,
    input logic [LIST_INDEX_W-1:0] pop_index,

    // Heads offered for the next frame start
    output logic [PORTS-1:0]                   express_ready,
    output logic [PORTS-1:0][      CELL_W-1:0] express_packet,
    output logic [PORTS-1:0]                   express_single,
    output logic [PORTS-1:0]                   sched_ready,
    output logic [PORTS-1:0][      PRIO_W-1:0] sched_prio,
    output logic [PORTS-1:0][LIST_INDEX_W-1:0] sched_index,
    output logic [PORTS-1:0][      CELL_W-1:0] sched_packet,
    output logic [PORTS-1:0]                   sched_single,

    // Fields of the popped descriptor, one cycle after the pop
    output logic      [QUEUE_W-1:0] head_queue,
    output bqt_attr_t               head_attr,
    output logic      [   TS_W-1:0] head_timestamp
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned DESC_DEPTH = CFG.desc_depth;
  localparam int unsigned SLOT_W = (DESC_DEPTH > 1) ? $clog2(DESC_DEPTH) : 1;
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_DEPTH + 1);
  localparam int unsigned EXPRESS_DEPTH = CFG.express_depth;
  localparam int unsigned EXPRESS_SLOT_W = (EXPRESS_DEPTH > 1) ? $clog2(EXPRESS_DEPTH) : 1;
  localparam int unsigned EXPRESS_COUNT_W = $clog2(EXPRESS_DEPTH + 1);
  localparam int unsigned DESC_RAM_ADDR_W = PORT_INDEX_W + PRIO_W + SLOT_W;
  localparam int unsigned DESC_RAM_W = QUEUE_W + ATTR_W;
  localparam int unsigned EXPRESS_RAM_ADDR_W = PORT_INDEX_W + EXPRESS_SLOT_W;
  localparam int unsigned EXPRESS_RAM_W = ATTR_W + TS_W;

  function automatic logic [SLOT_W-1:0] next_slot(logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(DESC_DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [EXPRESS_SLOT_W-1:0] next_express_slot(logic [EXPRESS_SLOT_W-1:0] slot);
    return (slot == EXPRESS_SLOT_W'(EXPRESS_DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  // ==========================================================================
  // Arrival decode
  // ==========================================================================

  logic [PORT_INDEX_W-1:0] desc_port;
  logic [PORT_INDEX_W-1:0] xdesc_port;
  logic                    desc_single;
  logic                    xdesc_single;

  assign desc_port    = desc.port[PORT_INDEX_W-1:0];
  assign xdesc_port   = xdesc.port[PORT_INDEX_W-1:0];
  assign desc_single  = desc.attr.cells <= CELLS_W'(1);
  assign xdesc_single = xdesc.attr.cells <= CELLS_W'(1);

  // ==========================================================================
  // Scheduled descriptor FIFOs
  // ==========================================================================

  // First cell and one-cell flag stay in flops because the arbiter needs them
  // in the cycle of the grant. The rest of the descriptor is in RAM.
  logic [ PORTS-1:0][NUM_PRIOS-1:0][  DESC_DEPTH-1:0][CELL_W-1:0] desc_first_cell;
  logic [ PORTS-1:0][NUM_PRIOS-1:0][  DESC_DEPTH-1:0]             desc_one_cell;
  logic [ PORTS-1:0][NUM_PRIOS-1:0][      SLOT_W-1:0]             desc_wr_ptr;
  logic [ PORTS-1:0][NUM_PRIOS-1:0][      SLOT_W-1:0]             desc_rd_ptr;
  logic [ PORTS-1:0][NUM_PRIOS-1:0][DESC_COUNT_W-1:0]             desc_count;
  logic [SLOT_W-1:0]                                              desc_wr_slot;
  logic [SLOT_W-1:0]                                              desc_rd_slot;

  // Read by a port number or slot, zero past the last port or slot
  localparam int unsigned PORT_SLOTS = 2 ** PORT_INDEX_W;

  logic [PORT_SLOTS-1:0][NUM_PRIOS-1:0][   SLOT_W-1:0]             desc_wr_padded;
  logic [PORT_SLOTS-1:0][NUM_PRIOS-1:0][   SLOT_W-1:0]             desc_rd_padded;
  logic [     PORTS-1:0][NUM_PRIOS-1:0][2**SLOT_W-1:0][CELL_W-1:0] desc_first_padded;
  logic [     PORTS-1:0][NUM_PRIOS-1:0][2**SLOT_W-1:0]             desc_one_padded;

  assign desc_wr_padded = (PORT_SLOTS * NUM_PRIOS * SLOT_W)'(desc_wr_ptr);
  assign desc_rd_padded = (PORT_SLOTS * NUM_PRIOS * SLOT_W)'(desc_rd_ptr);

  always_comb begin
    desc_first_padded = '0;
    desc_one_padded   = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < NUM_PRIOS; k++) begin
        for (int slot = 0; slot < DESC_DEPTH; slot++) begin
          desc_first_padded[p][k][slot] = desc_first_cell[p][k][slot];
          desc_one_padded[p][k][slot]   = desc_one_cell[p][k][slot];
        end
      end
    end
  end

  assign desc_wr_slot = desc_wr_padded[desc_port][desc.prio];
  assign desc_rd_slot = desc_rd_padded[pop_port][pop_prio];

  always_ff @(posedge clk) begin
    if (desc.valid) begin
      desc_first_cell[desc_port][desc.prio][desc_wr_slot] <= desc.packet;
      desc_one_cell[desc_port][desc.prio][desc_wr_slot]   <= desc_single;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wr_ptr <= '0;
      desc_rd_ptr <= '0;
      desc_count  <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        for (int k = 0; k < NUM_PRIOS; k++) begin
          logic push;
          logic pop;
          push = desc.valid && desc_port == PORT_INDEX_W'(p) && desc.prio == PRIO_W'(k);
          pop = pop_valid && !pop_express && pop_port == PORT_INDEX_W'(p) && pop_prio == PRIO_W'(k);
          if (push) begin
            desc_wr_ptr[p][k] <= next_slot(desc_wr_ptr[p][k]);
          end
          if (pop) begin
            desc_rd_ptr[p][k] <= next_slot(desc_rd_ptr[p][k]);
          end
          desc_count[p][k] <= desc_count[p][k] + DESC_COUNT_W'(push) - DESC_COUNT_W'(pop);
        end
      end
    end
  end

  // ==========================================================================
  // Arrival order per port
  // ==========================================================================

  // Priorities of the waiting descriptors, oldest first. A start removes its
  // entry from the middle when older priorities are paused.
  logic [PORTS-1:0][  LIST_DEPTH-1:0][PRIO_W-1:0] list_prio;
  logic [PORTS-1:0][LIST_COUNT_W-1:0]             list_count;
  logic [PORTS-1:0][  LIST_DEPTH-1:0][PRIO_W-1:0] list_prio_next;
  logic [PORTS-1:0][LIST_COUNT_W-1:0]             list_count_next;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic                    push;
      logic                    remove;
      logic [LIST_COUNT_W-1:0] kept;
      push   = desc.valid && desc_port == PORT_INDEX_W'(p);
      remove = pop_valid && !pop_express && pop_port == PORT_INDEX_W'(p);
      kept   = list_count[p] - LIST_COUNT_W'(remove);
      for (int j = 0; j < LIST_DEPTH; j++) begin
        if (remove && j >= int'(pop_index) && j < LIST_DEPTH - 1) begin
          list_prio_next[p][j] = list_prio[p][j+1];
        end else begin
          list_prio_next[p][j] = list_prio[p][j];
        end
        if (push && kept == LIST_COUNT_W'(j)) begin
          list_prio_next[p][j] = desc.prio;
        end
      end
      list_count_next[p] = kept + LIST_COUNT_W'(push);
    end
  end

  always_ff @(posedge clk) begin
    list_prio <= list_prio_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_count <= '0;
    end else begin
      list_count <= list_count_next;
    end
  end

  // Oldest descriptor whose priority is not paused
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      sched_ready[p] = 1'b0;
      sched_index[p] = '0;
      sched_prio[p]  = '0;
      for (int j = LIST_DEPTH - 1; j >= 0; j--) begin
        if (LIST_COUNT_W'(j) < list_count[p] && !pfc_pause[p][list_prio[p][j]]) begin
          sched_ready[p] = 1'b1;
          sched_index[p] = LIST_INDEX_W'(j);
          sched_prio[p]  = list_prio[p][j];
        end
      end
      sched_packet[p] = desc_first_padded[p][sched_prio[p]][desc_rd_ptr[p][sched_prio[p]]];
      sched_single[p] = desc_one_padded[p][sched_prio[p]][desc_rd_ptr[p][sched_prio[p]]];
    end
  end

  // ==========================================================================
  // Express descriptor FIFOs
  // ==========================================================================

  logic [         PORTS-1:0][    EXPRESS_DEPTH-1:0][CELL_W-1:0] express_first_cell;
  logic [         PORTS-1:0][    EXPRESS_DEPTH-1:0]             express_one_cell;
  logic [         PORTS-1:0][   EXPRESS_SLOT_W-1:0]             express_wr_ptr;
  logic [         PORTS-1:0][   EXPRESS_SLOT_W-1:0]             express_rd_ptr;
  logic [         PORTS-1:0][  EXPRESS_COUNT_W-1:0]             express_count;
  logic [EXPRESS_SLOT_W-1:0]                                    express_wr_slot;
  logic [EXPRESS_SLOT_W-1:0]                                    express_rd_slot;

  // Read by a port number or slot, zero past the last port or slot
  logic [    PORT_SLOTS-1:0][   EXPRESS_SLOT_W-1:0]             express_wr_padded;
  logic [    PORT_SLOTS-1:0][   EXPRESS_SLOT_W-1:0]             express_rd_padded;
  logic [         PORTS-1:0][2**EXPRESS_SLOT_W-1:0][CELL_W-1:0] express_first_padded;
  logic [         PORTS-1:0][2**EXPRESS_SLOT_W-1:0]             express_one_padded;

  assign express_wr_padded = (PORT_SLOTS * EXPRESS_SLOT_W)'(express_wr_ptr);
  assign express_rd_padded = (PORT_SLOTS * EXPRESS_SLOT_W)'(express_rd_ptr);

  always_comb begin
    express_first_padded = '0;
    express_one_padded   = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int slot = 0; slot < EXPRESS_DEPTH; slot++) begin
        express_first_padded[p][slot] = express_first_cell[p][slot];
        express_one_padded[p][slot]   = express_one_cell[p][slot];
      end
    end
  end

  assign express_wr_slot = express_wr_padded[xdesc_port];
  assign express_rd_slot = express_rd_padded[pop_port];

  always_ff @(posedge clk) begin
    if (xdesc.valid) begin
      express_first_cell[xdesc_port][express_wr_slot] <= xdesc.packet;
      express_one_cell[xdesc_port][express_wr_slot]   <= xdesc_single;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      express_wr_ptr <= '0;
      express_rd_ptr <= '0;
      express_count  <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        logic push;
        logic pop;
        push = xdesc.valid && xdesc_port == PORT_INDEX_W'(p);
        pop  = pop_valid && pop_express && pop_port == PORT_INDEX_W'(p);
        if (push) begin
          express_wr_ptr[p] <= next_express_slot(express_wr_ptr[p]);
        end
        if (pop) begin
          express_rd_ptr[p] <= next_express_slot(express_rd_ptr[p]);
        end
        express_count[p] <= express_count[p] + EXPRESS_COUNT_W'(push) - EXPRESS_COUNT_W'(pop);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      express_ready[p]  = express_count[p] != '0;
      express_packet[p] = express_first_padded[p][express_rd_ptr[p]];
      express_single[p] = express_one_padded[p][express_rd_ptr[p]];
    end
  end

  // ==========================================================================
  // Descriptor RAMs
  // ==========================================================================

  logic                          desc_ram_re;
  logic [   DESC_RAM_ADDR_W-1:0] desc_ram_raddr;
  logic [   DESC_RAM_ADDR_W-1:0] desc_ram_waddr;
  logic [        DESC_RAM_W-1:0] desc_ram_rdata;
  logic                          express_ram_re;
  logic [EXPRESS_RAM_ADDR_W-1:0] express_ram_raddr;
  logic [EXPRESS_RAM_ADDR_W-1:0] express_ram_waddr;
  logic [     EXPRESS_RAM_W-1:0] express_ram_rdata;

  assign desc_ram_re    = pop_valid && !pop_express;
  assign desc_ram_raddr = {pop_port, pop_prio, desc_rd_slot};
  assign desc_ram_waddr = {desc_port, desc.prio, desc_wr_slot};

  assign express_ram_re    = pop_valid && pop_express;
  assign express_ram_raddr = {pop_port, express_rd_slot};
  assign express_ram_waddr = {xdesc_port, express_wr_slot};

  bqt_ram_1r1w #(
      .DEPTH(2 ** DESC_RAM_ADDR_W),
      .WIDTH(DESC_RAM_W)
  ) u_desc_ram (
      .clk  (clk),
      .re   (desc_ram_re),
      .raddr(desc_ram_raddr),
      .rdata(desc_ram_rdata),
      .we   (desc.valid),
      .waddr(desc_ram_waddr),
      .wdata({desc.queue, desc.attr}),
      .wmask({DESC_RAM_W{1'b1}})
  );

  bqt_ram_1r1w #(
      .DEPTH(2 ** EXPRESS_RAM_ADDR_W),
      .WIDTH(EXPRESS_RAM_W)
  ) u_express_ram (
      .clk  (clk),
      .re   (express_ram_re),
      .raddr(express_ram_raddr),
      .rdata(express_ram_rdata),
      .we   (xdesc.valid),
      .waddr(express_ram_waddr),
      .wdata({xdesc.attr, xdesc.timestamp}),
      .wmask({EXPRESS_RAM_W{1'b1}})
  );

  // Popped descriptor fields
  logic read_express;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_express <= 1'b0;
    end else if (pop_valid) begin
      read_express <= pop_express;
    end
  end

  always_comb begin
    head_queue     = desc_ram_rdata[DESC_RAM_W-1-:QUEUE_W];
    head_timestamp = express_ram_rdata[TS_W-1:0];
    if (read_express) begin
      head_attr = express_ram_rdata[EXPRESS_RAM_W-1-:ATTR_W];
    end else begin
      head_attr = desc_ram_rdata[ATTR_W-1:0];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [PORTS-1:0][LIST_COUNT_W-1:0] desc_total;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      desc_total[p] = '0;
      for (int k = 0; k < NUM_PRIOS; k++) begin
        desc_total[p] = desc_total[p] + LIST_COUNT_W'(desc_count[p][k]);
      end
    end
  end

  bqt_deq_desc_port_range :
  assert property (@(posedge clk) disable iff (!rst_n) desc.valid |-> int'(desc.port) < PORTS)
  else $error("descriptor for port %0d beyond the configured ports", desc.port);

  bqt_deq_xdesc_port_range :
  assert property (@(posedge clk) disable iff (!rst_n) xdesc.valid |-> int'(xdesc.port) < PORTS)
  else $error("express descriptor for port %0d beyond the configured ports", xdesc.port);

  bqt_deq_desc_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc.valid |-> desc_count[desc_port][desc.prio] < DESC_COUNT_W'(DESC_DEPTH))
  else $error("descriptor FIFO of port %0d priority %0d overflows", desc_port, desc.prio);

  bqt_deq_desc_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_express |-> desc_count[pop_port][pop_prio] != '0)
  else $error("descriptor FIFO of port %0d priority %0d popped empty", pop_port, pop_prio);

  bqt_deq_desc_pop_matches_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_express |->
      LIST_COUNT_W'(pop_index) < list_count[pop_port] && list_prio[pop_port][pop_index] == pop_prio)
  else $error("start of port %0d does not match its arrival order entry", pop_port);

  bqt_deq_express_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      xdesc.valid |-> express_count[xdesc_port] < EXPRESS_COUNT_W'(EXPRESS_DEPTH))
  else $error("express FIFO of port %0d overflows", xdesc_port);

  bqt_deq_express_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && pop_express |-> express_count[pop_port] != '0)
  else $error("express FIFO of port %0d popped empty", pop_port);

  bqt_deq_order_matches_fifos :
  assert property (@(posedge clk) disable iff (!rst_n) desc_total == list_count)
  else $error("arrival order lists disagree with the descriptor FIFOs");

  bqt_deq_desc_cells_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) desc.valid |-> desc.attr.cells != '0)
  else $error("descriptor with zero cells");

  bqt_deq_xdesc_cells_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) xdesc.valid |-> xdesc.attr.cells != '0)
  else $error("express descriptor with zero cells");

  // Upstream room counting keeps a slot from being rewritten in its read cycle
  bqt_deq_desc_ram_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(desc_ram_re && desc.valid && desc_ram_raddr == desc_ram_waddr))
  else $error("descriptor RAM read and write meet on one entry");

  bqt_deq_express_ram_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(express_ram_re && xdesc.valid && express_ram_raddr == express_ram_waddr))
  else $error("express RAM read and write meet on one entry");
`endif

endmodule
