// ============================================================================
// bqt_cls_regs_port.sv
// Per-port frame counters of the classifier
// ============================================================================

module bqt_cls_regs_port
  import bqt_pkg::CSR_DATA_W;
  import bqt_cls_pkg::*;
#(
    parameter bqt_cls_cfg_t CFG         = BQT_CLS_CFG_FULL,
    parameter type          csr_req_t   = bqt_pkg::bqt_csr_req_t,
    parameter type          csr_rsp_t   = bqt_pkg::bqt_csr_rsp_t,
    parameter type          port_stat_t = bqt_cls_port_stat_t
) (
    input logic clk,
    input logic rst_n,

    input port_stat_t port_stat,

    input  csr_req_t csr_req,
    output csr_rsp_t csr_rsp
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned PORT_IW = index_w(PORTS);
  localparam int unsigned OUTCOMES = 2 ** REASON_W;
  localparam int unsigned COUNT_W = 32;

  // Offset bits 15:6 number the 64-byte block of a port, bits 5:2 the counter
  localparam logic [9:0] FIRST_BLOCK = CLS_PSTAT_BASE[15:6];
  localparam logic [3:0] RX_WORD = 4'd0;
  localparam logic [3:0] LAST_WORD = 4'(OUTCOMES);

  // ==========================================================================
  // Event stage
  // ==========================================================================

  // Counted by the low bits of the port
  logic                event_q;
  logic [ PORT_IW-1:0] event_port_q;
  logic [REASON_W-1:0] event_reason_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q        <= 1'b0;
      event_port_q   <= '0;
      event_reason_q <= '0;
    end else begin
      event_q <= port_stat.valid;
      if (port_stat.valid) begin
        event_port_q   <= PORT_IW'(port_stat.port);
        event_reason_q <= port_stat.reason;
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // RX_FRAMES apart from the outcome counters, KEPT at reason 0 and
  // DROP[r] at reason r, so that each event adds one to one of each
  logic [   PORTS-1:0][ COUNT_W-1:0]              rx_q;
  logic [   PORTS-1:0][OUTCOMES-1:0][COUNT_W-1:0] outcome_q;

  logic                                           clear;
  logic [ PORT_IW-1:0]                            clear_port;
  logic                                           clear_rx;
  logic [REASON_W-1:0]                            clear_reason;
  logic                                           clear_rx_hit;
  logic                                           clear_outcome_hit;

  assign clear_rx_hit = clear & clear_rx & (clear_port == event_port_q);
  assign clear_outcome_hit = clear & !clear_rx & (clear_port == event_port_q) &
      (clear_reason == event_reason_q);

  // An event reads its two counters in the cycle after it arrives and writes
  // them back in the next. Events come at most one a slot, so the read never
  // misses the previous write. A clear in the read cycle is seen as zero,
  // and a clear in the write cycle wins over the increment.
  logic                update_q;
  logic [ PORT_IW-1:0] update_port_q;
  logic [REASON_W-1:0] update_reason_q;
  logic [ COUNT_W-1:0] rx_old_q;
  logic [ COUNT_W-1:0] outcome_old_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q <= 1'b0;
    end else begin
      update_q <= event_q;
    end
  end

  always_ff @(posedge clk) begin
    if (event_q) begin
      update_port_q   <= event_port_q;
      update_reason_q <= event_reason_q;
      rx_old_q        <= clear_rx_hit ? '0 : rx_q[event_port_q];
      outcome_old_q   <= clear_outcome_hit ? '0 : outcome_q[event_port_q][event_reason_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_q      <= '0;
      outcome_q <= '0;
    end else begin
      if (update_q) begin
        rx_q[update_port_q] <= rx_old_q + 1'b1;
        outcome_q[update_port_q][update_reason_q] <= outcome_old_q + 1'b1;
      end
      if (clear && clear_rx) begin
        rx_q[clear_port] <= '0;
      end
      if (clear && !clear_rx) begin
        outcome_q[clear_port][clear_reason] <= '0;
      end
    end
  end

  // ==========================================================================
  // Register decode
  // ==========================================================================

  logic [           9:0] block;
  logic [           9:0] port_number;
  logic [           3:0] word;
  logic                  mapped;
  logic [   PORT_IW-1:0] read_port;
  logic [  REASON_W-1:0] read_reason;
  logic [CSR_DATA_W-1:0] value;
  logic                  unused_request;

  assign block          = csr_req.addr[15:6];
  assign port_number    = block - FIRST_BLOCK;
  assign word           = csr_req.addr[5:2];
  assign read_port      = PORT_IW'(port_number);
  assign read_reason    = REASON_W'(word - 1'b1);
  assign mapped         = (block >= FIRST_BLOCK) & (32'(port_number) < PORTS) & (word <= LAST_WORD);

  // Any written value clears, and the crossing refuses unaligned addresses
  assign unused_request = ^{csr_req.wdata, csr_req.strb, csr_req.addr[1:0]};

  always_comb begin
    value = '0;
    if (mapped) begin
      if (word == RX_WORD) begin
        value = rx_q[read_port];
      end else begin
        value = outcome_q[read_port][read_reason];
      end
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  logic                  start;
  logic                  rsp_done_q;
  logic                  rsp_error_q;
  logic [CSR_DATA_W-1:0] rsp_rdata_q;

  assign start = csr_req.valid & !rsp_done_q;

  // The clear lands in the cycle of done, registered for timing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear        <= 1'b0;
      clear_port   <= '0;
      clear_rx     <= 1'b0;
      clear_reason <= '0;
      rsp_done_q   <= 1'b0;
      rsp_error_q  <= 1'b0;
      rsp_rdata_q  <= '0;
    end else begin
      clear      <= start & mapped & csr_req.write;
      rsp_done_q <= start;
      if (start) begin
        clear_port   <= read_port;
        clear_rx     <= (word == RX_WORD);
        clear_reason <= read_reason;
        rsp_error_q  <= !mapped;
        rsp_rdata_q  <= csr_req.write ? '0 : value;
      end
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
  bqt_cls_port_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) port_stat.valid |=> !port_stat.valid)
  else $error("two port statistics in consecutive cycles");

  bqt_cls_port_update_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) update_q |-> !event_q)
  else $error("port counter read while its update is pending");

  bqt_cls_port_done_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_done_q |-> csr_req.valid)
  else $error("port counter done without a request");

  bqt_cls_port_event_mapped :
  assert property (@(posedge clk) disable iff (!rst_n) event_q |-> 32'(event_port_q) < PORTS)
  else $error("event of a port index beyond the configuration");

  bqt_cls_port_clear_mapped :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> 32'(clear_port) < PORTS)
  else $error("clear of a port beyond the configuration");
`endif

endmodule
