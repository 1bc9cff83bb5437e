// ============================================================================
// bqt_sched_site.sv
// Site stage of the decision pipeline
// ============================================================================

module bqt_sched_site
  import bqt_pkg::*;
  import bqt_sched_pkg::*;
#(
    parameter bqt_cfg_t CFG = BQT_CFG_FULL
) (
    input logic clk,
    input logic rst_n,

    // Port stage and configuration
    input port_dec_t                                port_dec,
    input logic      [CFG.ports-1:0][   SITE_W-1:0] port_first,
    input logic      [CFG.ports-1:0][   SITE_W-1:0] port_last,
    input logic      [CFG.ports-1:0][NUM_PRIOS-1:0] pfc_pause,

    // Eligibility
    input logic [CFG.sites-1:0][NUM_PRIOS-1:0] site_work,
    input logic [CFG.sites-1:0]                site_frames,
    input logic [CFG.sites-1:0][NUM_PRIOS-1:0] site_owed_work,
    input logic [CFG.sites-1:0]                site_cir_ok,
    input logic [CFG.sites-1:0]                site_pir_ok,

    // Pointer update at commit
    input site_ptr_update_t ptr_update,

    // Site table read in S2 and the result in V1
    output logic                   site_read,
    output logic      [SITE_W-1:0] site_read_index,
    output site_dec_t              site_dec
);

  localparam int unsigned PIDX_W = index_width(CFG.ports);
  localparam int unsigned SIDX_W = index_width(CFG.sites);
  localparam int unsigned GROUP = (CFG.sites < 16) ? CFG.sites : 16;

  // ==========================================================================
  // Port-level site pointers
  // ==========================================================================

  logic [CFG.ports-1:0][SITE_W-1:0] committed_ptr;
  logic [CFG.ports-1:0][SITE_W-1:0] excess_ptr;

  // Port arrays read by a port index, zero past the last port
  localparam int unsigned PORT_SLOTS = 2 ** PIDX_W;

  logic [PORT_SLOTS-1:0][   SITE_W-1:0] first_padded;
  logic [PORT_SLOTS-1:0][   SITE_W-1:0] last_padded;
  logic [PORT_SLOTS-1:0][NUM_PRIOS-1:0] pause_padded;
  logic [PORT_SLOTS-1:0][   SITE_W-1:0] committed_padded;
  logic [PORT_SLOTS-1:0][   SITE_W-1:0] excess_padded;

  assign first_padded     = (PORT_SLOTS * SITE_W)'(port_first);
  assign last_padded      = (PORT_SLOTS * SITE_W)'(port_last);
  assign pause_padded     = (PORT_SLOTS * NUM_PRIOS)'(pfc_pause);
  assign committed_padded = (PORT_SLOTS * SITE_W)'(committed_ptr);
  assign excess_padded    = (PORT_SLOTS * SITE_W)'(excess_ptr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_ptr <= '0;
      excess_ptr    <= '0;
    end else if (ptr_update.valid) begin
      if (ptr_update.committed_we) begin
        committed_ptr[PIDX_W'(ptr_update.port)] <= ptr_update.committed_ptr;
      end
      if (ptr_update.excess_we) begin
        excess_ptr[PIDX_W'(ptr_update.port)] <= ptr_update.excess_ptr;
      end
    end
  end

  // ==========================================================================
  // Sites waiting out of turn
  // ==========================================================================

  // A waiting site may take its owed turn ahead of the excess pointer. Its
  // turns are marked over the range that its port's S1 searched, which a
  // topology write may change while the decision is in flight. A site with
  // frames is shaped out when its own PIR bucket is negative or when none of
  // its services with work conforms.
  logic [ CFG.sites-1:0]             shaped_in;
  logic [ CFG.sites-1:0]             searched;
  logic [ CFG.sites-1:0]             waiting;
  logic [ CFG.ports-1:0][SITE_W-1:0] search_first;
  logic [ CFG.ports-1:0][SITE_W-1:0] search_last;
  logic [PORT_SLOTS-1:0][SITE_W-1:0] search_first_padded;
  logic [PORT_SLOTS-1:0][SITE_W-1:0] search_last_padded;

  assign search_first_padded = (PORT_SLOTS * SITE_W)'(search_first);
  assign search_last_padded  = (PORT_SLOTS * SITE_W)'(search_last);

  always_comb begin
    for (int unsigned s = 0; s < CFG.sites; s++) begin
      shaped_in[s] = site_pir_ok[s] && site_work[s] != '0;
    end
  end

  // S1 to the mark one cycle after C2
  bqt_sched_owed #(
      .COUNT      (CFG.sites),
      .INDEX_W    (SITE_W),
      .SEARCH_LEAD(7)
  ) u_owed (
      .clk        (clk),
      .rst_n      (rst_n),
      .mark       (ptr_update.valid && ptr_update.excess_we),
      .mark_from  (excess_padded[PIDX_W'(ptr_update.port)]),
      .mark_first (search_first_padded[PIDX_W'(ptr_update.port)]),
      .mark_last  (search_last_padded[PIDX_W'(ptr_update.port)]),
      .child      (ptr_update.site),
      .turn_end   (ptr_update.valid && ptr_update.turn_end),
      .out_of_turn(ptr_update.out_of_turn),
      .empty      (ptr_update.valid && ptr_update.empty),
      .sample     (searched),
      .work       (site_frames),
      .conforms   (shaped_in),
      .waiting    (waiting)
  );

  // Sites whose deficit is positive, copied from the site table's writes. A
  // site is visited for its owed services only while it has credit, so such
  // visits never take more than the site's share of its port.
  logic [CFG.sites-1:0] credit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= '1;
    end else if (ptr_update.valid) begin
      credit[SIDX_W'(ptr_update.site)] <= ptr_update.credit;
    end
  end

  // ==========================================================================
  // S1 eligible sites of the port
  // ==========================================================================

  logic [  PIDX_W-1:0] port_index;
  logic [   SITE_W-1:0] first;
  logic [   SITE_W-1:0] last;
  logic [NUM_PRIOS-1:0] mask;
  logic [CFG.sites-1:0] eligible;
  logic [CFG.sites-1:0] committed;
  logic [CFG.sites-1:0] ahead;

  always_comb begin
    port_index = PIDX_W'(port_dec.port);
    first      = first_padded[port_index];
    last       = last_padded[port_index];
    mask       = ~(pause_padded[port_index] | port_dec.pause);
    for (int unsigned s = 0; s < CFG.sites; s++) begin
      searched[s] = port_dec.valid && SITE_W'(s) >= first && SITE_W'(s) <= last;
      eligible[s] = SITE_W'(s) >= first && SITE_W'(s) <= last && site_pir_ok[s] &&
          (site_work[s] & mask) != '0;
      ahead[s] = waiting[s] || (credit[s] && (site_owed_work[s] & mask) != '0);
    end
    committed = eligible & site_cir_ok;
  end

  port_dec_t s1_dec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_dec       <= '0;
      search_first <= '0;
      search_last  <= '0;
    end else begin
      s1_dec <= port_dec;
      if (port_dec.valid) begin
        search_first[port_index] <= first;
        search_last[port_index]  <= last;
      end
    end
  end

  // ==========================================================================
  // S2 pick, committed sites first
  // ==========================================================================

  logic              committed_found;
  logic [SITE_W-1:0] committed_index;
  logic              waiting_found;
  logic [SITE_W-1:0] waiting_index;
  logic              excess_found;
  logic [SITE_W-1:0] excess_index;
  logic              waiting_owed;

  // The pick carries each site's own owed turn, which tells a site that is
  // owed a turn from one that is visited for its services
  logic              unused_committed_data;
  logic              unused_excess_data;

  bqt_sched_pick #(
      .COUNT  (CFG.sites),
      .GROUP  (GROUP),
      .INDEX_W(SITE_W)
  ) u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .committed      (committed),
      .eligible       (eligible),
      .waiting        (ahead),
      .committed_ptr  (committed_padded[port_index]),
      .excess_ptr     (excess_padded[port_index]),
      .data           (waiting),
      .committed_found(committed_found),
      .committed_index(committed_index),
      .waiting_found  (waiting_found),
      .waiting_index  (waiting_index),
      .excess_found   (excess_found),
      .excess_index   (excess_index),
      .committed_data (unused_committed_data),
      .waiting_data   (waiting_owed),
      .excess_data    (unused_excess_data)
  );

  // A waiting site that is also the first from the pointer takes its turn
  // there, so only a pick past it is out of turn. A site out of turn that is
  // not owed a turn itself is visited for its owed services only.
  logic out_of_turn;
  logic owed_visit;

  assign out_of_turn     = !committed_found && waiting_found && waiting_index != excess_index;
  assign owed_visit      = out_of_turn && !waiting_owed;
  assign site_read       = s1_dec.valid && excess_found;
  assign site_read_index = committed_found ? committed_index :
      (waiting_found ? waiting_index : excess_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      site_dec <= '0;
    end else begin
      site_dec.valid          <= s1_dec.valid;
      site_dec.port           <= s1_dec.port;
      site_dec.port_committed <= s1_dec.committed;
      site_dec.pause          <= s1_dec.pause;
      site_dec.found          <= s1_dec.valid && excess_found;
      site_dec.site           <= site_read_index;
      site_dec.committed      <= committed_found;
      site_dec.out_of_turn    <= out_of_turn;
      site_dec.owed_visit     <= owed_visit;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [   SITE_W-1:0] first_q;
  logic [   SITE_W-1:0] last_q;
  logic [CFG.sites-1:0] waiting_q;
  logic [CFG.sites-1:0] ahead_q;

  always_ff @(posedge clk) begin
    first_q   <= first;
    last_q    <= last;
    waiting_q <= waiting;
    ahead_q   <= ahead;
  end

  bqt_sched_site_in_port_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   site_read |-> site_read_index >= first_q && site_read_index <= last_q)
  else $error("site picked outside its port range");

  bqt_sched_site_out_of_turn_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
                   site_read && out_of_turn |-> ahead_q[SIDX_W'(site_read_index)])
  else $error("site served out of turn without waiting");

  bqt_sched_site_visit_not_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   site_read && out_of_turn |-> owed_visit == !waiting_q[SIDX_W'(site_read_index)])
  else $error("owed visit flag differs from the site's own owed turn");

  bqt_sched_site_cov_owed_visit :
  cover property (@(posedge clk) disable iff (!rst_n) site_read && owed_visit);

  bqt_sched_site_cov_out_of_turn :
  cover property (@(posedge clk) disable iff (!rst_n) site_read && out_of_turn);

  bqt_sched_site_pointer_port :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ptr_update.valid |-> 32'(ptr_update.port) < CFG.ports)
  else $error("pointer update for a port that does not exist");

  bqt_sched_site_port_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
                   port_dec.valid |-> 32'(port_dec.port) < CFG.ports)
  else $error("decision for a port that does not exist");
`endif

endmodule
