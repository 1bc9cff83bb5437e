// ============================================================================
// bqt_sched_queue.sv
// Queue stage with strict priority and DWRR
// ============================================================================

module bqt_sched_queue
  import bqt_pkg::*;
  import bqt_sched_pkg::*;
#(
    parameter bqt_cfg_t CFG        = BQT_CFG_FULL,
    parameter type      head_rsp_t = bqt_head_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Service stage, service table data and head information, all in Q
    input service_dec_t   service_dec,
    input service_cfg_t   service_cfg,
    input service_state_t service_state,
    input head_rsp_t      head_rsp,

    // Masks
    input logic [ CFG.ports-1:0][NUM_PRIOS-1:0] pfc_pause,
    input logic [SVC_QUEUES-1:0][   PRIO_W-1:0] prio_map,

    // Pops not yet reflected in the head information
    input logic [POP_HISTORY-1:0]                recent_pop_valid,
    input logic [POP_HISTORY-1:0][SERVICE_W-1:0] recent_pop_service,

    // Result in C1, with the port and priority of the queue one-hot
    output queue_dec_t                                queue_dec,
    output logic       [CFG.ports-1:0][NUM_PRIOS-1:0] queue_select
);

  localparam int unsigned PIDX_W = index_width(CFG.ports);

  // Pause read by a port index, zero past the last port
  logic [2**PIDX_W-1:0][NUM_PRIOS-1:0] pause_padded;

  assign pause_padded = (2 ** PIDX_W * NUM_PRIOS)'(pfc_pause);

  // ==========================================================================
  // Eligible queues
  // ==========================================================================

  logic                            alive;
  service_cfg_t                    cfg;
  service_state_t                  state;
  logic           [SVC_QUEUES-1:0] eligible;
  logic                            collision;

  always_comb begin
    alive    = service_dec.valid && service_dec.site_found && !service_dec.site_skip &&
        service_dec.found;
    cfg = alive ? service_cfg : '0;
    state = alive ? service_state : '0;
    eligible = service_dec.queues &
        prios_to_queues(~(pause_padded[PIDX_W'(service_dec.port)] | service_dec.pause), prio_map);
    collision = 1'b0;
    for (int unsigned i = 0; i < POP_HISTORY; i++) begin
      collision |= recent_pop_valid[i] && recent_pop_service[i] == service_dec.service;
    end
  end

  // ==========================================================================
  // Strict priority, then DWRR from the pointer
  // ==========================================================================

  logic [KIDX_W-1:0] dwrr_start;
  logic [KIDX_W-1:0] dwrr_queue;
  logic [KIDX_W-1:0] queue_index;
  logic              queue_found;
  logic              queue_dwrr;
  logic [KIDX_W-1:0] lane;

  always_comb begin
    dwrr_start = (state.queue_ptr >= DWRR_FIRST) ? state.queue_ptr : DWRR_FIRST;
    dwrr_queue = DWRR_FIRST;
    for (int j = DWRR_QUEUES - 1; j >= 0; j--) begin
      logic [KIDX_W:0] candidate;
      candidate = {1'b0, dwrr_start} + (KIDX_W + 1)'(j);
      if (candidate > {1'b0, DWRR_LAST}) begin
        candidate = candidate - (KIDX_W + 1)'(DWRR_QUEUES);
      end
      if (eligible[candidate[KIDX_W-1:0]]) begin
        dwrr_queue = candidate[KIDX_W-1:0];
      end
    end
    if (eligible[0]) begin
      queue_index = '0;
    end else if (eligible[1]) begin
      queue_index = KIDX_W'(1);
    end else begin
      queue_index = dwrr_queue;
    end
    queue_found = eligible != '0;
    queue_dwrr  = queue_index >= DWRR_FIRST;
    lane        = queue_dwrr ? queue_index - DWRR_FIRST : '0;
  end

  // ==========================================================================
  // Skips and the pop
  // ==========================================================================

  logic                 service_skip;
  logic                 queue_skip;
  logic [DEFICIT_W-1:0] queue_deficit;

  always_comb begin
    queue_deficit = lane_deficit(state.queue_deficit, lane);
    service_skip = alive && !collision && !service_dec.committed &&
        !deficit_positive(state.deficit);
    queue_skip = alive && !collision && !service_skip && queue_found && queue_dwrr &&
        !deficit_positive(queue_deficit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_dec <= '0;
    end else begin
      queue_dec.valid <= service_dec.valid;
      queue_dec.port <= service_dec.port;
      queue_dec.port_committed <= service_dec.port_committed;
      queue_dec.site_found <= service_dec.site_found;
      queue_dec.site <= service_dec.site;
      queue_dec.site_committed <= service_dec.site_committed;
      queue_dec.site_out_of_turn <= service_dec.site_out_of_turn;
      queue_dec.site_owed_visit <= service_dec.site_owed_visit;
      queue_dec.site_skip <= service_dec.site_skip;
      queue_dec.site_cfg <= service_dec.site_cfg;
      queue_dec.site_state <= service_dec.site_state;
      queue_dec.service_found <= service_dec.found;
      queue_dec.service <= service_dec.service;
      queue_dec.service_committed <= service_dec.committed;
      queue_dec.service_out_of_turn <= service_dec.out_of_turn;
      queue_dec.service_skip <= service_skip;
      queue_dec.service_quantum <= cfg.quantum;
      queue_dec.service_deficit <= state.deficit;
      queue_dec.miss <= service_dec.miss;
      queue_dec.queues <= service_dec.queues;
      queue_dec.queue_found <= alive && !collision && queue_found;
      queue_dec.queue_index <= queue_index;
      queue_dec.queue_skip <= queue_skip;
      queue_dec.queue_ptr <= state.queue_ptr;
      queue_dec.queue_quantum <= lane_quantum(cfg.queue_quantum, lane);
      queue_dec.queue_deficit <= queue_deficit;
      queue_dec.pop <= alive && !collision && !service_skip && queue_found && !queue_skip;
      queue_dec.prio <= prio_map[queue_index];
      queue_dec.length <= head_rsp.length[queue_index];
      queue_dec.more <= head_rsp.more[queue_index];
    end
  end

  // The commit tests the live pause of exactly this port and priority
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_select <= '0;
    end else begin
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        for (int unsigned c = 0; c < NUM_PRIOS; c++) begin
          queue_select[p][c] <= service_dec.port == PORT_W'(p) &&
              prio_map[queue_index] == PRIO_W'(c);
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic select_one_hot;
  logic select_picked;

  assign select_one_hot = $onehot(queue_select);
  assign select_picked  = queue_select[PIDX_W'(queue_dec.port)][queue_dec.prio];

  bqt_sched_queue_pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) queue_found |-> eligible[queue_index])
  else $error("queue picked that is empty or masked");

  bqt_sched_queue_strict_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_found && queue_dwrr |-> !eligible[0] && !eligible[1])
  else $error("DWRR queue picked ahead of a strict-priority queue");

  bqt_sched_queue_select_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_dec.valid |-> select_one_hot && select_picked)
  else $error("pause select differs from the picked port and priority");

  bqt_sched_queue_single_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(service_skip && queue_skip) && !(service_dec.site_skip && service_skip))
  else $error("two skips in one decision");

  bqt_sched_queue_port_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
                   service_dec.valid |-> 32'(service_dec.port) < CFG.ports)
  else $error("decision for a port that does not exist");
`endif

endmodule
