// ============================================================================
// bqt_sched_pkg.sv
// Scheduler table layouts and stage records
// ============================================================================

package bqt_sched_pkg;

  import bqt_pkg::*;

  // ==========================================================================
  // Widths and reset values
  // ==========================================================================

  localparam int unsigned QUANTUM_W = 20;
  localparam int unsigned DEFICIT_W = 21;
  localparam int unsigned DWRR_QUEUES = 6;
  localparam int unsigned KIDX_W = 3;
  localparam int unsigned VMISS_W = 32;
  localparam int unsigned POP_HISTORY = 3;
  localparam int unsigned FRAME_CELLS_W = LEN_W - 5;

  localparam logic [QUANTUM_W-1:0] QUANTUM_RESET = 20'd9216;
  localparam logic [DEFICIT_W-1:0] DEFICIT_RESET = 21'd9216;
  localparam logic [KIDX_W-1:0] DWRR_FIRST = 3'd2;
  localparam logic [KIDX_W-1:0] DWRR_LAST = 3'd7;

  function automatic int unsigned index_width(int unsigned count);
    return (count > 1) ? $clog2(count) : 1;
  endfunction

  // Parent sweep geometry, 16 services a word and one word a cycle. Only
  // the service count is read from the configuration.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned sweep_lanes(bqt_cfg_t cfg);
    return (cfg.services < 16) ? cfg.services : 16;
  endfunction

  function automatic int unsigned sweep_words(bqt_cfg_t cfg);
    return cfg.services / sweep_lanes(cfg);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Table words
  // ==========================================================================

  // Site configuration, written by software
  typedef struct packed {
    logic [SERVICE_W-1:0] first;
    logic [SERVICE_W-1:0] last;
    logic [QUANTUM_W-1:0] quantum;
  } site_cfg_t;

  // Site state, written at commit
  typedef struct packed {
    logic [SERVICE_W-1:0] committed_ptr;
    logic [SERVICE_W-1:0] excess_ptr;
    logic [DEFICIT_W-1:0] deficit;
  } site_state_t;

  // Service configuration, written by software
  typedef struct packed {
    logic [DWRR_QUEUES-1:0][QUANTUM_W-1:0] queue_quantum;
    logic [QUANTUM_W-1:0]                  quantum;
  } service_cfg_t;

  // Service state, written at commit
  typedef struct packed {
    logic [DWRR_QUEUES-1:0][DEFICIT_W-1:0] queue_deficit;
    logic [KIDX_W-1:0]                     queue_ptr;
    logic [DEFICIT_W-1:0]                  deficit;
  } service_state_t;

  localparam int unsigned SITE_CFG_W = $bits(site_cfg_t);
  localparam int unsigned SITE_STATE_W = $bits(site_state_t);
  localparam int unsigned SERVICE_CFG_W = $bits(service_cfg_t);
  localparam int unsigned SERVICE_STATE_W = $bits(service_state_t);

  // ==========================================================================
  // Stage records
  // ==========================================================================

  // Port picked, present in S1
  typedef struct packed {
    logic                 valid;
    logic [PORT_W-1:0]    port;
    logic                 committed;
    logic [NUM_PRIOS-1:0] pause;
  } port_dec_t;

  // Site picked, present in V1
  typedef struct packed {
    logic                 valid;
    logic [PORT_W-1:0]    port;
    logic                 port_committed;
    logic [NUM_PRIOS-1:0] pause;
    logic                 found;
    logic [SITE_W-1:0]    site;
    logic                 committed;
    logic                 out_of_turn;
    logic                 owed_visit;
  } site_dec_t;

  // Service picked, present in Q
  typedef struct packed {
    logic                  valid;
    logic [PORT_W-1:0]     port;
    logic                  port_committed;
    logic [NUM_PRIOS-1:0]  pause;
    logic                  site_found;
    logic [SITE_W-1:0]     site;
    logic                  site_committed;
    logic                  site_out_of_turn;
    logic                  site_owed_visit;
    logic                  site_skip;
    site_cfg_t             site_cfg;
    site_state_t           site_state;
    logic                  found;
    logic [SERVICE_W-1:0]  service;
    logic                  committed;
    logic                  out_of_turn;
    logic                  miss;
    logic [SVC_QUEUES-1:0] queues;
  } service_dec_t;

  // Queue picked, present in C1
  typedef struct packed {
    logic                  valid;
    logic [PORT_W-1:0]     port;
    logic                  port_committed;
    logic                  site_found;
    logic [SITE_W-1:0]     site;
    logic                  site_committed;
    logic                  site_out_of_turn;
    logic                  site_owed_visit;
    logic                  site_skip;
    site_cfg_t             site_cfg;
    site_state_t           site_state;
    logic                  service_found;
    logic [SERVICE_W-1:0]  service;
    logic                  service_committed;
    logic                  service_out_of_turn;
    logic                  service_skip;
    logic [QUANTUM_W-1:0]  service_quantum;
    logic [DEFICIT_W-1:0]  service_deficit;
    logic                  miss;
    logic [SVC_QUEUES-1:0] queues;
    logic                  queue_found;
    logic [KIDX_W-1:0]     queue_index;
    logic                  queue_skip;
    logic [KIDX_W-1:0]     queue_ptr;
    logic [QUANTUM_W-1:0]  queue_quantum;
    logic [DEFICIT_W-1:0]  queue_deficit;
    logic                  pop;
    logic [PRIO_W-1:0]     prio;
    logic [LEN_W-1:0]      length;
    logic                  more;
  } queue_dec_t;

  // Port-level site pointers and site turns, written at commit. The excess
  // pointer passes over the sites from its old value up to the site.
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [SITE_W-1:0] site;
    logic              committed_we;
    logic [SITE_W-1:0] committed_ptr;
    logic              excess_we;
    logic [SITE_W-1:0] excess_ptr;
    logic              turn_end;
    logic              out_of_turn;
    logic              empty;
    logic              credit;
  } site_ptr_update_t;

  // Service turns at commit. The excess pointer of the site passes over the
  // services from its old value up to the service.
  typedef struct packed {
    logic                 pass;
    logic [SERVICE_W-1:0] from;
    logic [SERVICE_W-1:0] first;
    logic [SERVICE_W-1:0] last;
    logic                 turn_end;
    logic                 out_of_turn;
    logic                 empty;
    logic [SERVICE_W-1:0] service;
  } service_turn_t;

  // Site work vector rewritten at commit
  typedef struct packed {
    logic                 valid;
    logic [SITE_W-1:0]    site;
    logic [NUM_PRIOS-1:0] work;
    logic                 service_valid;
    logic [SERVICE_W-1:0] service;
    logic [NUM_PRIOS-1:0] service_only;
    logic                 frames;
  } site_rewrite_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Priorities that have work among the given queue indices
  function automatic logic [NUM_PRIOS-1:0] queues_to_prios(
      input logic [SVC_QUEUES-1:0] queues, input logic [SVC_QUEUES-1:0][PRIO_W-1:0] prio_map);
    logic [NUM_PRIOS-1:0] prios;
    prios = '0;
    for (int unsigned k = 0; k < SVC_QUEUES; k++) begin
      if (queues[k]) begin
        prios[prio_map[k]] = 1'b1;
      end
    end
    return prios;
  endfunction

  // Queue indices whose priority is set in the mask
  function automatic logic [SVC_QUEUES-1:0] prios_to_queues(
      input logic [NUM_PRIOS-1:0] prios, input logic [SVC_QUEUES-1:0][PRIO_W-1:0] prio_map);
    logic [SVC_QUEUES-1:0] queues;
    for (int unsigned k = 0; k < SVC_QUEUES; k++) begin
      queues[k] = prios[prio_map[k]];
    end
    return queues;
  endfunction

  // Lane selects with an explicit default, so that no index passes the six
  // DWRR lanes
  function automatic logic [QUANTUM_W-1:0] lane_quantum(
      input logic [DWRR_QUEUES-1:0][QUANTUM_W-1:0] quanta, input logic [KIDX_W-1:0] lane);
    logic [QUANTUM_W-1:0] quantum;
    quantum = '0;
    for (int unsigned i = 0; i < DWRR_QUEUES; i++) begin
      if (lane == KIDX_W'(i)) begin
        quantum = quanta[i];
      end
    end
    return quantum;
  endfunction

  function automatic logic [DEFICIT_W-1:0] lane_deficit(
      input logic [DWRR_QUEUES-1:0][DEFICIT_W-1:0] deficits, input logic [KIDX_W-1:0] lane);
    logic [DEFICIT_W-1:0] deficit;
    deficit = '0;
    for (int unsigned i = 0; i < DWRR_QUEUES; i++) begin
      if (lane == KIDX_W'(i)) begin
        deficit = deficits[i];
      end
    end
    return deficit;
  endfunction

  // Cells a frame counts for port readiness, at least one
  function automatic logic [FRAME_CELLS_W-1:0] frame_cells(input logic [LEN_W-1:0] length);
    logic [FRAME_CELLS_W-1:0] whole;
    whole = FRAME_CELLS_W'(length[LEN_W-1:6]);
    return (length[5:0] != '0 || length == '0) ? whole + 1'b1 : whole;
  endfunction

  function automatic logic deficit_positive(input logic [DEFICIT_W-1:0] deficit);
    return !deficit[DEFICIT_W-1] && (deficit != '0);
  endfunction

  // Credit for the next turn. A positive balance is dropped, and a zero
  // quantum counts as one byte so that a child can never be skipped forever.
  function automatic logic [DEFICIT_W-1:0] deficit_next_turn(input logic [DEFICIT_W-1:0] deficit,
                                                             input logic [QUANTUM_W-1:0] quantum);
    logic [DEFICIT_W-1:0] carried;
    logic [QUANTUM_W-1:0] step;
    carried = deficit[DEFICIT_W-1] ? deficit : '0;
    step    = (quantum == '0) ? QUANTUM_W'(1) : quantum;
    return carried + DEFICIT_W'(step);
  endfunction

endpackage
