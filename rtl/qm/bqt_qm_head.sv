// ============================================================================
// bqt_qm_head.sv
// Per-service copy of queue head lengths
// ============================================================================

module bqt_qm_head
  import bqt_pkg::*;
#(
    parameter bqt_cfg_t CFG        = BQT_CFG_FULL,
    parameter type      head_req_t = bqt_head_req_t,
    parameter type      head_rsp_t = bqt_head_rsp_t,
    parameter type      update_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic sweep_done,

    // Scheduler view
    input  head_req_t head_req,
    output head_rsp_t head_rsp,

    // Updates, youngest first
    input update_t next_update,
    input update_t write_update
);

  localparam int unsigned SERVICES = CFG.services;
  localparam int unsigned SVC_W = (SERVICES > 1) ? $clog2(SERVICES) : 1;

  // ==========================================================================
  // Sweep
  // ==========================================================================

  logic             sweeping_q;
  logic [SVC_W-1:0] sweep_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q   <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweeping_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (int'(sweep_addr_q) == SERVICES - 1) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign sweep_done = !sweeping_q;

  // ==========================================================================
  // Copy
  // ==========================================================================

  // One table per queue slot. A read that meets a write to its address gets
  // an unknown word, and with a table per slot only the written entry is
  // lost, which the forwarding below replaces.
  typedef struct packed {
    logic [LEN_W-1:0] length;
    logic             more;
  } entry_t;

  logic   [SVC_W-1:0] write_addr;
  entry_t             write_entry;
  entry_t             read_entry  [SVC_QUEUES];

  assign write_addr         = sweeping_q ? sweep_addr_q : write_update.service;
  assign write_entry.length = sweeping_q ? '0 : write_update.length;
  assign write_entry.more   = !sweeping_q && write_update.more;

  for (genvar slot = 0; slot < SVC_QUEUES; slot++) begin : g_slot

    logic write_en;

    assign write_en = sweeping_q || (write_update.valid && write_update.slot == slot);

    bqt_ram_1r1w #(
        .DEPTH(SERVICES),
        .WIDTH($bits(entry_t))
    ) u_copy (
        .clk  (clk),
        .re   (head_req.valid),
        .raddr(head_req.service[SVC_W-1:0]),
        .rdata(read_entry[slot]),
        .we   (write_en),
        .waddr(write_addr),
        .wdata(write_entry),
        .wmask('1)
    );

  end

  // ==========================================================================
  // Response forwarding
  // ==========================================================================

  // The entries read in cycle t miss the write of cycle t, the write of t + 1
  // and the next enqueue update, so the three are laid over them in age order.
  update_t             last_update_q;
  logic    [SVC_W-1:0] req_service_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_update_q <= '0;
    end else begin
      last_update_q <= write_update;
    end
  end

  always_ff @(posedge clk) begin
    if (head_req.valid) begin
      req_service_q <= head_req.service[SVC_W-1:0];
    end
  end

  function automatic head_rsp_t overlay(head_rsp_t response, update_t update,
                                        logic [SVC_W-1:0] service);
    head_rsp_t result;
    result = response;
    if (update.valid && update.service == service) begin
      result.length[update.slot] = update.length;
      result.more[update.slot]   = update.more;
    end
    return result;
  endfunction

  always_comb begin
    head_rsp = '0;
    for (int unsigned slot = 0; slot < SVC_QUEUES; slot++) begin
      head_rsp.length[slot] = read_entry[slot].length;
      head_rsp.more[slot]   = read_entry[slot].more;
    end
    head_rsp = overlay(head_rsp, last_update_q, req_service_q);
    head_rsp = overlay(head_rsp, write_update, req_service_q);
    head_rsp = overlay(head_rsp, next_update, req_service_q);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Sweep and requests
  bqt_qm_head_no_update_in_sweep :
  assert property (sweeping_q |-> !write_update.valid && !next_update.valid)
  else $error("bqt_qm_head: update during the post-reset sweep");

  bqt_qm_head_no_request_in_sweep :
  assert property (sweeping_q |-> !head_req.valid)
  else $error("bqt_qm_head: head request during the post-reset sweep");

  bqt_qm_head_sweep_once :
  assert property (sweep_done |=> sweep_done)
  else $error("bqt_qm_head: sweep restarted without reset");
`endif

endmodule
