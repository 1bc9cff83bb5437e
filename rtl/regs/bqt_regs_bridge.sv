// ============================================================================
// bqt_regs_bridge.sv
// Core half of the register bridge and window decode
// ============================================================================

module bqt_regs_bridge
  import bqt_pkg::*;
#(
    // Kept for a uniform interface, nothing in this module depends on size
    /* verilator lint_off UNUSEDPARAM */
    parameter bqt_cfg_t CFG       = BQT_CFG_FULL,
    /* verilator lint_on UNUSEDPARAM */
    parameter type      csr_req_t = bqt_csr_req_t,
    parameter type      csr_rsp_t = bqt_csr_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input logic core_ready,

    // Bridge, driven from APB-domain flops
    input  csr_req_t                  cross_req,
    input  logic                      cross_ready_echo,
    output logic                      cross_ready,
    output logic     [           1:0] cross_state,
    output logic     [CSR_DATA_W-1:0] cross_rdata,
    output logic                      cross_error,

    // Unit register access
    output csr_req_t adm_csr_req,
    input  csr_rsp_t adm_csr_rsp,
    output csr_req_t sched_csr_req,
    input  csr_rsp_t sched_csr_rsp,
    output csr_req_t shp_csr_req,
    input  csr_rsp_t shp_csr_rsp,
    output csr_req_t deq_csr_req,
    input  csr_rsp_t deq_csr_rsp,
    output csr_req_t stats_csr_req,
    input  csr_rsp_t stats_csr_rsp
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

  typedef enum logic [2:0] {
    TARGET_ADM   = 3'd0,
    TARGET_SCHED = 3'd1,
    TARGET_SHP   = 3'd2,
    TARGET_DEQ   = 3'd3,
    TARGET_STATS = 3'd4,
    TARGET_NONE  = 3'd5
  } target_e;

  localparam int unsigned NUM_TARGETS = 5;
  localparam int unsigned RESPONSE_BOUND = 64;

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
  // Window decode
  // ==========================================================================

  function automatic target_e decode(logic [3:0] window);
    if (window[3:2] == WIN_QSTAT) begin
      return TARGET_STATS;
    end
    unique case (window)
      WIN_REGS:     return TARGET_STATS;
      WIN_ADM:      return TARGET_ADM;
      WIN_ADM_QCFG: return TARGET_ADM;
      WIN_SCHED:    return TARGET_SCHED;
      WIN_SHP:      return TARGET_SHP;
      WIN_DEQ:      return TARGET_DEQ;
      default:      return TARGET_NONE;
    endcase
  endfunction

  // ==========================================================================
  // Access sequencer
  // ==========================================================================

  bridge_state_e                   state_q;
  csr_req_t                        held_q;
  logic                            issue_q;
  logic                            stale_q;
  logic                            refused;
  logic                            active_q;
  target_e                         target_q;
  target_e                         window_target;
  logic                            accept;
  logic                            unit_done;
  csr_rsp_t                        unit_rsp;
  csr_req_t      [NUM_TARGETS-1:0] req_by_target;

  // Stale requests and unmapped windows are answered here with an error
  assign window_target = decode(held_q.addr[19:16]);
  assign accept        = (state_q == BRIDGE_IDLE) & request & ready_q;
  assign refused       = stale_q | (window_target == TARGET_NONE);
  assign unit_done     = active_q & unit_rsp.done;

  always_comb begin
    unique case (target_q)
      TARGET_ADM:   unit_rsp = adm_csr_rsp;
      TARGET_SCHED: unit_rsp = sched_csr_rsp;
      TARGET_SHP:   unit_rsp = shp_csr_rsp;
      TARGET_DEQ:   unit_rsp = deq_csr_rsp;
      TARGET_STATS: unit_rsp = stats_csr_rsp;
      default:      unit_rsp = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= BRIDGE_IDLE;
      held_q   <= '0;
      issue_q  <= 1'b0;
      stale_q  <= 1'b0;
      active_q <= 1'b0;
      target_q <= TARGET_NONE;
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
            target_q <= window_target;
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
    if (state_q == BRIDGE_BUSY && issue_q && refused) begin
      cross_rdata <= '0;
      cross_error <= 1'b1;
    end else if (unit_done) begin
      cross_rdata <= unit_rsp.rdata;
      cross_error <= unit_rsp.error;
    end
  end

  assign cross_state = state_q;

  // ==========================================================================
  // Unit requests
  // ==========================================================================

  always_comb begin
    for (int t = 0; t < NUM_TARGETS; t++) begin
      req_by_target[t]       = held_q;
      req_by_target[t].valid = active_q & (target_q == target_e'(t));
    end
  end

  assign adm_csr_req   = req_by_target[TARGET_ADM];
  assign sched_csr_req = req_by_target[TARGET_SCHED];
  assign shp_csr_req   = req_by_target[TARGET_SHP];
  assign deq_csr_req   = req_by_target[TARGET_DEQ];
  assign stats_csr_req = req_by_target[TARGET_STATS];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic     [$clog2(RESPONSE_BOUND+2)-1:0] wait_q;
  logic     [             NUM_TARGETS-1:0] valid_by_target;
  csr_rsp_t [             NUM_TARGETS-1:0] rsp_by_target;

  assign rsp_by_target[TARGET_ADM] = adm_csr_rsp;
  assign rsp_by_target[TARGET_SCHED] = sched_csr_rsp;
  assign rsp_by_target[TARGET_SHP] = shp_csr_rsp;
  assign rsp_by_target[TARGET_DEQ] = deq_csr_rsp;
  assign rsp_by_target[TARGET_STATS] = stats_csr_rsp;

  assign valid_by_target = {
    stats_csr_req.valid,
    deq_csr_req.valid,
    shp_csr_req.valid,
    sched_csr_req.valid,
    adm_csr_req.valid
  };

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

  bqt_bridge_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(valid_by_target))
  else $error("more than one unit request outstanding");

  bqt_bridge_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) <= RESPONSE_BOUND)
  else $error("unit did not answer a register access within the bound");

  // Checks sample flops and ports only, so every simulator sees them alike
  for (genvar t = 0; t < NUM_TARGETS; t++) begin : g_csr_checks
    csr_req_t request_q;
    logic     waiting_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        request_q <= '0;
        waiting_q <= 1'b0;
      end else begin
        request_q <= req_by_target[t];
        waiting_q <= req_by_target[t].valid & !rsp_by_target[t].done;
      end
    end

    bqt_csr_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting_q |-> req_by_target[t].valid && req_by_target[t] == request_q)
    else $error("unit request changed before done");

    bqt_csr_done_with_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_by_target[t].done |-> req_by_target[t].valid)
    else $error("unit done without a request");

    bqt_csr_done_not_first :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_by_target[t].done |-> request_q.valid)
    else $error("unit done in the first cycle of its request");

    bqt_csr_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_by_target[t].done |=> !req_by_target[t].valid)
    else $error("unit request held after done");
  end
`endif

endmodule
