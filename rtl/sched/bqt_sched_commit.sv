// ============================================================================
// bqt_sched_commit.sv
// Commit stage: pop, charge, deficits and pointers
// ============================================================================

module bqt_sched_commit
  import bqt_pkg::*;
  import bqt_sched_pkg::*;
#(
    parameter bqt_cfg_t CFG       = BQT_CFG_FULL,
    parameter type      pop_req_t = bqt_pop_req_t,
    parameter type      charge_t  = bqt_charge_t
) (
    input logic clk,
    input logic rst_n,

    // Queue stage and C1 inputs
    input queue_dec_t                                   queue_dec,
    input logic       [   CFG.ports-1:0][NUM_PRIOS-1:0] queue_select,
    input logic       [   CFG.ports-1:0][NUM_PRIOS-1:0] pfc_pause,
    input logic       [   NUM_PRIOS-1:0]                others_work,
    input logic                                         others_any,
    input logic       [CFG.services-1:0]                service_pir_ok,
    input logic       [  SVC_QUEUES-1:0][   PRIO_W-1:0] prio_map,

    // C1 outputs
    output pop_req_t                                       pop_req,
    output charge_t                                        charge,
    output logic                                           issue_valid,
    output logic          [     PORT_W-1:0]                issue_port,
    output logic          [     PRIO_W-1:0]                issue_prio,
    output logic          [      LEN_W-1:0]                issue_length,
    output logic                                           vmiss,
    output site_rewrite_t                                  site_rewrite,
    output logic          [POP_HISTORY-1:0]                recent_pop_valid,
    output logic          [POP_HISTORY-1:0][SERVICE_W-1:0] recent_pop_service,

    // C2 outputs
    output logic                             site_state_we,
    output logic             [   SITE_W-1:0] site_state_addr,
    output site_state_t                      site_state_wdata,
    output logic                             service_state_we,
    output logic             [SERVICE_W-1:0] service_state_addr,
    output service_state_t                   service_state_wdata,
    output service_state_t                   service_state_wmask,
    output site_ptr_update_t                 site_ptr_update,
    output service_turn_t                    service_turn,
    output logic                             done_valid,
    output logic             [   PORT_W-1:0] done_port
);

  localparam int unsigned PIDX_W = index_width(CFG.ports);
  localparam int unsigned VIDX_W = index_width(CFG.services);

  // Conformance read by a service index, zero past the last service
  logic [2**VIDX_W-1:0] pir_ok_padded;

  assign pir_ok_padded = (2 ** VIDX_W)'(service_pir_ok);

  // ==========================================================================
  // C1 commit test, pop and charge
  // ==========================================================================

  logic                  alive;
  logic                  commit;
  logic [SVC_QUEUES-1:0] popped;
  logic [SVC_QUEUES-1:0] queues_after;
  logic                  queue_empty;
  logic                  service_empty;

  // Pause is tested again here because it may rise after the queue stage, and
  // a pop of a paused priority must never be issued.
  always_comb begin
    alive = queue_dec.valid && queue_dec.site_found && !queue_dec.site_skip &&
        queue_dec.service_found;
    commit = queue_dec.valid && queue_dec.pop && (pfc_pause & queue_select) == '0;
    popped = '0;
    popped[queue_dec.queue_index] = 1'b1;
    queue_empty = commit && !queue_dec.more;
    queues_after = queue_empty ? (queue_dec.queues & ~popped) : queue_dec.queues;
    service_empty = commit && queues_after == '0;
  end

  always_comb begin
    pop_req                  = '0;
    pop_req.valid            = commit;
    pop_req.queue            = QUEUE_W'({queue_dec.service, queue_dec.queue_index});
    pop_req.port             = queue_dec.port;
    pop_req.prio             = queue_dec.prio;

    charge                   = '0;
    charge.valid             = commit;
    charge.port              = queue_dec.port;
    charge.site              = queue_dec.site;
    charge.service           = queue_dec.service;
    charge.length            = queue_dec.length;
    charge.port_committed    = queue_dec.port_committed;
    charge.site_committed    = queue_dec.site_committed;
    charge.service_committed = queue_dec.service_committed;
  end

  assign issue_valid  = commit;
  assign issue_port   = queue_dec.port;
  assign issue_prio   = queue_dec.prio;
  assign issue_length = queue_dec.length;
  assign vmiss        = queue_dec.valid && queue_dec.miss;

  // ==========================================================================
  // C1 site work after the pop
  // ==========================================================================

  logic [NUM_PRIOS-1:0] service_work;

  always_comb begin
    service_work               = queues_to_prios(queues_after, prio_map);
    site_rewrite.valid         = queue_dec.valid && queue_dec.site_found;
    site_rewrite.site          = queue_dec.site;
    site_rewrite.service_valid = queue_dec.service_found;
    site_rewrite.service       = queue_dec.service;
    site_rewrite.work          = others_work;
    site_rewrite.service_only  = '0;
    site_rewrite.frames        = others_any || (queue_dec.service_found && queues_after != '0);
    if (queue_dec.service_found) begin
      if (pir_ok_padded[VIDX_W'(queue_dec.service)]) begin
        site_rewrite.work = others_work | service_work;
      end
      site_rewrite.service_only = service_work & ~others_work;
    end
  end

  // ==========================================================================
  // C1 deficit charges
  // ==========================================================================

  typedef struct packed {
    logic                 valid;
    logic [PORT_W-1:0]    port;
    logic                 site_found;
    logic [SITE_W-1:0]    site;
    logic                 site_committed;
    logic                 site_out_of_turn;
    logic                 site_owed_visit;
    logic                 site_skip;
    logic                 site_charge;
    logic                 site_empty;
    site_cfg_t            site_cfg;
    logic [DEFICIT_W-1:0] site_deficit;
    site_state_t          site_state;
    logic                 alive;
    logic [SERVICE_W-1:0] service;
    logic                 service_committed;
    logic                 service_out_of_turn;
    logic                 service_skip;
    logic                 service_charge;
    logic                 service_empty;
    logic [QUANTUM_W-1:0] service_quantum;
    logic [DEFICIT_W-1:0] service_deficit;
    logic [KIDX_W-1:0]    queue_index;
    logic                 queue_skip;
    logic                 queue_charge;
    logic                 queue_empty;
    logic [KIDX_W-1:0]    queue_ptr;
    logic [QUANTUM_W-1:0] queue_quantum;
    logic [DEFICIT_W-1:0] queue_deficit;
    logic                 commit;
  } commit_dec_t;

  commit_dec_t                 c1_dec;
  commit_dec_t                 c2_reg;
  commit_dec_t                 c2_dec;
  logic        [DEFICIT_W-1:0] length;
  logic        [DEFICIT_W-1:0] site_spent;
  logic        [DEFICIT_W-1:0] service_spent;
  logic        [DEFICIT_W-1:0] queue_spent;

  // Every deficit is registered both as read and less the frame length, and
  // the charge picks one in C2. The live pause then decides only the charge
  // flags and stays out of the subtracts.
  always_comb begin
    length                   = DEFICIT_W'(queue_dec.length);
    c1_dec.valid             = queue_dec.valid;
    c1_dec.port              = queue_dec.port;
    c1_dec.site_found        = queue_dec.site_found;
    c1_dec.site              = queue_dec.site;
    c1_dec.site_committed    = queue_dec.site_committed;
    c1_dec.site_out_of_turn  = queue_dec.site_out_of_turn;
    c1_dec.site_owed_visit   = queue_dec.site_owed_visit;
    c1_dec.site_skip         = queue_dec.valid && queue_dec.site_skip;
    c1_dec.site_charge       = commit && !queue_dec.site_committed;
    c1_dec.site_empty        = service_empty && !others_any;
    c1_dec.site_cfg          = queue_dec.site_cfg;
    c1_dec.site_deficit      = queue_dec.site_state.deficit;
    c1_dec.site_state        = queue_dec.site_state;
    c1_dec.alive             = alive;
    c1_dec.service           = queue_dec.service;
    c1_dec.service_committed = queue_dec.service_committed;
    c1_dec.service_out_of_turn = queue_dec.service_out_of_turn;
    c1_dec.service_skip      = queue_dec.service_skip;
    c1_dec.service_charge    = commit && !queue_dec.service_committed;
    c1_dec.service_empty     = service_empty;
    c1_dec.service_quantum   = queue_dec.service_quantum;
    c1_dec.service_deficit   = queue_dec.service_deficit;
    c1_dec.queue_index       = queue_dec.queue_index;
    c1_dec.queue_skip        = queue_dec.queue_skip;
    c1_dec.queue_charge      = commit && queue_dec.queue_index >= DWRR_FIRST;
    c1_dec.queue_empty       = queue_empty;
    c1_dec.queue_ptr         = queue_dec.queue_ptr;
    c1_dec.queue_quantum     = queue_dec.queue_quantum;
    c1_dec.queue_deficit     = queue_dec.queue_deficit;
    c1_dec.commit            = commit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_reg        <= '0;
      site_spent    <= '0;
      service_spent <= '0;
      queue_spent   <= '0;
    end else begin
      c2_reg        <= c1_dec;
      site_spent    <= queue_dec.site_state.deficit - length;
      service_spent <= queue_dec.service_deficit - length;
      queue_spent   <= queue_dec.queue_deficit - length;
    end
  end

  always_comb begin
    c2_dec = c2_reg;
    if (c2_reg.site_charge) begin
      c2_dec.site_deficit = site_spent;
    end
    if (c2_reg.service_charge) begin
      c2_dec.service_deficit = service_spent;
    end
    if (c2_reg.queue_charge) begin
      c2_dec.queue_deficit = queue_spent;
    end
  end

  // ==========================================================================
  // Pops not yet seen by the queue manager
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_pop_valid   <= '0;
      recent_pop_service <= '0;
    end else begin
      recent_pop_valid   <= {recent_pop_valid[POP_HISTORY-2:0], commit};
      recent_pop_service <= {recent_pop_service[POP_HISTORY-2:0], queue_dec.service};
    end
  end

  // ==========================================================================
  // C2 turn ends, credit and pointers
  // ==========================================================================

  logic                 site_turn_end;
  logic [DEFICIT_W-1:0] site_deficit;
  logic                 service_turn_end;
  logic [DEFICIT_W-1:0] service_deficit;
  logic                 queue_turn_end;
  logic [DEFICIT_W-1:0] queue_deficit;
  logic [   KIDX_W-1:0] queue_next;
  logic [   KIDX_W-1:0] queue_ptr;
  logic [SERVICE_W-1:0] service_committed_ptr;
  logic [SERVICE_W-1:0] service_excess_ptr;

  // A visit for owed services takes its frames from the site's deficit but
  // ends no turn of the site, even when the site empties, so the site's share
  // of its port stays that of its quantum.
  always_comb begin
    site_turn_end = c2_dec.site_skip || (!c2_dec.site_owed_visit &&
        ((c2_dec.site_charge && !deficit_positive(c2_dec.site_deficit)) ||
         (c2_dec.commit && c2_dec.site_empty)));
    site_deficit = site_turn_end ? deficit_next_turn(c2_dec.site_deficit, c2_dec.site_cfg.quantum) :
        c2_dec.site_deficit;

    service_turn_end = c2_dec.service_skip ||
        (c2_dec.service_charge && !deficit_positive(c2_dec.service_deficit)) ||
        (c2_dec.commit && c2_dec.service_empty);
    service_deficit = service_turn_end ?
        deficit_next_turn(c2_dec.service_deficit, c2_dec.service_quantum) : c2_dec.service_deficit;

    queue_turn_end = c2_dec.queue_skip ||
        (c2_dec.queue_charge && (!deficit_positive(c2_dec.queue_deficit) || c2_dec.queue_empty));
    queue_deficit = queue_turn_end ? deficit_next_turn(c2_dec.queue_deficit, c2_dec.queue_quantum) :
        c2_dec.queue_deficit;
    queue_next = (c2_dec.queue_index == DWRR_LAST) ? DWRR_FIRST : c2_dec.queue_index + 1'b1;

    if (c2_dec.queue_skip || (c2_dec.queue_charge && queue_turn_end)) begin
      queue_ptr = queue_next;
    end else if (c2_dec.queue_charge) begin
      queue_ptr = c2_dec.queue_index;
    end else begin
      queue_ptr = c2_dec.queue_ptr;
    end

    service_committed_ptr = c2_dec.site_state.committed_ptr;
    if (c2_dec.commit && c2_dec.service_committed) begin
      service_committed_ptr = c2_dec.service + 1'b1;
    end
    if (c2_dec.service_out_of_turn) begin
      service_excess_ptr = c2_dec.site_state.excess_ptr;
    end else if (c2_dec.service_skip || (c2_dec.service_charge && service_turn_end)) begin
      service_excess_ptr = c2_dec.service + 1'b1;
    end else if (c2_dec.service_charge) begin
      service_excess_ptr = c2_dec.service;
    end else begin
      service_excess_ptr = c2_dec.site_state.excess_ptr;
    end
  end

  // ==========================================================================
  // C2 table writes
  // ==========================================================================

  always_comb begin
    site_state_we                  = c2_dec.valid && c2_dec.site_found;
    site_state_addr                = c2_dec.site;
    site_state_wdata.committed_ptr = service_committed_ptr;
    site_state_wdata.excess_ptr    = service_excess_ptr;
    site_state_wdata.deficit       = site_deficit;

    service_state_we               = c2_dec.valid && c2_dec.alive;
    service_state_addr             = c2_dec.service;
    service_state_wdata            = '0;
    service_state_wmask            = '0;
    service_state_wdata.deficit    = service_deficit;
    service_state_wmask.deficit    = '1;
    service_state_wdata.queue_ptr  = queue_ptr;
    service_state_wmask.queue_ptr  = '1;
    for (int unsigned i = 0; i < DWRR_QUEUES; i++) begin
      if (c2_dec.queue_index == DWRR_FIRST + KIDX_W'(i)) begin
        service_state_wdata.queue_deficit[i] = queue_deficit;
        service_state_wmask.queue_deficit[i] = '1;
      end
    end

    site_ptr_update.valid         = c2_dec.valid && c2_dec.site_found;
    site_ptr_update.port          = c2_dec.port;
    site_ptr_update.site          = c2_dec.site;
    site_ptr_update.committed_we  = c2_dec.commit && c2_dec.site_committed;
    site_ptr_update.committed_ptr = c2_dec.site + 1'b1;
    site_ptr_update.excess_we     = (c2_dec.site_skip || c2_dec.site_charge) &&
        !c2_dec.site_out_of_turn;
    site_ptr_update.excess_ptr    = site_turn_end ? c2_dec.site + 1'b1 : c2_dec.site;
    site_ptr_update.turn_end      = site_turn_end;
    site_ptr_update.out_of_turn   = c2_dec.site_out_of_turn;
    site_ptr_update.empty         = c2_dec.commit && c2_dec.site_empty;
    site_ptr_update.credit        = deficit_positive(site_deficit);

    service_turn.pass             = c2_dec.valid && c2_dec.alive && !c2_dec.service_out_of_turn &&
        (c2_dec.service_skip || c2_dec.service_charge);
    service_turn.from             = c2_dec.site_state.excess_ptr;
    service_turn.first            = c2_dec.site_cfg.first;
    service_turn.last             = c2_dec.site_cfg.last;
    service_turn.turn_end         = c2_dec.valid && c2_dec.alive && service_turn_end;
    service_turn.out_of_turn      = c2_dec.service_out_of_turn;
    service_turn.empty            = c2_dec.valid && c2_dec.commit && c2_dec.service_empty;
    service_turn.service          = c2_dec.service;

    done_valid                    = c2_dec.valid;
    done_port                     = c2_dec.port;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_sched_pop_not_paused :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pop_req.valid |-> !pfc_pause[PIDX_W'(pop_req.port)][pop_req.prio])
  else $error("pop of a paused priority");

  bqt_sched_pop_with_charge :
  assert property (@(posedge clk) disable iff (!rst_n) pop_req.valid == charge.valid)
  else $error("pop and charge out of step");

  bqt_sched_pop_alive :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> alive && queue_dec.queue_found)
  else $error("pop without a picked queue");

  bqt_sched_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pop_req.valid |=> !pop_req.valid)
  else $error("two pops in consecutive cycles");

  bqt_sched_deficit_after_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c2_dec.service_charge && !service_turn_end |-> deficit_positive(
      service_deficit
  ))
  else $error("service kept its turn without credit");

  // Coverage of DWRR turn ends, by level and cause
  bqt_sched_cov_queue_turn_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) c2_dec.valid && c2_dec.queue_skip);

  bqt_sched_cov_queue_turn_spent :
  cover property (@(posedge clk) disable iff (!rst_n)
      c2_dec.valid && c2_dec.queue_charge && !deficit_positive(c2_dec.queue_deficit));

  bqt_sched_cov_queue_turn_emptied :
  cover property (@(posedge clk) disable iff (!rst_n)
      c2_dec.valid && c2_dec.queue_charge && c2_dec.queue_empty);

  bqt_sched_cov_service_turn_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) c2_dec.valid && c2_dec.service_skip);

  bqt_sched_cov_service_turn_spent :
  cover property (@(posedge clk) disable iff (!rst_n)
      c2_dec.valid && c2_dec.service_charge && !deficit_positive(c2_dec.service_deficit));

  bqt_sched_cov_service_turn_emptied :
  cover property (@(posedge clk) disable iff (!rst_n)
      c2_dec.valid && c2_dec.commit && c2_dec.service_empty && !c2_dec.service_committed);

  bqt_sched_cov_site_turn_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) c2_dec.valid && c2_dec.site_skip);

  bqt_sched_cov_site_turn_spent :
  cover property (@(posedge clk) disable iff (!rst_n)
      c2_dec.valid && c2_dec.site_charge && !deficit_positive(c2_dec.site_deficit));

  bqt_sched_cov_site_turn_emptied :
  cover property (@(posedge clk) disable iff (!rst_n)
      c2_dec.valid && c2_dec.commit && c2_dec.site_empty && !c2_dec.site_committed);

  bqt_sched_commit_service_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_dec.valid && queue_dec.service_found |->
                   32'(queue_dec.service) < CFG.services)
  else $error("commit of a service that does not exist");
`endif

endmodule
