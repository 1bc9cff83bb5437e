// ============================================================================
// bqt_adm_tables.sv
// Per-queue tables, release updates and count writes
// ============================================================================

module bqt_adm_tables
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG       = BQT_CFG_FULL,
    parameter  type         release_t = bqt_release_t,
    parameter  int unsigned FRAMES    = 8,
    parameter  int unsigned PAIR_W    = 5,
    localparam int unsigned TAG_W     = $clog2(FRAMES),
    localparam int unsigned QUEUES    = cfg_queues(CFG),
    localparam int unsigned QADDR_W   = $clog2(QUEUES),
    localparam int unsigned QCFG_W    = 10,
    localparam int unsigned AVG_W     = COUNT_W + 8
) (
    input  logic clk,
    input  logic rst_n,
    input  logic phase,
    output logic init_done,

    // Decision reads on phase 0
    input  logic               read_valid,
    input  logic [QADDR_W-1:0] read_queue,
    output logic [COUNT_W-1:0] count_data,
    output logic [  AVG_W-1:0] average_data,

    // Decision write-back, averages on phase 1 and counts on phase 0
    input logic                            update_valid,
    input logic [QADDR_W-1:0]              update_queue,
    input logic [  AVG_W-1:0]              update_value,
    input logic                            charge_valid,
    input logic                            charge_park,
    input logic [QADDR_W-1:0]              charge_queue,
    input logic [  TAG_W-1:0]              charge_tag,
    input logic [COUNT_W-1:0]              charge_held,
    input logic [COUNT_W-1:0]              charge_value,
    input logic [ FRAMES-1:0][CELLS_W-1:0] frame_cells,
    input logic [ FRAMES-1:0]              frame_complete,

    // Waiting charge not yet written
    output logic               parked_valid,
    output logic [QADDR_W-1:0] parked_queue,
    output logic [  TAG_W-1:0] parked_tag,

    // Table writes of this cycle
    output logic               release_write,
    output logic [QADDR_W-1:0] release_queue,
    output logic [COUNT_W-1:0] release_count,
    output logic               charge_write,
    output logic [QADDR_W-1:0] charge_write_queue,
    output logic [COUNT_W-1:0] charge_write_data,
    output logic               average_write,
    output logic [QADDR_W-1:0] average_waddr,
    output logic [  AVG_W-1:0] average_wdata,

    // Frame releases
    input  release_t                release_in,
    input  logic      [        7:0] lossless_cfg,
    output logic                    release_valid,
    output logic      [CELLS_W-1:0] release_cells,
    output bqt_pool_e               release_pool,
    output logic                    release_lossless,
    output logic      [ PAIR_W-1:0] release_pair,
    output logic      [ PORT_W-1:0] release_xport,

    // Queue configuration, read by decisions on phase 0 and by register
    // access in the phase 1 slot
    output logic               qcfg_slot,
    input  logic               qcfg_valid,
    input  logic               qcfg_write,
    input  logic [QADDR_W-1:0] qcfg_index,
    input  logic [ QCFG_W-1:0] qcfg_wdata,
    output logic [ QCFG_W-1:0] qcfg_rdata
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam logic [QCFG_W-1:0] QCFG_RESET = 10'h011;
  localparam logic [QID_W-1:0] QUEUE_END = QID_W'(QUEUES);

  // Lossless classes whose priority matches
  function automatic logic [1:0] class_match(logic [7:0] config_bits, logic [PRIO_W-1:0] prio);
    logic [1:0] match;
    match[0] = config_bits[3] && (config_bits[2:0] == prio);
    match[1] = (CFG.lossless_classes > 1) && config_bits[7] && (config_bits[6:4] == prio);
    return match;
  endfunction

  function automatic logic [PAIR_W-1:0] pair_index(logic [PORT_W-1:0] port, logic second);
    return PAIR_W'(int'(port) * CFG.lossless_classes + int'(second));
  endfunction

  // ==========================================================================
  // Post-reset sweep
  // ==========================================================================

  logic               sweep_q;
  logic [QADDR_W-1:0] sweep_index_q;
  logic               init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q       <= 1'b1;
      sweep_index_q <= '0;
      init_done_q   <= 1'b0;
    end else if (sweep_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == QADDR_W'(QUEUES - 1)) begin
        sweep_q     <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done = init_done_q;

  // ==========================================================================
  // Per-queue tables
  // ==========================================================================

  logic [ QCFG_W-1:0] qcfg_rd;
  logic [COUNT_W-1:0] count_rdata;
  logic [  AVG_W-1:0] average_rdata;
  logic               qcfg_en;
  logic               qcfg_we;
  logic [QADDR_W-1:0] qcfg_addr;
  logic [ QCFG_W-1:0] qcfg_wd;

  logic               count_read;
  logic               count_write;
  logic [QADDR_W-1:0] count_waddr;
  logic [COUNT_W-1:0] count_wdata;
  logic [QADDR_W-1:0] count_raddr;

  logic               average_en;

  logic               release_pending_q;
  logic [QADDR_W-1:0] release_queue_q;
  logic               release_regular_q;

  always_comb begin
    qcfg_en   = 1'b0;
    qcfg_we   = 1'b0;
    qcfg_addr = read_queue;
    qcfg_wd   = qcfg_wdata;
    if (sweep_q) begin
      qcfg_en   = 1'b1;
      qcfg_we   = 1'b1;
      qcfg_addr = sweep_index_q;
      qcfg_wd   = QCFG_RESET;
    end else if (!phase) begin
      qcfg_en = read_valid;
    end else begin
      qcfg_en   = qcfg_valid;
      qcfg_we   = qcfg_write;
      qcfg_addr = qcfg_index;
    end
  end

  assign qcfg_slot = phase && !sweep_q;
  assign qcfg_rdata = qcfg_rd;
  assign count_data = count_rdata;
  assign average_data = average_rdata;

  bqt_ram_sp #(
      .DEPTH(QUEUES),
      .WIDTH(QCFG_W)
  ) u_qcfg (
      .clk  (clk),
      .en   (qcfg_en),
      .we   (qcfg_we),
      .addr (qcfg_addr),
      .wdata(qcfg_wd),
      .rdata(qcfg_rd)
  );

  // Phase 0 reads for decisions, phase 1 reads for releases
  always_comb begin
    count_read  = 1'b0;
    count_raddr = read_queue;
    if (!sweep_q) begin
      if (!phase) begin
        count_read = read_valid;
      end else begin
        count_read  = release_pending_q && release_regular_q;
        count_raddr = release_queue_q;
      end
    end
  end

  bqt_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(COUNT_W)
  ) u_count (
      .clk  (clk),
      .re   (count_read),
      .raddr(count_raddr),
      .rdata(count_rdata),
      .we   (count_write),
      .waddr(count_waddr),
      .wdata(count_wdata),
      .wmask('1)
  );

  // Phase 0 reads for decisions, phase 1 write-back
  always_comb begin
    average_en    = 1'b0;
    average_write = 1'b0;
    average_waddr = read_queue;
    average_wdata = update_value;
    if (sweep_q) begin
      average_en    = 1'b1;
      average_write = 1'b1;
      average_waddr = sweep_index_q;
      average_wdata = '0;
    end else if (!phase) begin
      average_en = read_valid;
    end else begin
      average_write = update_valid;
      average_en    = update_valid;
      average_waddr = update_queue;
    end
  end

  bqt_ram_sp #(
      .DEPTH(QUEUES),
      .WIDTH(AVG_W)
  ) u_average (
      .clk  (clk),
      .en   (average_en),
      .we   (average_write),
      .addr (average_waddr),
      .wdata(average_wdata),
      .rdata(average_rdata)
  );

  // ==========================================================================
  // Queue count charge
  // ==========================================================================

  // A frame still receiving beats when its decision comes back waits here
  // for its last beat. Only the frame at the ingress can be in this state.
  logic               wait_valid_q;
  logic [QADDR_W-1:0] wait_queue_q;
  logic [  TAG_W-1:0] wait_tag_q;
  logic [COUNT_W-1:0] wait_held_q;
  logic [COUNT_W-1:0] wait_data_q;
  logic               wait_ready_q;
  logic               wait_write;
  logic [COUNT_W-1:0] wait_current;

  assign wait_write = wait_valid_q && wait_ready_q && !phase;
  assign parked_valid = wait_valid_q && !wait_write;
  assign parked_queue = wait_queue_q;
  assign parked_tag = wait_tag_q;
  assign wait_current = (release_write && (release_queue == wait_queue_q)) ?
      release_count : wait_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= 1'b0;
      wait_queue_q <= '0;
      wait_tag_q   <= '0;
      wait_held_q  <= '0;
      wait_data_q  <= '0;
      wait_ready_q <= 1'b0;
    end else if (charge_park) begin
      wait_valid_q <= 1'b1;
      wait_queue_q <= charge_queue;
      wait_tag_q   <= charge_tag;
      wait_held_q  <= charge_held;
      wait_ready_q <= 1'b0;
    end else if (wait_write) begin
      wait_valid_q <= 1'b0;
      wait_ready_q <= 1'b0;
    end else if (wait_valid_q) begin
      wait_held_q  <= wait_current;
      wait_data_q  <= wait_current + COUNT_W'(frame_cells[wait_tag_q]);
      wait_ready_q <= frame_complete[wait_tag_q];
    end
  end

  // ==========================================================================
  // Releases
  // ==========================================================================

  // A release reads its count in a phase 1 slot, takes the new value into a
  // flop on phase 0 and writes it on the next phase 1, so that no table
  // write depends on a table read in the same cycle.
  logic      [CELLS_W-1:0] release_cells_q;
  bqt_pool_e               release_pool_q;
  logic      [ PORT_W-1:0] release_port_q;
  logic      [ PRIO_W-1:0] release_prio_q;

  logic                    fetch_valid_q;
  logic      [QADDR_W-1:0] fetch_queue_q;
  logic                    fetch_regular_q;
  logic      [CELLS_W-1:0] fetch_cells_q;
  bqt_pool_e               fetch_pool_q;
  logic      [ PORT_W-1:0] fetch_port_q;
  logic      [ PRIO_W-1:0] fetch_prio_q;
  logic                    fetch_forward_q;
  logic      [COUNT_W-1:0] fetch_forward_data_q;
  logic      [COUNT_W-1:0] fetch_current;

  logic                    store_valid_q;
  logic      [QADDR_W-1:0] store_queue_q;
  logic                    store_regular_q;
  logic      [COUNT_W-1:0] store_count_q;
  logic      [CELLS_W-1:0] store_cells_q;
  bqt_pool_e               store_pool_q;
  logic                    store_lossless_q;
  logic      [ PAIR_W-1:0] store_pair_q;
  logic                    store_underflow_q;
  logic      [        1:0] fetch_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pending_q <= 1'b0;
      release_queue_q   <= '0;
      release_regular_q <= 1'b0;
      release_cells_q   <= '0;
      release_pool_q    <= POOL_SHARED;
      release_port_q    <= '0;
      release_prio_q    <= '0;
    end else if (release_in.valid) begin
      release_pending_q <= 1'b1;
      release_queue_q   <= release_in.qid[QADDR_W-1:0];
      release_regular_q <= release_in.qid < QUEUE_END;
      release_cells_q   <= release_in.attr.cells;
      release_pool_q    <= release_in.attr.pool;
      release_port_q    <= release_in.attr.in_port;
      release_prio_q    <= release_in.attr.prio;
    end else if (phase) begin
      release_pending_q <= 1'b0;
    end
  end

  // Count read, phase 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q        <= 1'b0;
      fetch_queue_q        <= '0;
      fetch_regular_q      <= 1'b0;
      fetch_cells_q        <= '0;
      fetch_pool_q         <= POOL_SHARED;
      fetch_port_q         <= '0;
      fetch_prio_q         <= '0;
      fetch_forward_q      <= 1'b0;
      fetch_forward_data_q <= '0;
    end else begin
      fetch_valid_q <= phase && release_pending_q;
      if (phase && release_pending_q) begin
        fetch_queue_q        <= release_queue_q;
        fetch_regular_q      <= release_regular_q;
        fetch_cells_q        <= release_cells_q;
        fetch_pool_q         <= release_pool_q;
        fetch_port_q         <= release_port_q;
        fetch_prio_q         <= release_prio_q;
        fetch_forward_q      <= release_write && (release_queue == release_queue_q);
        fetch_forward_data_q <= release_count;
      end
    end
  end

  // New count, phase 0
  always_comb begin
    if (charge_write && (charge_write_queue == fetch_queue_q)) fetch_current = charge_write_data;
    else if (fetch_forward_q) fetch_current = fetch_forward_data_q;
    else fetch_current = count_rdata;
  end

  assign fetch_match = class_match(lossless_cfg, fetch_prio_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid_q     <= 1'b0;
      store_queue_q     <= '0;
      store_regular_q   <= 1'b0;
      store_count_q     <= '0;
      store_cells_q     <= '0;
      store_pool_q      <= POOL_SHARED;
      store_lossless_q  <= 1'b0;
      store_pair_q      <= '0;
      store_underflow_q <= 1'b0;
    end else begin
      store_valid_q <= fetch_valid_q;
      if (fetch_valid_q) begin
        store_queue_q <= fetch_queue_q;
        store_regular_q <= fetch_regular_q;
        store_count_q <= fetch_current - COUNT_W'(fetch_cells_q);
        store_cells_q <= fetch_cells_q;
        store_pool_q <= fetch_pool_q;
        store_lossless_q  <= (fetch_match != '0)
            && ((PORT_W + 1)'(fetch_port_q) < (PORT_W + 1)'(CFG.ports))
            && ((fetch_pool_q == POOL_SHARED) || (fetch_pool_q == POOL_HEADROOM));
        store_pair_q <= pair_index(fetch_port_q, !fetch_match[0]);
        store_underflow_q <= fetch_regular_q && (fetch_current < COUNT_W'(fetch_cells_q));
      end
    end
  end

  // Pools take a release three cycles after its count write, so that a
  // decision sees a release in its pools exactly when it sees it in its
  // queue count.
  localparam int unsigned EFFECT_DELAY = 3;

  logic [EFFECT_DELAY-1:0]              effect_valid_q;
  logic [EFFECT_DELAY-1:0][CELLS_W-1:0] effect_cells_q;
  logic [EFFECT_DELAY-1:0][ POOL_W-1:0] effect_pool_q;
  logic [EFFECT_DELAY-1:0]              effect_lossless_q;
  logic [EFFECT_DELAY-1:0][ PAIR_W-1:0] effect_pair_q;
  logic [EFFECT_DELAY-1:0][ PORT_W-1:0] effect_xport_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      effect_valid_q    <= '0;
      effect_cells_q    <= '0;
      effect_pool_q     <= '0;
      effect_lossless_q <= '0;
      effect_pair_q     <= '0;
      effect_xport_q    <= '0;
    end else begin
      effect_valid_q[0]    <= store_valid_q;
      effect_cells_q[0]    <= store_cells_q;
      effect_pool_q[0]     <= store_pool_q;
      effect_lossless_q[0] <= store_lossless_q;
      effect_pair_q[0]     <= store_pair_q;
      effect_xport_q[0]    <= PORT_W'(store_queue_q);
      for (int d = 1; d < EFFECT_DELAY; d++) begin
        effect_valid_q[d]    <= effect_valid_q[d-1];
        effect_cells_q[d]    <= effect_cells_q[d-1];
        effect_pool_q[d]     <= effect_pool_q[d-1];
        effect_lossless_q[d] <= effect_lossless_q[d-1];
        effect_pair_q[d]     <= effect_pair_q[d-1];
        effect_xport_q[d]    <= effect_xport_q[d-1];
      end
    end
  end

  assign release_valid = effect_valid_q[EFFECT_DELAY-1];
  assign release_cells = effect_cells_q[EFFECT_DELAY-1];
  assign release_pool = bqt_pool_e'(effect_pool_q[EFFECT_DELAY-1]);
  assign release_lossless = effect_lossless_q[EFFECT_DELAY-1];
  assign release_pair = effect_pair_q[EFFECT_DELAY-1];
  assign release_xport = effect_xport_q[EFFECT_DELAY-1];

  // ==========================================================================
  // Count writes
  // ==========================================================================

  // Releases write on phase 1 and charges on phase 0, both from flops. Each
  // pipeline stage sits on a fixed phase and forwards from one bus only.
  assign release_write = store_valid_q && store_regular_q;
  assign release_queue = store_queue_q;
  assign release_count = store_count_q;

  assign charge_write = charge_valid || wait_write;
  assign charge_write_queue = charge_valid ? charge_queue : wait_queue_q;
  assign charge_write_data = charge_valid ? charge_value : wait_data_q;

  always_comb begin
    count_write = sweep_q || release_write || charge_write;
    if (sweep_q) begin
      count_waddr = sweep_index_q;
      count_wdata = '0;
    end else if (release_write) begin
      count_waddr = release_queue;
      count_wdata = release_count;
    end else begin
      count_waddr = charge_write_queue;
      count_wdata = charge_write_data;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_adm_read_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> !sweep_q && !phase)
  else $error("decision read before the sweep ended or off its phase");

  bqt_adm_update_phase :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> phase)
  else $error("average write-back off its slot phase");

  bqt_adm_charge_phase :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid || charge_park |-> !phase)
  else $error("count charge off its slot phase");

  bqt_adm_release_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n) release_write |-> phase)
  else $error("release write off its slot phase");

  bqt_adm_one_charge_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(charge_valid && wait_write))
  else $error("two queue count charges in one cycle");

  bqt_adm_one_waiting_charge :
  assert property (@(posedge clk) disable iff (!rst_n) charge_park |-> !wait_valid_q)
  else $error("second frame waiting for its count charge");

  bqt_adm_release_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
        release_in.valid |-> !release_pending_q || phase)
  else $error("release arrived before the previous one was read");

  bqt_adm_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(store_valid_q && store_underflow_q))
  else $error("queue count underflow");
`endif

endmodule
