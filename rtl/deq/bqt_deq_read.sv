// ============================================================================
// bqt_deq_read.sv
// Frame state, read arbiter and cell read pipeline
// ============================================================================

module bqt_deq_read
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG           = BQT_CFG_FULL,
    parameter  type         xfree_t       = bqt_xfree_t,
    parameter  type         desc_pop_t    = bqt_desc_pop_t,
    parameter  type         read_bank_t   = bqt_read_bank_t,
    parameter  type         cell_rd_req_t = bqt_cell_rd_req_t,
    parameter  type         link_rd_req_t = bqt_link_rd_req_t,
    parameter  type         link_rd_rsp_t = bqt_link_rd_rsp_t,
    parameter  type         free_t        = bqt_free_t,
    parameter  type         release_t     = bqt_release_t,
    parameter  type         out_stat_t    = bqt_out_stat_t,
    parameter  type         xcharge_t     = bqt_xcharge_t,
    localparam int unsigned PORTS         = CFG.ports,
    localparam int unsigned PORT_INDEX_W  = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int unsigned LIST_INDEX_W  = $clog2(NUM_PRIOS * CFG.desc_depth)
) (
    input logic clk,
    input logic rst_n,

    // Heads of the descriptor FIFOs
    input logic [PORTS-1:0]                   express_ready,
    input logic [PORTS-1:0][      CELL_W-1:0] express_packet,
    input logic [PORTS-1:0]                   express_single,
    input logic [PORTS-1:0]                   sched_ready,
    input logic [PORTS-1:0][      PRIO_W-1:0] sched_prio,
    input logic [PORTS-1:0][LIST_INDEX_W-1:0] sched_index,
    input logic [PORTS-1:0][      CELL_W-1:0] sched_packet,
    input logic [PORTS-1:0]                   sched_single,

    // Granted read, one cycle after the grant
    output logic                         issue_valid,
    output logic      [PORT_INDEX_W-1:0] issue_port,
    output logic                         issue_start,
    output logic                         issue_express,
    output logic      [      PRIO_W-1:0] issue_prio,
    output logic      [LIST_INDEX_W-1:0] issue_index,
    input  logic      [     QUEUE_W-1:0] head_queue,
    input  bqt_attr_t                    head_attr,
    input  logic      [        TS_W-1:0] head_timestamp,

    // Port state
    input  logic [PORTS-1:0] port_enable,
    input  logic [PORTS-1:0] credit_ok,
    input  logic [PORTS-1:0] credit_hungry,
    input  logic [PORTS-1:0] xcap_ok,
    input  logic             space_ok,
    output logic             grant_valid,

    // Cell and link reads, cell return
    output read_bank_t   read_bank,
    output cell_rd_req_t rd_req,
    output link_rd_req_t link_rd_req,
    input  link_rd_rsp_t link_rd_rsp,
    output free_t        free_out,

    // Beat that meets its read data
    output logic                              beat_valid,
    output logic           [PORT_INDEX_W-1:0] beat_port,
    output logic                              beat_last,
    output logic           [      LAST_W-1:0] beat_last_bytes,
    output bqt_tuser_out_t                    beat_user,

    // Frame events
    output desc_pop_t desc_pop,
    output xfree_t    xfree,
    output release_t  release_out,
    output out_stat_t out_stat,
    output xcharge_t  xcharge,

    // Ports with a frame started and not yet fully read
    output logic [PORTS-1:0] frame_open
);

  // ==========================================================================
  // Pipeline records
  // ==========================================================================

  localparam int unsigned CELL_SHIFT = $clog2(KEEP_W);
  localparam logic [QID_W-1:0] EXPRESS_QID = QID_W'(1) << QUEUE_W;

  typedef struct packed {
    logic                    valid;
    logic [PORT_INDEX_W-1:0] port;
    logic [CELL_W-1:0]       cell_id;
    logic                    last;
    logic                    start;
    logic                    express;
  } read_t;

  typedef struct packed {
    logic                    valid;
    logic [PORT_INDEX_W-1:0] port;
    logic [CELL_W-1:0]       cell_id;
    logic                    last;
    logic [LAST_W-1:0]       last_bytes;
    bqt_tuser_out_t          user;
  } beat_t;

  read_t                    pick;
  logic  [      PRIO_W-1:0] pick_prio;
  logic  [LIST_INDEX_W-1:0] pick_index;
  read_t                    s1;
  logic  [      PRIO_W-1:0] s1_prio;
  logic  [LIST_INDEX_W-1:0] s1_index;
  read_t                    s2;
  logic  [      PRIO_W-1:0] s2_prio;
  beat_t                    beat;
  beat_t                    s3;
  logic                     s3_start;
  logic                     s3_express;
  beat_t                    s4;
  beat_t                    s5;

  // ==========================================================================
  // Frame state per port
  // ==========================================================================

  logic  [       PORTS-1:0] frame_active;

  assign frame_open = frame_active;
  logic      [PORTS-1:0][CELLS_W-1:0] cells_left;
  logic      [PORTS-1:0][ CELL_W-1:0] next_cell;
  logic      [PORTS-1:0]              frame_express;
  logic      [PORTS-1:0][QUEUE_W-1:0] frame_queue;
  bqt_attr_t [PORTS-1:0]              frame_attr;
  logic      [PORTS-1:0][   TS_W-1:0] frame_timestamp;

  // Read by a port index, zero past the last port
  localparam int unsigned PORT_SLOTS = 2 ** PORT_INDEX_W;

  logic      [PORT_SLOTS-1:0][CELLS_W-1:0] cells_left_padded;
  logic      [PORT_SLOTS-1:0][QUEUE_W-1:0] frame_queue_padded;
  bqt_attr_t [PORT_SLOTS-1:0]              frame_attr_padded;
  logic      [PORT_SLOTS-1:0][   TS_W-1:0] frame_timestamp_padded;

  assign cells_left_padded      = (PORT_SLOTS * CELLS_W)'(cells_left);
  assign frame_queue_padded     = (PORT_SLOTS * QUEUE_W)'(frame_queue);
  assign frame_attr_padded      = (PORT_SLOTS * ATTR_W)'(frame_attr);
  assign frame_timestamp_padded = (PORT_SLOTS * TS_W)'(frame_timestamp);

  // A start marks the frame active in the issue stage, and its cell count
  // arrives from the descriptor RAM one cycle later. The read spacing keeps
  // the port from being granted again before both are written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active  <= '0;
      cells_left    <= '0;
      next_cell     <= '0;
      frame_express <= '0;
      frame_queue   <= '0;
      frame_attr    <= '0;
    end else begin
      if (s1.valid) begin
        if (s1.start) begin
          frame_active[s1.port]  <= !s1.last;
          frame_express[s1.port] <= s1.express;
        end else begin
          cells_left[s1.port] <= cells_left_padded[s1.port] - 1'b1;
          if (s1.last) begin
            frame_active[s1.port] <= 1'b0;
          end
        end
      end
      if (s2.valid && s2.start) begin
        cells_left[s2.port]  <= head_attr.cells - 1'b1;
        frame_queue[s2.port] <= head_queue;
        frame_attr[s2.port]  <= head_attr;
      end
      if (s3.valid && !s3.last) begin
        next_cell[s3.port] <= link_rd_rsp.next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2.valid && s2.start && s2.express) begin
      frame_timestamp[s2.port] <= head_timestamp;
    end
  end

  // ==========================================================================
  // Offers
  // ==========================================================================

  logic [PORTS-1:0]                   grant;
  logic [PORTS-1:0]                   offer_valid;
  logic [PORTS-1:0]                   offer_start;
  logic [PORTS-1:0]                   offer_express;
  logic [PORTS-1:0]                   offer_last;
  logic [PORTS-1:0][      CELL_W-1:0] offer_cell;
  logic [PORTS-1:0][      PRIO_W-1:0] offer_prio;
  logic [PORTS-1:0][LIST_INDEX_W-1:0] offer_index;
  logic [PORTS-1:0]                   offer_valid_next;
  logic [PORTS-1:0]                   offer_express_next;
  logic [PORTS-1:0]                   offer_last_next;
  logic [PORTS-1:0][      CELL_W-1:0] offer_cell_next;

  // Each offer is for the grant in the next cycle. Grants of the last three
  // cycles are masked to keep reads of a port four cycles apart, and the link
  // of the read granted three cycles ago comes from the bypass. After an
  // express start the port starts nothing for one more cycle, until xcap_ok
  // shows that frame's charge.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic busy;
      logic charge_wait;
      logic link_here;
      logic start_express;
      logic can_start;
      busy = grant[p] || (s1.valid && s1.port == PORT_INDEX_W'(p)) ||
             (s2.valid && s2.port == PORT_INDEX_W'(p));
      charge_wait = s3.valid && s3_start && s3_express && s3.port == PORT_INDEX_W'(p);
      link_here = s3.valid && !s3.last && s3.port == PORT_INDEX_W'(p);
      start_express = express_ready[p] && xcap_ok[p];
      can_start = port_enable[p] && !charge_wait && (start_express || sched_ready[p]);

      offer_valid_next[p] = !busy && credit_ok[p] && (frame_active[p] || can_start);
      if (frame_active[p]) begin
        offer_express_next[p] = frame_express[p];
        offer_last_next[p]    = cells_left[p] == CELLS_W'(1);
        offer_cell_next[p]    = link_here ? link_rd_rsp.next : next_cell[p];
      end else if (start_express) begin
        offer_express_next[p] = 1'b1;
        offer_last_next[p]    = express_single[p];
        offer_cell_next[p]    = express_packet[p];
      end else begin
        offer_express_next[p] = 1'b0;
        offer_last_next[p]    = sched_single[p];
        offer_cell_next[p]    = sched_packet[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid   <= '0;
      offer_start   <= '0;
      offer_express <= '0;
      offer_last    <= '0;
      offer_cell    <= '0;
      offer_prio    <= '0;
      offer_index   <= '0;
    end else begin
      offer_valid   <= offer_valid_next;
      offer_start   <= ~frame_active;
      offer_express <= offer_express_next;
      offer_last    <= offer_last_next;
      offer_cell    <= offer_cell_next;
      offer_prio    <= sched_prio;
      offer_index   <= sched_index;
    end
  end

  // ==========================================================================
  // Read rate of each port
  // ==========================================================================

  localparam int unsigned WINDOW = 256;
  localparam int unsigned READ_GAP = 4;
  localparam int unsigned RANK_SHIFT = 2;
  localparam int unsigned WINDOW_W = $clog2(WINDOW);
  localparam int unsigned READS_MAX = WINDOW / READ_GAP;
  localparam int unsigned READS_W = $clog2(READS_MAX + 1);

  logic [WINDOW_W-1:0]              window_cycle;
  logic                             window_end;
  logic [   PORTS-1:0]              granted;
  logic [   PORTS-1:0][READS_W-1:0] window_reads;
  logic [   PORTS-1:0][READS_W-1:0] read_rate;
  logic [   PORTS-1:0][READS_W-1:0] window_total;

  assign window_end = window_cycle == '1;

  // The grant is registered before it is counted, to keep the adders off the
  // grant path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_cycle <= '0;
      granted      <= '0;
    end else begin
      window_cycle <= window_cycle + 1'b1;
      granted      <= grant;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_read_count
    assign window_total[p] = window_reads[p] + READS_W'(granted[p]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_reads[p] <= '0;
        read_rate[p]    <= '0;
      end else if (window_end) begin
        window_reads[p] <= '0;
        read_rate[p]    <= window_total[p];
      end else begin
        window_reads[p] <= window_total[p];
      end
    end
  end

  // ==========================================================================
  // Rank by read rate
  // ==========================================================================

  // Port q ranks above port p only when its rate exceeds p's by more than a
  // quarter of p's. Ports of one line rate stay level, so none of them is
  // starved by a strict order that would keep its rate the lowest.
  function automatic logic read_rate_above(input logic [READS_W-1:0] rate_q,
                                           input logic [READS_W-1:0] rate_p);
    logic [READS_W:0] margin;
    margin = {1'b0, rate_p} + {1'b0, rate_p >> RANK_SHIFT};
    return {1'b0, rate_q} > margin;
  endfunction

  // above[p][q] is set when port q outranks port p. It is loaded from the
  // registered rates in the first cycle of a window, so the compares run
  // from flops to flops and stay out of the grant.
  logic [PORTS-1:0][PORTS-1:0] above;
  logic                        rank_load;

  assign rank_load = window_cycle == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above <= '0;
    end else if (rank_load) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int q = 0; q < PORTS; q++) begin
          above[p][q] <= read_rate_above(read_rate[q], read_rate[p]);
        end
      end
    end
  end

  // ==========================================================================
  // Grant by rank, then round robin
  // ==========================================================================

  logic [PORTS-1:0] eligible;
  logic [PORTS-1:0] hungry;
  logic [PORTS-1:0] served;
  logic [PORTS-1:0] hungry_last;
  logic             prefer_last;
  logic [PORTS-1:0] group;
  logic [PORTS-1:0] group_best;
  logic [PORTS-1:0] candidates;
  logic [PORTS-1:0] round_robin_mask;
  logic [PORTS-1:0] round_robin_other;
  logic [PORTS-1:0] round_robin_last;
  logic [PORTS-1:0] round_robin_mask_next;
  logic             last_blocked;

  // Two last-cell reads never follow each other, so releases stay a slot
  // apart. A blocked offer leaves the eligible set before the groups are
  // formed, and the grant goes to the best of the other ports.
  assign last_blocked = s1.valid && s1.last;
  assign eligible     = offer_valid & {PORTS{space_ok}} & ~(offer_last &{PORTS{last_blocked}});
  assign hungry       = eligible & credit_hungry;
  assign served       = (|hungry) ? hungry : eligible;
  assign grant_valid  = |eligible;

  // Last cells first among the hungry ports
  //
  // A last cell can be read only in a cycle that does not follow another
  // last-cell read, so last cells take every such cycle they can and the
  // other reads fill the cycles after them. With round robin alone, four
  // 25 Gb/s ports of two-cell frames could settle at one frame in 10 cycles
  // a port. The other group keeps plain round robin, because this order
  // there moved the frame starts of a shaped service and cost it peak-rate
  // windows. The OR of the hungry last cells is formed beside the group
  // select, which keeps it off the grant path.
  assign hungry_last  = hungry & offer_last;
  assign prefer_last  = |hungry_last;
  assign group        = prefer_last ? hungry_last : served;

  // The rank is acyclic, so a group that is not empty keeps a best port. It
  // applies to the hungry ports only, because ranking the others moved the
  // frame starts of a shaped service enough to cost it its peak rate.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      group_best[p] = group[p] && (!(|hungry) || (group & above[p]) == '0);
    end
  end

  // Last-cell reads and the other reads keep round robin pointers of their
  // own. With one pointer, the grants of last cells could keep moving it past
  // a port that waits with another cell.
  assign round_robin_mask = prefer_last ? round_robin_last : round_robin_other;
  assign candidates = (|(group_best & round_robin_mask)) ? (group_best & round_robin_mask) :
      group_best;

  always_comb begin
    logic found;
    logic seen;
    found = 1'b0;
    seen  = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      grant[p]                 = candidates[p] && !found;
      found                    = found || candidates[p];
      round_robin_mask_next[p] = seen;
      seen                     = seen || grant[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_robin_other <= '0;
      round_robin_last  <= '0;
    end else if (grant_valid) begin
      if (prefer_last) begin
        round_robin_last <= round_robin_mask_next;
      end else begin
        round_robin_other <= round_robin_mask_next;
      end
    end
  end

  // Granted offer
  always_comb begin
    pick       = '0;
    pick.valid = grant_valid;
    pick_prio  = '0;
    pick_index = '0;
    for (int p = 0; p < PORTS; p++) begin
      pick.port    = pick.port | (PORT_INDEX_W'(p) & {PORT_INDEX_W{grant[p]}});
      pick.cell_id = pick.cell_id | (offer_cell[p] & {CELL_W{grant[p]}});
      pick.last    = pick.last | (offer_last[p] & grant[p]);
      pick.start   = pick.start | (offer_start[p] & grant[p]);
      pick.express = pick.express | (offer_express[p] & grant[p]);
      pick_prio    = pick_prio | (offer_prio[p] & {PRIO_W{grant[p]}});
      pick_index   = pick_index | (offer_index[p] & {LIST_INDEX_W{grant[p]}});
    end
  end

  // ==========================================================================
  // Issue and read stages
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1       <= '0;
      s1_prio  <= '0;
      s1_index <= '0;
      s2       <= '0;
      s2_prio  <= '0;
    end else begin
      s1.valid <= pick.valid;
      if (pick.valid) begin
        s1       <= pick;
        s1_prio  <= pick_prio;
        s1_index <= pick_index;
      end
      s2.valid <= s1.valid;
      if (s1.valid) begin
        s2      <= s1;
        s2_prio <= s1_prio;
      end
    end
  end

  assign issue_valid   = s1.valid;
  assign issue_port    = s1.port;
  assign issue_start   = s1.start;
  assign issue_express = s1.express;
  assign issue_prio    = s1_prio;
  assign issue_index   = s1_index;

  // The bank goes out one cycle ahead of the buffer read, and the link read
  // goes out with it so that the next cell is known before the next grant.
  always_comb begin
    read_bank           = '0;
    read_bank.valid     = s1.valid;
    read_bank.bank      = cell_bank(CFG, s1.cell_id);
    link_rd_req         = '0;
    link_rd_req.valid   = s1.valid && !s1.last;
    link_rd_req.cell_id = s1.cell_id;
    rd_req              = '0;
    rd_req.valid        = s2.valid;
    rd_req.cell_id      = s2.cell_id;
  end

  always_comb begin
    xfree       = '0;
    xfree.valid = s1.valid && s1.start && s1.express;
    xfree.port  = PORT_W'(s1.port);
  end

  // ==========================================================================
  // Frame fields and events
  // ==========================================================================

  bqt_attr_t               beat_attr;
  logic      [QUEUE_W-1:0] beat_queue;
  logic      [   TS_W-1:0] beat_timestamp;
  logic      [  LEN_W-1:0] beat_length;
  logic      [  QID_W-1:0] beat_qid;

  always_comb begin
    beat_attr           = s2.start ? head_attr : frame_attr_padded[s2.port];
    beat_queue          = s2.start ? head_queue : frame_queue_padded[s2.port];
    beat_timestamp      = s2.start ? head_timestamp : frame_timestamp_padded[s2.port];
    beat_length         = {beat_attr.cells - 1'b1, CELL_SHIFT'(0)} + LEN_W'(beat_attr.last_bytes);
    beat_qid            = s2.express ? EXPRESS_QID + QID_W'(s2.port) : QID_W'(beat_queue);

    desc_pop            = '0;
    desc_pop.valid      = s2.valid && s2.start && !s2.express;
    desc_pop.port       = PORT_W'(s2.port);
    desc_pop.prio       = s2_prio;
    desc_pop.length     = beat_length;

    beat                = '0;
    beat.valid          = s2.valid;
    beat.port           = s2.port;
    beat.cell_id        = s2.cell_id;
    beat.last           = s2.last;
    beat.last_bytes     = beat_attr.last_bytes;
    beat.user.timestamp = s2.express ? beat_timestamp : '0;
    beat.user.express   = s2.express;
    beat.user.error     = beat_attr.error;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_out <= '0;
      out_stat    <= '0;
      xcharge     <= '0;
    end else begin
      release_out.valid <= s2.valid && s2.last;
      out_stat.valid    <= s2.valid && s2.last;
      xcharge.valid     <= s2.valid && s2.start && s2.express;
      if (s2.valid && s2.last) begin
        release_out.qid  <= beat_qid;
        release_out.attr <= beat_attr;
        out_stat.qid     <= beat_qid;
        out_stat.port    <= PORT_W'(s2.port);
        out_stat.length  <= beat_length;
        out_stat.express <= s2.express;
      end
      if (s2.valid && s2.start && s2.express) begin
        xcharge.port   <= PORT_W'(s2.port);
        xcharge.length <= beat_length;
      end
    end
  end

  // ==========================================================================
  // Wait for the read data
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3         <= '0;
      s3_start   <= 1'b0;
      s3_express <= 1'b0;
      s4         <= '0;
      s5         <= '0;
    end else begin
      s3.valid <= beat.valid;
      if (beat.valid) begin
        s3         <= beat;
        s3_start   <= s2.start;
        s3_express <= s2.express;
      end
      s4.valid <= s3.valid;
      if (s3.valid) begin
        s4 <= s3;
      end
      s5.valid <= s4.valid;
      if (s4.valid) begin
        s5 <= s4;
      end
    end
  end

  assign beat_valid      = s5.valid;
  assign beat_port       = s5.port;
  assign beat_last       = s5.last;
  assign beat_last_bytes = s5.last_bytes;
  assign beat_user       = s5.user;

  // Data and link of the cell have both been read by now
  always_comb begin
    free_out         = '0;
    free_out.valid   = s5.valid;
    free_out.cell_id = s5.cell_id;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic       [PORTS-1:0] past_port_enable;
  read_bank_t             past_read_bank;

  always_ff @(posedge clk) begin
    past_port_enable <= port_enable;
    past_read_bank   <= read_bank;
  end

  bqt_deq_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("more than one port granted");

  bqt_deq_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1.valid |-> !(s2.valid && s2.port == s1.port) && !(s3.valid && s3.port == s1.port) &&
      !(s4.valid && s4.port == s1.port))
  else $error("port %0d read again within four cycles", s1.port);

  bqt_deq_no_back_to_back_last :
  assert property (@(posedge clk) disable iff (!rst_n) !(s1.valid && s1.last && s2.valid && s2.last))
  else $error("last-cell reads in consecutive cycles");

  bqt_deq_read_bank_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req.valid |-> past_read_bank.valid &&
      past_read_bank.bank == cell_bank(
      CFG, rd_req.cell_id
  ))
  else $error("cell read in a bank other than the one announced");

  bqt_deq_read_bank_used :
  assert property (@(posedge clk) disable iff (!rst_n) read_bank.valid |=> rd_req.valid)
  else $error("bank announced without a cell read");

  bqt_deq_link_response :
  assert property (@(posedge clk) disable iff (!rst_n) s3.valid && !s3.last |-> link_rd_rsp.valid)
  else $error("link response missing two cycles after its request");

  bqt_deq_start_only_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && pick.start |-> past_port_enable[pick.port])
  else $error("frame started on a disabled port");

  bqt_deq_release_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) release_out.valid |=> !release_out.valid)
  else $error("two releases in one slot");

  bqt_deq_frame_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2.valid && s2.start |-> (head_attr.cells == CELLS_W'(1)) == s2.last)
  else $error("one-cell flag disagrees with the descriptor cell count");

  // Rank
  logic [PORTS-1:0]            outranked;
  logic [PORTS-1:0]            over_limit;
  logic [PORTS-1:0][PORTS-1:0] pair_both_above;
  logic [PORTS-1:0][PORTS-1:0] pair_stale;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      outranked[p]  = (group & above[p]) != '0;
      over_limit[p] = window_reads[p] > READS_W'(READS_MAX);
      for (int q = 0; q < PORTS; q++) begin
        pair_both_above[p][q] = above[p][q] && above[q][p];
        pair_stale[p][q]      = above[p][q] != read_rate_above(read_rate[q], read_rate[p]);
      end
    end
  end

  bqt_deq_grant_not_outranked :
  assert property (@(posedge clk) disable iff (!rst_n) !(|hungry) || (grant & outranked) == '0)
  else $error("port %0d granted over a port of its group that outranks it", pick.port);

  bqt_deq_rank_antisymmetric :
  assert property (@(posedge clk) disable iff (!rst_n) pair_both_above == '0)
  else $error("two ports rank above each other");

  // The rates change at a window's end and the matrix one cycle later
  bqt_deq_rank_follows_rate :
  assert property (@(posedge clk) disable iff (!rst_n) !rank_load |-> pair_stale == '0)
  else $error("rank differs from the read rates of the latest window");

  bqt_deq_rank_leaves_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (grant != '0))
  else $error("rank left the group without a port to grant");

  bqt_deq_reads_within_window :
  assert property (@(posedge clk) disable iff (!rst_n) over_limit == '0)
  else $error("more cell reads of a port in a window than the read spacing allows");

  // Last cells first
  bqt_deq_grant_in_group :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~served) == '0)
  else $error("port %0d granted outside the group served", pick.port);

  bqt_deq_last_first :
  assert property (@(posedge clk) disable iff (!rst_n) prefer_last |-> grant_valid && pick.last)
  else $error("port %0d granted another cell while a hungry port offered a last cell", pick.port);

  // Grants that passed over a best port of the group, counted apart for the
  // two round robin pointers
  logic [1:0][PORTS-1:0][PORT_INDEX_W:0] passed_over;
  logic [1:0][PORTS-1:0]                 passed_too_often;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else if (grant_valid) begin
      for (int p = 0; p < PORTS; p++) begin
        if (group_best[p] && !grant[p]) begin
          passed_over[prefer_last][p] <= passed_over[prefer_last][p] + 1'b1;
        end else begin
          passed_over[prefer_last][p] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int p = 0; p < PORTS; p++) begin
        passed_too_often[k][p] = passed_over[k][p] >= (PORT_INDEX_W + 1)'(PORTS);
      end
    end
  end

  bqt_deq_round_robin_bound :
  assert property (@(posedge clk) disable iff (!rst_n) passed_too_often == '0)
  else $error("a port passed over by %0d grants of one round robin", PORTS);

  // Coverage of the frame start, with the readiness that built the offer
  logic [PORTS-1:0] past_sched_ready;
  logic [PORTS-1:0] past_express_ready;

  always_ff @(posedge clk) begin
    past_sched_ready   <= sched_ready;
    past_express_ready <= express_ready;
  end

  bqt_deq_cov_express_over_scheduled :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant_valid && pick.start && pick.express && past_sched_ready[pick.port]);

  bqt_deq_cov_express_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant_valid && pick.start && pick.express && !past_sched_ready[pick.port]);

  bqt_deq_cov_scheduled_beside_capped_express :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant_valid && pick.start && !pick.express && past_express_ready[pick.port]);

  bqt_deq_cov_last_before_other :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant_valid && pick.last && (hungry & ~offer_last) != '0);

  bqt_deq_cov_last_held_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      last_blocked && (offer_valid & offer_last & {PORTS{space_ok}}) != '0);
`endif

endmodule
