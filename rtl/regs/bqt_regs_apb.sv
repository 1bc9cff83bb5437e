// ============================================================================
// bqt_regs_apb.sv
// APB4 slave and APB half of the register bridge
// ============================================================================

module bqt_regs_apb
  import bqt_pkg::*;
#(
    // Kept for a uniform interface, nothing in this module depends on size
    /* verilator lint_off UNUSEDPARAM */
    parameter bqt_cfg_t CFG       = BQT_CFG_FULL,
    /* verilator lint_on UNUSEDPARAM */
    parameter type      csr_req_t = bqt_csr_req_t,
    parameter logic [CSR_DATA_W-1:0] ID_VALUE = BQT_ID_VALUE
) (
    input logic pclk,
    input logic presetn,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [CSR_ADDR_W-1:0] paddr,
    input  logic [CSR_DATA_W-1:0] pwdata,
    output logic                  pready,
    output logic [CSR_DATA_W-1:0] prdata,
    output logic                  pslverr,

    // Bridge, driven from core-domain flops
    output csr_req_t                  cross_req,
    input  logic     [           1:0] cross_state,
    input  logic     [CSR_DATA_W-1:0] cross_rdata,
    input  logic                      cross_error,
    input  logic                      cross_ready,
    output logic                      cross_ready_echo
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // Core bridge states as seen here, Gray coded in the bridge
  localparam logic [1:0] BRIDGE_IDLE = 2'b00;
  localparam logic [1:0] BRIDGE_BUSY = 2'b01;
  localparam logic [1:0] BRIDGE_RESP = 2'b11;

  // Cycles after reset before the bridge is trusted idle
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT,
    APB_DONE
  } apb_state_e;

  // ==========================================================================
  // Synchronizers
  // ==========================================================================

  logic       core_ready_sync;
  logic [1:0] bridge_state;

  bqt_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ready_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (cross_ready),
      .q    (core_ready_sync)
  );

  assign cross_ready_echo = core_ready_sync;

  // Resets to busy so that nothing is launched before the real state arrives
  bqt_sync #(
      .WIDTH      (2),
      .RESET_VALUE(BRIDGE_BUSY)
  ) u_state_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    (cross_state),
      .q    (bridge_state)
  );

  // ==========================================================================
  // Local registers
  // ==========================================================================

  logic                  live_q;
  logic                  access;
  logic                  local_hit;
  logic                  local_error;
  logic [CSR_DATA_W-1:0] local_rdata;
  logic [CSR_DATA_W-1:0] scratch_q;

  assign access = psel & penable & live_q;

  always_comb begin
    local_hit   = 1'b0;
    local_error = 1'b0;
    local_rdata = '0;
    // Unaligned addresses are refused here, so no window sees them
    if (paddr[1:0] != 2'b00) begin
      local_hit   = 1'b1;
      local_error = 1'b1;
    end else if (paddr[CSR_ADDR_W-1:16] == {(CSR_ADDR_W - 16) {1'b0}}) begin
      unique case (paddr[15:2])
        REG_ID[15:2]: begin
          local_hit   = 1'b1;
          local_error = pwrite;
          local_rdata = ID_VALUE;
        end
        REG_STATUS[15:2]: begin
          local_hit   = 1'b1;
          local_error = pwrite;
          local_rdata = {{(CSR_DATA_W - 1) {1'b0}}, core_ready_sync};
        end
        REG_SCRATCH[15:2]: begin
          local_hit   = 1'b1;
          local_rdata = scratch_q;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      live_q    <= 1'b0;
      scratch_q <= '0;
    end else begin
      live_q <= 1'b1;
      if (access && local_hit && pwrite && !local_error) begin
        scratch_q <= pwdata;
      end
    end
  end

  // ==========================================================================
  // Core access
  // ==========================================================================

  apb_state_e                  state_q;
  logic       [  SETTLE_W-1:0] settle_q;
  logic                        settled;
  logic                        bridge_free;
  logic                        core_access;
  logic                        launch;
  logic                        reject;
  logic                        req_q;
  logic                        hold_write_q;
  logic       [CSR_ADDR_W-1:0] hold_addr_q;
  logic       [CSR_DATA_W-1:0] hold_wdata_q;
  logic                        resp_error_q;
  logic       [CSR_DATA_W-1:0] resp_rdata_q;

  // A request cut off by our own reset may still reach the core. The wait
  // after reset lets the bridge show it busy before a new request is
  // launched, which holds while pclk runs below two thirds of the core clock,
  // and lets the ready synchronizer fill before an access is refused.
  assign settled     = (settle_q == SETTLE_W'(SETTLE_CYCLES));
  assign bridge_free = settled & (bridge_state == BRIDGE_IDLE);
  assign core_access = access & !local_hit & (state_q == APB_IDLE);
  assign launch      = core_access & core_ready_sync & bridge_free;
  assign reject      = core_access & settled & !core_ready_sync;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      state_q      <= APB_IDLE;
      settle_q     <= '0;
      req_q        <= 1'b0;
      resp_error_q <= 1'b0;
      resp_rdata_q <= '0;
    end else begin
      if (!settled) begin
        settle_q <= settle_q + 1'b1;
      end

      unique case (state_q)
        APB_IDLE: begin
          if (launch) begin
            req_q   <= 1'b1;
            state_q <= APB_WAIT;
          end
        end
        APB_WAIT: begin
          if (!core_ready_sync) begin
            req_q        <= 1'b0;
            resp_error_q <= 1'b1;
            resp_rdata_q <= '0;
            state_q      <= APB_DONE;
          end else if (bridge_state == BRIDGE_RESP) begin
            req_q        <= 1'b0;
            resp_error_q <= cross_error;
            resp_rdata_q <= cross_rdata;
            state_q      <= APB_DONE;
          end
        end
        APB_DONE: begin
          state_q <= APB_IDLE;
        end
        default: begin
          state_q <= APB_IDLE;
        end
      endcase
    end
  end

  // Held request fields keep their value through a reset so that a request
  // the core picks up late still reads what was launched.
  always_ff @(posedge pclk) begin
    if (launch) begin
      hold_write_q <= pwrite;
      hold_addr_q  <= paddr;
      hold_wdata_q <= pwdata;
    end
  end

  always_comb begin
    cross_req       = '0;
    cross_req.valid = req_q;
    cross_req.write = hold_write_q;
    cross_req.addr  = hold_addr_q;
    cross_req.wdata = hold_wdata_q;
    cross_req.strb  = hold_write_q ? 4'hF : 4'h0;
  end

  // ==========================================================================
  // APB response
  // ==========================================================================

  always_comb begin
    pready  = 1'b0;
    pslverr = 1'b0;
    prdata  = '0;
    if (access && local_hit) begin
      pready  = 1'b1;
      pslverr = local_error;
      prdata  = local_rdata;
    end else if (reject) begin
      pready  = 1'b1;
      pslverr = 1'b1;
    end else if (access && state_q == APB_DONE) begin
      pready  = 1'b1;
      pslverr = resp_error_q;
      prdata  = resp_rdata_q;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_apb_ready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable)
  else $error("pready outside an access phase");

  bqt_apb_error_with_ready :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> pready)
  else $error("pslverr without pready");

  bqt_apb_setup_then_access :
  assert property (@(posedge pclk) disable iff (!presetn) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  logic                           apb_waiting;
  logic [CSR_ADDR_W+CSR_DATA_W:0] apb_command;
  logic [CSR_ADDR_W+CSR_DATA_W:0] held_command;

  assign apb_waiting  = psel & penable & !pready;
  assign apb_command  = {paddr, pwrite, pwdata};
  assign held_command = {hold_addr_q, hold_write_q, hold_wdata_q};

  bqt_apb_access_held :
  assert property (@(posedge pclk) disable iff (!presetn) apb_waiting |=> psel && penable)
  else $error("APB access ended before pready");

  bqt_apb_access_stable :
  assert property (@(posedge pclk) disable iff (!presetn) apb_waiting |=> $stable(apb_command))
  else $error("APB access changed before pready");

  bqt_apb_launch_when_free :
  assert property (@(posedge pclk) disable iff (!presetn) !req_q ##1 req_q |-> $past(bridge_free))
  else $error("bridge request launched while the core side was busy");

  bqt_apb_request_held :
  assert property (@(posedge pclk) disable iff (!presetn)
      req_q && core_ready_sync && bridge_state != BRIDGE_RESP |=> req_q)
  else $error("bridge request dropped before its response");

  bqt_apb_request_stable :
  assert property (@(posedge pclk) disable iff (!presetn) req_q |=> $stable(held_command))
  else $error("bridge request fields changed while crossing");

  bqt_apb_one_outstanding :
  assert property (@(posedge pclk) disable iff (!presetn) req_q |-> state_q == APB_WAIT)
  else $error("bridge request without a waiting access");
`endif

endmodule
