// ============================================================================
// bqt_deq_csr.sv
// Dequeue registers, port enables and credits
// ============================================================================

module bqt_deq_csr
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG          = BQT_CFG_FULL,
    parameter  type         csr_req_t    = bqt_csr_req_t,
    parameter  type         csr_rsp_t    = bqt_csr_rsp_t,
    localparam int unsigned PORTS        = CFG.ports,
    localparam int unsigned PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Register access
    input  csr_req_t csr_req,
    output csr_rsp_t csr_rsp,

    // Credits
    input  logic [       PORTS-1:0] credit_return,
    input  logic [       PORTS-1:0] frame_open,
    input  logic                    take_valid,
    input  logic [PORT_INDEX_W-1:0] take_port,
    output logic [       PORTS-1:0] credit_ok,
    output logic [       PORTS-1:0] credit_hungry,
    output logic [       PORTS-1:0] port_enable
);

  // ==========================================================================
  // Register fields
  // ==========================================================================

  localparam int unsigned CREDIT_W = 8;
  localparam int unsigned SUM_W = CREDIT_W + 1;
  localparam logic [CREDIT_W-1:0] LIMIT_RESET = CREDIT_W'(32);
  localparam int unsigned ENABLE_BIT = 0;
  localparam int unsigned LIMIT_LSB = 8;
  localparam int unsigned PORT_LSB = 2;
  localparam int unsigned BLOCK_LSB = 6;
  localparam int unsigned OFFSET_W = 16;

  logic [           PORTS-1:0]               enable;
  logic [           PORTS-1:0][CREDIT_W-1:0] limit;
  logic [           PORTS-1:0][CREDIT_W-1:0] credits;
  logic [           PORTS-1:0]               credit_err;

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic [        OFFSET_W-1:0]               offset;
  logic [OFFSET_W-1:BLOCK_LSB]               block;
  logic [    PORT_INDEX_W-1:0]               index;
  logic                                      in_window;
  logic                                      port_in_range;
  logic                                      hit_ctrl;
  logic                                      hit_credits;
  logic                                      hit_err;
  logic                                      mapped;
  logic                                      accept;
  logic                                      write_ctrl;
  logic                                      write_err;
  logic [      CSR_DATA_W-1:0]               read_data;
  logic                                      unused_strb;

  // Byte strobes are ignored because every write writes the whole word
  assign unused_strb   = ^csr_req.strb;

  assign offset        = csr_req.addr[OFFSET_W-1:0];
  assign block         = offset[OFFSET_W-1:BLOCK_LSB];
  assign index         = offset[PORT_LSB+:PORT_INDEX_W];
  assign in_window     = csr_req.addr[CSR_ADDR_W-1:OFFSET_W] == WIN_DEQ && offset[1:0] == 2'b00;
  assign port_in_range = int'(offset[BLOCK_LSB-1:PORT_LSB]) < PORTS;
  assign hit_ctrl      = in_window && port_in_range && block == DEQ_PORT_CTRL[OFFSET_W-1:BLOCK_LSB];
  assign hit_credits   = in_window && port_in_range && block == DEQ_CREDITS[OFFSET_W-1:BLOCK_LSB];
  assign hit_err       = in_window && offset == DEQ_CREDIT_ERR;
  assign mapped        = hit_ctrl || hit_credits || hit_err;

  // Take a held request once, in the cycle before done
  assign accept        = csr_req.valid && !csr_rsp.done;
  assign write_ctrl    = accept && csr_req.write && hit_ctrl;
  assign write_err     = accept && csr_req.write && hit_err;

  // Read by a port index, zero past the last port
  logic [2**PORT_INDEX_W-1:0]               enable_padded;
  logic [2**PORT_INDEX_W-1:0][CREDIT_W-1:0] limit_padded;
  logic [2**PORT_INDEX_W-1:0][CREDIT_W-1:0] credits_padded;

  assign enable_padded  = (2 ** PORT_INDEX_W)'(enable);
  assign limit_padded   = (2 ** PORT_INDEX_W * CREDIT_W)'(limit);
  assign credits_padded = (2 ** PORT_INDEX_W * CREDIT_W)'(credits);

  always_comb begin
    read_data = '0;
    if (hit_ctrl) begin
      read_data[ENABLE_BIT]          = enable_padded[index];
      read_data[LIMIT_LSB+:CREDIT_W] = limit_padded[index];
    end else if (hit_credits) begin
      read_data[CREDIT_W-1:0] = credits_padded[index];
    end else if (hit_err) begin
      read_data[PORTS-1:0] = credit_err;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
    end else begin
      csr_rsp.done  <= accept;
      csr_rsp.error <= accept && (!mapped || (csr_req.write && hit_credits));
      csr_rsp.rdata <= (accept && !csr_req.write) ? read_data : '0;
    end
  end

  // ==========================================================================
  // Enables and credits
  // ==========================================================================

  logic [PORTS-1:0]               enable_next;
  logic [PORTS-1:0][CREDIT_W-1:0] limit_next;
  logic [PORTS-1:0][CREDIT_W-1:0] credits_next;
  logic [PORTS-1:0]               credit_err_next;

  // The count is clamped to the limit that holds in the next cycle, so a
  // lowered limit never leaves the count above it. Only a return that would
  // pass the limit sets the sticky error.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic             selected;
      logic             load;
      logic             give;
      logic             take;
      logic [SUM_W-1:0] sum;
      selected       = write_ctrl && index == PORT_INDEX_W'(p);
      load           = selected && !enable[p] && csr_req.wdata[ENABLE_BIT];
      // A disabled port still takes returns until its started frame is read
      give           = credit_return[p] && (enable[p] || frame_open[p]);
      take           = take_valid && take_port == PORT_INDEX_W'(p);
      enable_next[p] = enable[p];
      limit_next[p]  = limit[p];
      if (selected) begin
        enable_next[p] = csr_req.wdata[ENABLE_BIT];
        limit_next[p]  = csr_req.wdata[LIMIT_LSB+:CREDIT_W];
      end

      sum                = {1'b0, credits[p]} + SUM_W'(give) - SUM_W'(take);
      credit_err_next[p] = credit_err[p];
      if (write_err && csr_req.wdata[p]) begin
        credit_err_next[p] = 1'b0;
      end
      if (load) begin
        credits_next[p] = limit_next[p];
      end else if (sum > {1'b0, limit_next[p]}) begin
        credits_next[p] = limit_next[p];
        if (give) begin
          credit_err_next[p] = 1'b1;
        end
      end else begin
        credits_next[p] = sum[CREDIT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable     <= '0;
      limit      <= {PORTS{LIMIT_RESET}};
      credits    <= '0;
      credit_err <= '0;
      init_done  <= 1'b0;
    end else begin
      enable     <= enable_next;
      limit      <= limit_next;
      credits    <= credits_next;
      credit_err <= credit_err_next;
      init_done  <= 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      credit_ok[p]     = credits[p] != '0;
      credit_hungry[p] = credits[p] > (limit[p] >> 1);
    end
  end

  assign port_enable = enable;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar p = 0; p < PORTS; p++) begin : g_assert

    bqt_deq_credits_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n) credits[p] <= limit[p])
    else $error("port %0d holds %0d credits above its limit %0d", p, credits[p], limit[p]);

    bqt_deq_credit_taken_when_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        take_valid && take_port == PORT_INDEX_W'(p) |-> credits[p] != '0)
    else $error("port %0d read without a credit", p);

  end

  bqt_deq_csr_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rsp.done |=> !csr_rsp.done)
  else $error("register response longer than one cycle");

  bqt_deq_take_port_range :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> int'(take_port) < PORTS)
  else $error("credit taken on port %0d beyond the configured ports", take_port);
`endif

endmodule
