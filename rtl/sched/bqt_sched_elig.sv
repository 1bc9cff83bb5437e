// ============================================================================
// bqt_sched_elig.sv
// Site and port work-per-priority bitmaps
// ============================================================================

module bqt_sched_elig
  import bqt_pkg::*;
  import bqt_sched_pkg::*;
#(
    parameter  bqt_cfg_t    CFG        = BQT_CFG_FULL,
    parameter  type         enq_note_t = bqt_enq_note_t,
    localparam int unsigned LANES      = sweep_lanes(CFG),
    localparam int unsigned WORDS      = sweep_words(CFG),
    localparam int unsigned WORD_W     = index_width(WORDS)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Queue and shaper state
    input logic [cfg_queues(CFG)-1:0]             nonempty,
    input logic [   CFG.services-1:0]             service_pir_ok,
    input logic [   CFG.services-1:0]             service_owed,
    input logic [      CFG.sites-1:0]             site_pir_ok,
    input logic [     SVC_QUEUES-1:0][PRIO_W-1:0] prio_map,
    input logic [      CFG.ports-1:0][SITE_W-1:0] port_first,
    input logic [      CFG.ports-1:0][SITE_W-1:0] port_last,

    // Enqueues and their parent lookup
    input  enq_note_t                 enq_note,
    output logic                      parent_read,
    output logic      [SERVICE_W-1:0] parent_read_addr,
    input  logic      [   SITE_W-1:0] parent_rdata,

    // Parent sweep
    output logic [WORD_W-1:0]             sweep_addr,
    input  logic                          sweep_stall,
    input  logic [ LANES-1:0][SITE_W-1:0] sweep_rdata,

    // Decisions in Q and C1
    input logic                          queue_stage_valid,
    input logic          [SERVICE_W-1:0] queue_stage_service,
    input logic                          commit_stage_valid,
    input logic          [SERVICE_W-1:0] commit_stage_service,
    input logic                          commit_stage_visit,
    input site_rewrite_t                 site_rewrite,

    // Bitmaps, with the site of the last commit held apart from its port
    output logic [CFG.sites-1:0][NUM_PRIOS-1:0] site_work,
    output logic [CFG.sites-1:0]                site_frames,
    output logic [CFG.sites-1:0][NUM_PRIOS-1:0] site_owed_work,
    output logic [CFG.ports-1:0][NUM_PRIOS-1:0] port_others,
    output logic [CFG.ports-1:0][NUM_PRIOS-1:0] port_held_keep,
    output logic [CFG.ports-1:0][NUM_PRIOS-1:0] port_held_clear,
    output logic                                held_site_ok,
    output logic                                held_service_ok
);

  localparam int unsigned VIDX_W = index_width(CFG.services);
  localparam int unsigned SIDX_W = index_width(CFG.sites);
  localparam int unsigned SWEEP_INDEX_W = WORD_W + $clog2(LANES);

  // ==========================================================================
  // Arrays read by an index, zero past the last entry
  // ==========================================================================

  // The sweep index holds a word and a lane, because the services fill whole
  // words of LANES
  logic [2**SWEEP_INDEX_W-1:0]                 sweep_pir_ok;
  logic [2**SWEEP_INDEX_W-1:0]                 sweep_owed;
  logic [2**SWEEP_INDEX_W-1:0][SVC_QUEUES-1:0] sweep_nonempty;
  logic [       2**VIDX_W-1:0]                 pir_ok_padded;

  assign sweep_pir_ok   = (2 ** SWEEP_INDEX_W)'(service_pir_ok);
  assign sweep_owed     = (2 ** SWEEP_INDEX_W)'(service_owed);
  assign sweep_nonempty = (2 ** SWEEP_INDEX_W * SVC_QUEUES)'(nonempty);
  assign pir_ok_padded  = (2 ** VIDX_W)'(service_pir_ok);

  // ==========================================================================
  // Enqueue sets
  // ==========================================================================

  logic              enq_valid;
  logic [VIDX_W-1:0] enq_service;
  logic [PRIO_W-1:0] enq_prio;

  assign parent_read      = init_done && enq_note.valid;
  assign parent_read_addr = SERVICE_W'(enq_note.queue >> $clog2(SVC_QUEUES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_valid   <= 1'b0;
      enq_service <= '0;
      enq_prio    <= '0;
    end else begin
      enq_valid   <= parent_read;
      enq_service <= VIDX_W'(parent_read_addr);
      enq_prio    <= prio_map[enq_note.queue[$clog2(SVC_QUEUES)-1:0]];
    end
  end

  // ==========================================================================
  // Sweep sets of conforming services with work
  // ==========================================================================

  logic [   WORD_W-1:0]                sweep_position;
  logic                                sweep_valid;
  logic [    LANES-1:0][NUM_PRIOS-1:0] lane_work_d;
  logic [    LANES-1:0][NUM_PRIOS-1:0] lane_work_q;
  logic [    LANES-1:0]                lane_frames_d;
  logic [    LANES-1:0]                lane_frames_q;
  logic [    LANES-1:0][NUM_PRIOS-1:0] lane_owed_d;
  logic [    LANES-1:0][NUM_PRIOS-1:0] lane_owed_q;
  logic                                commit_stage_valid_q;
  logic [SERVICE_W-1:0]                commit_stage_service_q;
  logic                                commit_stage_valid_qq;
  logic [SERVICE_W-1:0]                commit_stage_service_qq;
  logic                                commit_stage_visit_q;
  logic                                commit_stage_visit_qq;
  logic                                reread;
  logic [   WORD_W-1:0]                reread_word;
  logic [   WORD_W-1:0]                sweep_word;

  // The word of a visited service is read again in C4, out of turn, because
  // its commit cleared the owed work of its site and the service may still
  // be owed a turn and conform. Decisions are a slot apart, so re-reads take
  // at most every other cycle and the sweep still advances.
  assign sweep_word = reread ? reread_word : sweep_position;
  assign sweep_addr = sweep_word;

  // A service whose decision is in Q, C1 or C2
  function automatic logic in_decision(logic [SERVICE_W-1:0] service);
    return (queue_stage_valid && queue_stage_service == service) ||
        (commit_stage_valid && commit_stage_service == service) ||
        (commit_stage_valid_q && commit_stage_service_q == service);
  endfunction

  // The queue and shaper bits of a service lag its commit by two cycles, and
  // a sweep lane lands one cycle after it is read. The sweep therefore leaves
  // out the service of a decision in Q, C1 and C2, which the commit rewrite
  // covers, instead of setting its site from stale bits. The owed turns of a
  // service change one cycle later still, so its owed work is left out in C3
  // as well.
  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      // The bits above the sweep index are zero
      /* verilator lint_off UNUSEDSIGNAL */
      int unsigned service;
      /* verilator lint_on UNUSEDSIGNAL */
      logic        served;
      logic        marking;
      service = 32'(sweep_word) * LANES + i;
      served = in_decision(SERVICE_W'(service));
      marking = commit_stage_valid_qq && commit_stage_service_qq == SERVICE_W'(service);
      lane_work_d[i] = (sweep_pir_ok[SWEEP_INDEX_W'(service)] && !served) ?
          queues_to_prios(sweep_nonempty[SWEEP_INDEX_W'(service)], prio_map) : '0;
      lane_frames_d[i] = !served && sweep_nonempty[SWEEP_INDEX_W'(service)] != '0;
      lane_owed_d[i] = (sweep_owed[SWEEP_INDEX_W'(service)] && !marking) ? lane_work_d[i] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_position          <= '0;
      sweep_valid             <= 1'b0;
      lane_work_q             <= '0;
      lane_frames_q           <= '0;
      lane_owed_q             <= '0;
      commit_stage_valid_q    <= 1'b0;
      commit_stage_service_q  <= '0;
      commit_stage_valid_qq   <= 1'b0;
      commit_stage_service_qq <= '0;
      commit_stage_visit_q    <= 1'b0;
      commit_stage_visit_qq   <= 1'b0;
      reread                  <= 1'b0;
      reread_word             <= '0;
    end else begin
      sweep_valid             <= init_done && !sweep_stall;
      lane_work_q             <= lane_work_d;
      lane_frames_q           <= lane_frames_d;
      lane_owed_q             <= lane_owed_d;
      commit_stage_valid_q    <= commit_stage_valid;
      commit_stage_service_q  <= commit_stage_service;
      commit_stage_valid_qq   <= commit_stage_valid_q;
      commit_stage_service_qq <= commit_stage_service_q;
      commit_stage_visit_q    <= commit_stage_valid && commit_stage_visit;
      commit_stage_visit_qq   <= commit_stage_visit_q;
      reread                  <= commit_stage_visit_qq;
      reread_word             <= WORD_W'(commit_stage_service_qq >> $clog2(LANES));
      if (init_done && !sweep_stall && !reread) begin
        sweep_position <= (32'(sweep_position) == WORDS - 1) ? '0 : sweep_position + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Sets per site
  // ==========================================================================

  logic [CFG.sites-1:0][NUM_PRIOS-1:0] sets;
  logic [CFG.sites-1:0]                frame_sets;
  logic [CFG.sites-1:0][NUM_PRIOS-1:0] owed_sets;
  logic                                enq_served;

  // An enqueue to a service in Q, C1 or C2 would set its site from the
  // conformance before that decision's own charge, and the C3 correction
  // would then keep the stale bit. Such a set is left to the commit rewrite
  // and to the sweep, which reaches the service within 64 cycles.
  // always_comb, not assign, so the stage signals read inside the function
  // are in its sensitivity
  always_comb enq_served = in_decision(SERVICE_W'(enq_service));

  always_comb begin
    for (int unsigned s = 0; s < CFG.sites; s++) begin
      sets[s]       = '0;
      frame_sets[s] = 1'b0;
      owed_sets[s]  = '0;
      for (int unsigned i = 0; i < LANES; i++) begin
        if (sweep_valid && sweep_rdata[i] == SITE_W'(s)) begin
          sets[s] |= lane_work_q[i];
          frame_sets[s] |= lane_frames_q[i];
          owed_sets[s] |= lane_owed_q[i];
        end
      end
      if (enq_valid && !enq_served && parent_rdata == SITE_W'(s)) begin
        frame_sets[s] = 1'b1;
        if (pir_ok_padded[enq_service]) begin
          sets[s][enq_prio] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Commit rewrite and the conformance correction
  // ==========================================================================

  // A commit rewrites its site from the work after the pop, using the served
  // service's conformance from before its own charge. Two cycles later the
  // shaper shows the charge, and bits that only that service provided are
  // cleared if it no longer conforms, except bits set by sweeps and enqueues
  // in between. The site's work is split in C2 into the bits that stay and
  // the bits that the correction may clear, so that in C3 only the late
  // conformance is left to apply.
  typedef struct packed {
    logic                 valid;
    logic [SITE_W-1:0]    site;
    logic                 service_valid;
    logic [SERVICE_W-1:0] service;
    logic [NUM_PRIOS-1:0] service_only;
  } rewrite_t;

  rewrite_t                                   rewrite_c2;
  logic     [   2**SIDX_W-1:0][NUM_PRIOS-1:0] work_padded;
  logic     [   2**SIDX_W-1:0][NUM_PRIOS-1:0] sets_padded;
  logic     [   NUM_PRIOS-1:0]                sets_c2;
  logic     [   NUM_PRIOS-1:0]                work_c2;
  logic     [   NUM_PRIOS-1:0]                clearable_c2;
  logic     [   NUM_PRIOS-1:0]                keep_c3;
  logic     [   NUM_PRIOS-1:0]                clear_c3;
  logic     [   CFG.sites-1:0]                site_select_c3;
  logic     [CFG.services-1:0]                service_select_c3;
  logic     [   NUM_PRIOS-1:0]                corrected;
  logic     [   CFG.sites-1:0][NUM_PRIOS-1:0] site_work_next;

  // Decisions are a slot apart, so no other one rewrites or corrects a site
  // while a decision is in C2. Its site's work is then taken from the site
  // bitmap and the sets alone, which keeps the live pause of the commit out
  // of this path.
  assign work_padded = (2 ** SIDX_W * NUM_PRIOS)'(site_work);
  assign sets_padded = (2 ** SIDX_W * NUM_PRIOS)'(sets);

  always_comb begin
    work_c2      = work_padded[SIDX_W'(rewrite_c2.site)] | sets_padded[SIDX_W'(rewrite_c2.site)];
    clearable_c2 = '0;
    if (rewrite_c2.valid && rewrite_c2.service_valid) begin
      clearable_c2 = rewrite_c2.service_only & ~(sets_c2 | sets_padded[SIDX_W'(rewrite_c2.site)]);
    end
  end

  // The C3 site and service are kept one-hot, so that their live conformance
  // bits are picked by an AND-OR rather than a select tree from an index.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewrite_c2        <= '0;
      sets_c2           <= '0;
      keep_c3           <= '0;
      clear_c3          <= '0;
      site_select_c3    <= '0;
      service_select_c3 <= '0;
    end else begin
      rewrite_c2 <= '{
          valid: site_rewrite.valid,
          site: site_rewrite.site,
          service_valid: site_rewrite.service_valid,
          service: site_rewrite.service,
          service_only: site_rewrite.service_only
      };
      sets_c2 <= sets_padded[SIDX_W'(site_rewrite.site)];
      keep_c3 <= work_c2 & ~clearable_c2;
      clear_c3 <= work_c2 & clearable_c2;
      for (int unsigned s = 0; s < CFG.sites; s++) begin
        site_select_c3[s] <= rewrite_c2.valid && rewrite_c2.site == SITE_W'(s);
      end
      for (int unsigned v = 0; v < CFG.services; v++) begin
        service_select_c3[v] <= rewrite_c2.valid && rewrite_c2.service_valid &&
            rewrite_c2.service == SERVICE_W'(v);
      end
    end
  end

  assign held_site_ok    = (site_pir_ok & site_select_c3) != '0;
  assign held_service_ok = (service_pir_ok & service_select_c3) != '0;
  assign corrected       = held_service_ok ? (keep_c3 | clear_c3) : keep_c3;

  // ==========================================================================
  // Site bitmaps
  // ==========================================================================

  always_comb begin
    for (int unsigned s = 0; s < CFG.sites; s++) begin
      logic [NUM_PRIOS-1:0] next;
      next = site_work[s];
      if (site_select_c3[s]) begin
        next = corrected;
      end
      if (site_rewrite.valid && site_rewrite.site == SITE_W'(s)) begin
        next = site_rewrite.work;
      end
      site_work_next[s] = next | sets[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      site_work <= '0;
    end else begin
      site_work <= site_work_next;
    end
  end

  // Sites that hold a frame in any service, whatever its conformance or
  // pause, for the owed turns of section 6.3. The commit rewrites its site
  // from the frames left after the pop.
  logic [CFG.sites-1:0] site_frames_next;

  always_comb begin
    for (int unsigned s = 0; s < CFG.sites; s++) begin
      site_frames_next[s] = frame_sets[s] ||
          ((site_rewrite.valid && site_rewrite.site == SITE_W'(s)) ? site_rewrite.frames :
                                                                     site_frames[s]);
    end
  end

  // Work of the services that are owed a turn and conform, for the visits of
  // section 6.3. Only the sweep and the re-read after a visit set it, and a
  // commit clears its site. The owed turns of the served service are not
  // known before C3, and a cleared bit costs at most one sweep pass of delay,
  // where a stale one would cost a decision.
  logic [CFG.sites-1:0][NUM_PRIOS-1:0] site_owed_work_next;

  always_comb begin
    for (int unsigned s = 0; s < CFG.sites; s++) begin
      site_owed_work_next[s] = owed_sets[s] |
          ((site_rewrite.valid && site_rewrite.site == SITE_W'(s)) ? '0 : site_owed_work[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      site_frames    <= '0;
      site_owed_work <= '0;
    end else begin
      site_frames <= site_frames_next;
      site_owed_work <= site_owed_work_next;
    end
  end

  // ==========================================================================
  // Port bitmaps
  // ==========================================================================

  // The site in C2 is left out of the registered port vectors and handed to
  // the port stage apart, as the bits that stay and the bits that the
  // correction may clear. The port stage applies the conformance that
  // reflects the charge and so sees its own last decision.
  logic [CFG.ports-1:0][NUM_PRIOS-1:0] port_others_d;
  logic [CFG.ports-1:0]                port_holds_d;

  always_comb begin
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      port_others_d[p] = '0;
      for (int unsigned s = 0; s < CFG.sites; s++) begin
        if (SITE_W'(s) >= port_first[p] && SITE_W'(s) <= port_last[p] && site_pir_ok[s] &&
            !(rewrite_c2.valid && rewrite_c2.site == SITE_W'(s))) begin
          port_others_d[p] |= site_work[s];
        end
      end
      port_holds_d[p] = rewrite_c2.valid && rewrite_c2.site >= port_first[p] &&
          rewrite_c2.site <= port_last[p] && 32'(rewrite_c2.site) < CFG.sites;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_others     <= '0;
      port_held_keep  <= '0;
      port_held_clear <= '0;
    end else begin
      port_others <= port_others_d;
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        port_held_keep[p]  <= port_holds_d[p] ? work_c2 & ~clearable_c2 : '0;
        port_held_clear[p] <= port_holds_d[p] ? work_c2 & clearable_c2 : '0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic              rewrite_c3_valid;
  logic [SITE_W-1:0] rewrite_c3_site;

  always_ff @(posedge clk) begin
    rewrite_c3_valid <= rewrite_c2.valid;
    rewrite_c3_site  <= rewrite_c2.site;
  end

  bqt_sched_work_c3_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rewrite_c3_valid |-> (keep_c3 | clear_c3) == site_work[SIDX_W'(rewrite_c3_site)])
  else $error("kept work of the C3 site is stale");

  logic selects_one_hot;

  assign selects_one_hot = $onehot0(site_select_c3) && $onehot0(service_select_c3);

  bqt_sched_c2_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rewrite_c2.valid |-> !site_rewrite.valid && site_select_c3 == '0)
  else $error("another decision rewrites a site while one is in C2");

  bqt_sched_select_c3_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) selects_one_hot)
  else $error("C3 site or service select is not one-hot");

  bqt_sched_rewrite_site_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
                   site_rewrite.valid |-> 32'(site_rewrite.site) < CFG.sites)
  else $error("site rewrite outside the site table");

  bqt_sched_sweep_period :
  assert property (@(posedge clk) disable iff (!rst_n)
                   init_done && !sweep_stall && !reread && 32'(sweep_position) == WORDS - 1 |=>
                   sweep_position == '0)
  else $error("parent sweep did not wrap");

  bqt_sched_enq_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) enq_note.valid |-> init_done)
  else $error("enqueue notice before the scheduler is ready");

  bqt_sched_sweep_word_exists :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sweep_position) < WORDS)
  else $error("parent sweep past its last word");

  bqt_sched_enq_service_exists :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> 32'(enq_service) < CFG.services)
  else $error("enqueue of a service that does not exist");
`endif

endmodule
