// ============================================================================
// bqt_regs_stats.sv
// Statistics counters and core-side register window
// ============================================================================

module bqt_regs_stats
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG        = BQT_CFG_FULL,
    parameter  type         csr_req_t  = bqt_csr_req_t,
    parameter  type         csr_rsp_t  = bqt_csr_rsp_t,
    parameter  type         in_stat_t  = bqt_in_stat_t,
    parameter  type         out_stat_t = bqt_out_stat_t,
    localparam int unsigned QUEUES     = cfg_queues(CFG),
    localparam int unsigned QUEUE_IW   = (QUEUES > 1) ? $clog2(QUEUES) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               init_done,
    input  logic [COUNT_W-1:0] free_cells,

    input in_stat_t  in_stat,
    input out_stat_t out_stat,

    input  csr_req_t csr_req,
    output csr_rsp_t csr_rsp
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned PORT_IW = (CFG.ports > 1) ? $clog2(CFG.ports) : 1;
  localparam int unsigned NUM_REASONS = 10;
  localparam int unsigned REASON_IW = $clog2(NUM_REASONS);
  localparam int unsigned COUNT32_W = 32;
  localparam int unsigned BYTES_W = 48;
  localparam int unsigned IN_WORD_W = 2 * COUNT32_W;
  localparam int unsigned OUT_WORD_W = COUNT32_W + BYTES_W;

  // Word index within a port or queue block, address bits 4:2
  localparam logic [2:0] PORT_TX_FRAMES_LO = 3'd0;
  localparam logic [2:0] PORT_TX_BYTES_LO = 3'd2;
  localparam logic [2:0] PORT_EXPRESS_LO = 3'd4;
  localparam logic [2:0] PORT_LAST_WORD = 3'd5;
  localparam logic [2:0] QUEUE_ACCEPTED_LO = 3'd0;
  localparam logic [2:0] QUEUE_DROPPED_LO = 3'd2;
  localparam logic [2:0] QUEUE_TX_FRAMES_LO = 3'd4;

  typedef enum logic [1:0] {
    SLAVE_IDLE,
    SLAVE_READ,
    SLAVE_DATA
  } slave_state_e;

  // ==========================================================================
  // Post-reset sweep
  // ==========================================================================

  logic                sweep_valid;
  logic [QUEUE_IW-1:0] sweep_queue_q;
  logic                init_done_q;

  assign sweep_valid = !init_done_q;
  assign init_done   = init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_queue_q <= '0;
      init_done_q   <= 1'b0;
    end else if (sweep_valid) begin
      if (sweep_queue_q == QUEUE_IW'(QUEUES - 1)) begin
        init_done_q <= 1'b1;
      end else begin
        sweep_queue_q <= sweep_queue_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Event registers
  // ==========================================================================

  in_stat_t  in_q;
  out_stat_t out_q;
  logic      unused_in_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q  <= '0;
      out_q <= '0;
    end else begin
      in_q        <= in_stat;
      in_q.valid  <= in_stat.valid & init_done_q;
      out_q       <= out_stat;
      out_q.valid <= out_stat.valid & init_done_q;
    end
  end

  assign unused_in_port = ^in_q.in_port;

  // ==========================================================================
  // Drop counters
  // ==========================================================================

  logic [ NUM_REASONS-1:0][COUNT32_W-1:0] drop_count_q;
  logic                                   drop_hit;
  logic [   REASON_IW-1:0]                drop_index;

  // Counters read by a reason index, zero past the last reason
  logic [2**REASON_IW-1:0][COUNT32_W-1:0] drop_count_padded;

  assign drop_count_padded = (2 ** REASON_IW * COUNT32_W)'(drop_count_q);

  assign drop_hit   = in_q.valid & !in_q.accepted & (in_q.reason >= DROP_INVALID_QUEUE) &
      (in_q.reason <= DROP_EXPRESS_SHARE);
  assign drop_index = REASON_IW'(in_q.reason - DROP_INVALID_QUEUE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count_q <= '0;
    end else if (drop_hit) begin
      drop_count_q[drop_index] <= drop_count_padded[drop_index] + 1'b1;
    end
  end

  // ==========================================================================
  // Port counters
  // ==========================================================================

  logic [CFG.ports-1:0][COUNT32_W-1:0] port_frames_q;
  logic [CFG.ports-1:0][  BYTES_W-1:0] port_bytes_q;
  logic [CFG.ports-1:0][COUNT32_W-1:0] port_express_q;
  logic                                port_hit;
  logic [  PORT_IW-1:0]                port_index;

  assign port_hit   = out_q.valid & (32'(out_q.port) < CFG.ports);
  assign port_index = PORT_IW'(out_q.port);

  // Counters read by a port index, zero past the last port
  logic [2**PORT_IW-1:0][COUNT32_W-1:0] port_frames_padded;
  logic [2**PORT_IW-1:0][  BYTES_W-1:0] port_bytes_padded;
  logic [2**PORT_IW-1:0][COUNT32_W-1:0] port_express_padded;

  assign port_frames_padded  = (2 ** PORT_IW * COUNT32_W)'(port_frames_q);
  assign port_bytes_padded   = (2 ** PORT_IW * BYTES_W)'(port_bytes_q);
  assign port_express_padded = (2 ** PORT_IW * COUNT32_W)'(port_express_q);

  // The port's counts are read in the cycle of the event and written back in
  // the next one. Events come at most every other cycle, so a read never
  // misses a pending write.
  logic                 port_update_q;
  logic [  PORT_IW-1:0] port_update_index_q;
  logic [    LEN_W-1:0] port_update_length_q;
  logic                 port_update_express_q;
  logic [COUNT32_W-1:0] port_frames_old_q;
  logic [  BYTES_W-1:0] port_bytes_old_q;
  logic [COUNT32_W-1:0] port_express_old_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_update_q <= 1'b0;
    end else begin
      port_update_q <= port_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (port_hit) begin
      port_update_index_q   <= port_index;
      port_update_length_q  <= out_q.length;
      port_update_express_q <= out_q.express;
      port_frames_old_q     <= port_frames_padded[port_index];
      port_bytes_old_q      <= port_bytes_padded[port_index];
      port_express_old_q    <= port_express_padded[port_index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_frames_q  <= '0;
      port_bytes_q   <= '0;
      port_express_q <= '0;
    end else if (port_update_q) begin
      port_frames_q[port_update_index_q] <= port_frames_old_q + 1'b1;
      port_bytes_q[port_update_index_q] <= BYTES_W'(wide_count_add(
          WIDE_COUNT_W'(port_bytes_old_q), port_update_length_q
      ));
      if (port_update_express_q) begin
        port_express_q[port_update_index_q] <= port_express_old_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Per-queue counters
  // ==========================================================================

  logic                  in_queue_hit;
  logic                  out_queue_hit;
  logic                  in_read_valid;
  logic                  in_read_grant;
  logic [ IN_WORD_W-1:0] in_read_data;
  logic                  out_read_valid;
  logic                  out_read_grant;
  logic [OUT_WORD_W-1:0] out_read_data;
  logic [  QUEUE_IW-1:0] read_queue_q;

  assign in_queue_hit  = in_q.valid & (32'(in_q.qid) < QUEUES);
  assign out_queue_hit = out_q.valid & (32'(out_q.qid) < QUEUES);

  // Accepted in the low half, dropped in the high half
  bqt_regs_qcount #(
      .CFG     (CFG),
      .FIRST_W (COUNT32_W),
      .SECOND_W(COUNT32_W)
  ) u_in_count (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep_valid (sweep_valid),
      .sweep_queue (sweep_queue_q),
      .event_valid (in_queue_hit),
      .event_queue (QUEUE_IW'(in_q.qid)),
      .event_first (LEN_W'(in_q.accepted)),
      .event_second(LEN_W'(!in_q.accepted)),
      .read_valid  (in_read_valid),
      .read_queue  (read_queue_q),
      .read_grant  (in_read_grant),
      .read_data   (in_read_data)
  );

  // Transmitted frames in the low half, bytes in the high part
  bqt_regs_qcount #(
      .CFG     (CFG),
      .FIRST_W (COUNT32_W),
      .SECOND_W(BYTES_W)
  ) u_out_count (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep_valid (sweep_valid),
      .sweep_queue (sweep_queue_q),
      .event_valid (out_queue_hit),
      .event_queue (QUEUE_IW'(out_q.qid)),
      .event_first (LEN_W'(1)),
      .event_second(out_q.length),
      .read_valid  (out_read_valid),
      .read_queue  (read_queue_q),
      .read_grant  (out_read_grant),
      .read_data   (out_read_data)
  );

  // ==========================================================================
  // Register decode
  // ==========================================================================

  logic [          15:0] offset;
  logic                  unused_request;
  logic                  is_queue;
  logic [  QUEUE_IW-1:0] queue_index;
  logic [           2:0] word;
  logic                  is_high;
  logic                  counter;
  logic [           2:0] low_word;
  logic                  mapped;
  logic                  needs_ram;
  logic                  loads_hold;
  logic [CSR_DATA_W-1:0] value;
  logic [CSR_DATA_W-1:0] hold_value;
  logic [CSR_DATA_W-1:0] hold_q;
  logic [           4:0] drop_reason;
  logic [    PORT_W-1:0] port_number;
  logic [   PORT_IW-1:0] read_port;
  logic [ REASON_IW-1:0] read_reason;

  assign offset         = csr_req.addr[15:0];
  assign drop_reason    = offset[7:3];
  assign port_number    = offset[8:5];
  assign read_port      = PORT_IW'(port_number);
  assign read_reason    = REASON_IW'(drop_reason - 1'b1);
  assign is_queue       = (csr_req.addr[19:18] == WIN_QSTAT);
  assign queue_index    = QUEUE_IW'(csr_req.addr[17:5]);
  assign word           = csr_req.addr[4:2];
  assign is_high        = word[0];
  assign low_word       = {word[2:1], 1'b0};

  // Writes are refused whole and addresses are word aligned
  assign unused_request = ^{csr_req.wdata, csr_req.strb, offset[1:0]};

  always_comb begin
    mapped     = 1'b0;
    counter    = 1'b0;
    value      = '0;
    hold_value = '0;
    if (is_queue) begin
      mapped  = (32'(csr_req.addr[17:5]) < QUEUES);
      counter = 1'b1;
    end else if (offset[15:2] == REG_FREE_CELLS[15:2]) begin
      mapped = 1'b1;
      value  = CSR_DATA_W'(free_cells);
    end else if (offset[15:8] == REG_DROP_BASE[15:8] && drop_reason != 5'd0 &&
                 32'(drop_reason) <= NUM_REASONS) begin
      mapped  = 1'b1;
      counter = 1'b1;
      value   = drop_count_padded[read_reason];
    end else if (offset[15:9] == REG_PSTAT_BASE[15:9] && 32'(port_number) < CFG.ports &&
                 word <= PORT_LAST_WORD) begin
      mapped  = 1'b1;
      counter = 1'b1;
      unique case (low_word)
        PORT_TX_FRAMES_LO: value = port_frames_padded[read_port];
        PORT_TX_BYTES_LO: begin
          value      = port_bytes_padded[read_port][31:0];
          hold_value = CSR_DATA_W'(port_bytes_padded[read_port][BYTES_W-1:32]);
        end
        PORT_EXPRESS_LO:   value = port_express_padded[read_port];
        default:           ;
      endcase
    end
    if (counter && is_high) begin
      value = hold_q;
    end
  end

  assign needs_ram  = is_queue & !is_high;
  assign loads_hold = counter & !is_high;

  // ==========================================================================
  // Register access
  // ==========================================================================

  slave_state_e                  slave_q;
  logic                          read_out_q;
  logic         [           2:0] read_word_q;
  logic                          start;
  logic                          rsp_done_q;
  logic                          rsp_error_q;
  logic         [CSR_DATA_W-1:0] rsp_rdata_q;
  logic         [CSR_DATA_W-1:0] ram_value;
  logic         [CSR_DATA_W-1:0] ram_hold;

  assign start          = csr_req.valid & !rsp_done_q & (slave_q == SLAVE_IDLE);
  assign in_read_valid  = (slave_q == SLAVE_READ) & !read_out_q;
  assign out_read_valid = (slave_q == SLAVE_READ) & read_out_q;

  always_comb begin
    ram_value = '0;
    ram_hold  = '0;
    unique case (read_word_q)
      QUEUE_ACCEPTED_LO:  ram_value = in_read_data[COUNT32_W-1:0];
      QUEUE_DROPPED_LO:   ram_value = in_read_data[IN_WORD_W-1:COUNT32_W];
      QUEUE_TX_FRAMES_LO: ram_value = out_read_data[COUNT32_W-1:0];
      default: begin
        ram_value = out_read_data[COUNT32_W+31:COUNT32_W];
        ram_hold  = CSR_DATA_W'(out_read_data[OUT_WORD_W-1:COUNT32_W+32]);
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_q      <= SLAVE_IDLE;
      read_out_q   <= 1'b0;
      read_word_q  <= '0;
      read_queue_q <= '0;
      hold_q       <= '0;
      rsp_done_q   <= 1'b0;
      rsp_error_q  <= 1'b0;
      rsp_rdata_q  <= '0;
    end else begin
      rsp_done_q <= 1'b0;
      unique case (slave_q)
        SLAVE_IDLE: begin
          if (start) begin
            if (!mapped || csr_req.write) begin
              rsp_done_q  <= 1'b1;
              rsp_error_q <= 1'b1;
              rsp_rdata_q <= '0;
            end else if (needs_ram) begin
              read_out_q   <= word[2];
              read_word_q  <= word;
              read_queue_q <= queue_index;
              slave_q      <= SLAVE_READ;
            end else begin
              rsp_done_q  <= 1'b1;
              rsp_error_q <= 1'b0;
              rsp_rdata_q <= value;
              if (loads_hold) begin
                hold_q <= hold_value;
              end
            end
          end
        end
        SLAVE_READ: begin
          if (in_read_grant || out_read_grant) begin
            slave_q <= SLAVE_DATA;
          end
        end
        SLAVE_DATA: begin
          rsp_done_q  <= 1'b1;
          rsp_error_q <= 1'b0;
          rsp_rdata_q <= ram_value;
          hold_q      <= ram_hold;
          slave_q     <= SLAVE_IDLE;
        end
        default: begin
          slave_q <= SLAVE_IDLE;
        end
      endcase
    end
  end

  always_comb begin
    csr_rsp       = '0;
    csr_rsp.done  = rsp_done_q;
    csr_rsp.error = rsp_error_q;
    csr_rsp.rdata = rsp_rdata_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_stats_in_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) in_stat.valid |=> !in_stat.valid)
  else $error("two admission statistics in consecutive cycles");

  bqt_stats_out_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) out_stat.valid |=> !out_stat.valid)
  else $error("two transmit statistics in consecutive cycles");

  bqt_stats_port_update_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) port_update_q |-> !port_hit)
  else $error("port counter read while its update is pending");

  bqt_stats_quiet_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done_q |-> !in_stat.valid && !out_stat.valid)
  else $error("statistics event before the sweep finished");

  bqt_stats_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done_q |=> init_done_q)
  else $error("init_done fell without a reset");

  bqt_stats_done_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_done_q |-> csr_req.valid)
  else $error("statistics done without a request");

  bqt_stats_no_request_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_q |-> !csr_req.valid)
  else $error("register access during the statistics sweep");
`endif

endmodule
