// ============================================================================
// bqt_regs_cross.sv
// Core half of the register crossing and unit fan-out
// ============================================================================

module bqt_regs_cross
  import bqt_pkg::*;
#(
    parameter  type         csr_req_t      = bqt_csr_req_t,
    parameter  type         csr_rsp_t      = bqt_csr_rsp_t,
    parameter  int unsigned UNITS          = 5,
    // Cycles a unit may take to answer, checked in simulation only
    parameter  int unsigned RESPONSE_BOUND = 64,
    localparam int unsigned UNIT_W         = $clog2(UNITS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic core_ready,

    // Crossing, driven from APB-domain flops
    input  csr_req_t                  cross_req,
    input  logic                      cross_ready_echo,
    output logic                      cross_ready,
    output logic     [           1:0] cross_state,
    output logic     [CSR_DATA_W-1:0] cross_rdata,
    output logic                      cross_error,

    // Unit that the held request's window names, UNITS when none, decoded
    // by the caller
    output logic [       3:0] held_window,
    input  logic [UNIT_W-1:0] held_unit,

    // Unit register access
    output csr_req_t [UNITS-1:0] unit_req,
    input  csr_rsp_t [UNITS-1:0] unit_rsp
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  // Gray coded, one bit changes per step, so the APB side can sync both bits
  typedef enum logic [1:0] {
    BRIDGE_IDLE    = 2'b00,
    BRIDGE_BUSY    = 2'b01,
    BRIDGE_RESP    = 2'b11,
    BRIDGE_RELEASE = 2'b10
  } bridge_state_e;

  // ==========================================================================
  // Synchronizers
  // ==========================================================================

  logic request;
  logic ready_echo;
  logic echo_low_q;
  logic ready_q;
  logic armed_q;

  bqt_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_request_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (cross_req.valid),
      .q    (request)
  );

  // Resets high so that only a low seen on the APB side counts
  bqt_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_echo_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (cross_ready_echo),
      .q    (ready_echo)
  );

  // After a core reset the ready level shown to the APB side stays low until
  // that side has seen it low, however short the reset and the sweep were.
  // An access launched on a stale ready is then always refused here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      echo_low_q <= 1'b0;
      ready_q    <= 1'b0;
    end else begin
      if (!ready_echo) begin
        echo_low_q <= 1'b1;
      end
      ready_q <= core_ready & echo_low_q;
    end
  end

  assign cross_ready = ready_q;

  // A request that is already high when the ready level rises was launched
  // on a stale ready and has been failed on the APB side. It is answered
  // with an error and never reaches a unit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (!request) begin
      armed_q <= 1'b1;
    end else if (!ready_q) begin
      armed_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Access sequencer
  // ==========================================================================

  bridge_state_e              state_q;
  csr_req_t                   held_q;
  logic                       issue_q;
  logic                       stale_q;
  logic                       select;
  logic                       refused;
  logic                       active_q;
  logic          [UNIT_W-1:0] target_q;
  logic                       accept;
  logic                       unit_done;
  csr_rsp_t                   target_rsp;

  // Stale requests and unmapped addresses are answered here with an error
  assign held_window = held_q.addr[19:16];
  assign accept      = (state_q == BRIDGE_IDLE) & request & ready_q;
  assign select      = (state_q == BRIDGE_BUSY) & issue_q;
  assign refused     = stale_q | (32'(held_unit) >= UNITS);
  assign unit_done   = active_q & target_rsp.done;

  always_comb begin
    target_rsp = '0;
    for (int u = 0; u < UNITS; u++) begin
      if (target_q == UNIT_W'(u)) begin
        target_rsp = unit_rsp[u];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= BRIDGE_IDLE;
      held_q   <= '0;
      issue_q  <= 1'b0;
      stale_q  <= 1'b0;
      active_q <= 1'b0;
      target_q <= UNIT_W'(UNITS);
    end else begin
      unique case (state_q)
        BRIDGE_IDLE: begin
          if (accept) begin
            held_q  <= cross_req;
            issue_q <= 1'b1;
            stale_q <= !armed_q;
            state_q <= BRIDGE_BUSY;
          end
        end
        BRIDGE_BUSY: begin
          if (issue_q) begin
            issue_q  <= 1'b0;
            target_q <= held_unit;
            if (refused) begin
              state_q <= BRIDGE_RESP;
            end else begin
              active_q <= 1'b1;
            end
          end else if (unit_done) begin
            active_q <= 1'b0;
            state_q  <= BRIDGE_RESP;
          end
        end
        BRIDGE_RESP: begin
          if (!request) begin
            state_q <= BRIDGE_RELEASE;
          end
        end
        BRIDGE_RELEASE: begin
          state_q <= BRIDGE_IDLE;
        end
        default: begin
          state_q <= BRIDGE_IDLE;
        end
      endcase
    end
  end

  // Response flops carry no reset, so a core reset cannot disturb a value
  // the APB side is sampling. They are read only after the state shows RESP.
  always_ff @(posedge clk) begin
    if (select && refused) begin
      cross_rdata <= '0;
      cross_error <= 1'b1;
    end else if (unit_done) begin
      cross_rdata <= target_rsp.rdata;
      cross_error <= target_rsp.error;
    end
  end

  assign cross_state = state_q;

  // ==========================================================================
  // Unit requests
  // ==========================================================================

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      unit_req[u]       = held_q;
      unit_req[u].valid = active_q & (target_q == UNIT_W'(u));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [$clog2(RESPONSE_BOUND+2)-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!active_q || unit_done) begin
      wait_q <= '0;
    end else if (32'(wait_q) <= RESPONSE_BOUND) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  bqt_bridge_gray_step :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(state_q ^ $past(state_q)) <= 1)
  else $error("bridge state changed more than one bit");

  bqt_bridge_accept_ready :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> core_ready)
  else $error("register access taken while the core was not ready");

  bqt_bridge_ready_after_echo :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q |-> echo_low_q)
  else $error("ready shown to the APB side before it saw the reset");

  bqt_bridge_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) <= RESPONSE_BOUND)
  else $error("unit did not answer a register access within the bound");

  logic [UNITS-1:0] valid_by_unit;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      valid_by_unit[u] = unit_req[u].valid;
    end
  end

  bqt_bridge_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(valid_by_unit))
  else $error("more than one unit request outstanding");

  // Checks sample flops and ports only, so every simulator sees them alike
  for (genvar u = 0; u < UNITS; u++) begin : g_csr_checks
    csr_req_t request_q;
    logic     waiting_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        request_q <= '0;
        waiting_q <= 1'b0;
      end else begin
        request_q <= unit_req[u];
        waiting_q <= unit_req[u].valid & !unit_rsp[u].done;
      end
    end

    bqt_csr_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting_q |-> unit_req[u].valid && unit_req[u] == request_q)
    else $error("unit request changed before done");

    bqt_csr_done_with_request :
    assert property (@(posedge clk) disable iff (!rst_n) unit_rsp[u].done |-> unit_req[u].valid)
    else $error("unit done without a request");

    bqt_csr_done_not_first :
    assert property (@(posedge clk) disable iff (!rst_n) unit_rsp[u].done |-> request_q.valid)
    else $error("unit done in the first cycle of its request");

    bqt_csr_released :
    assert property (@(posedge clk) disable iff (!rst_n) unit_rsp[u].done |=> !unit_req[u].valid)
    else $error("unit request held after done");
  end
`endif

endmodule
