// ============================================================================
// bqt_cls_test_combined.svh
// Lossless incast through the classifier into Bequia-TM
// ============================================================================

localparam int COMBINED_PRIO  = 3;
localparam int COMBINED_DSCP  = 26;
localparam int COMBINED_XOFF  = 64;
localparam int COMBINED_XON   = 32;
localparam int CLS_WORST_DELAY = 305;

// The ingress ports share one stream, so a frame that its link has let go
// can still wait for the frames of the other ports. With Bequia-TM ready,
// each jumbo port's frame takes its 144 beats and at most as long again
// while the classifier's buffer frees the jumbo frame ahead of it, and each
// other port's frame at most 4 beats. That wait is part of the partner's
// response.
localparam int MERGE_ALLOW = 4 * 2 * 144 + 12 * 4;

// Link rates in Mb/s: lossless ports 0 to 3, jumbo ports 8 to 11
int combined_link[PORTS] = '{20000, 20000, 20000, 20000, 0, 0, 0, 0, 4500, 4500, 4500, 4500, 0, 0, 0, 0};
int combined_reserve[PORTS];

// Headroom reserve R of a pair for a response of the given cycles, as
// Bequia-TM's specification gives it
function automatic int combined_reserve_cells(input int mbps, input int delay_cycles);
  real seconds = real'(delay_cycles + 10) / (real'(CORE_MHZ) * 1.0e6);
  real bits    = real'(mbps) * 1.0e6 * seconds;
  return 2 * int'($ceil(bits / (85.0 * 8.0))) + TM_MAX_CELLS;
endfunction

// Bequia-TM: class 0 lossless on priority 3, a pair for each lossless port
// sized for the partner's response plus the classifier's worst-case delay
task automatic combined_tm_config();
  int reserved = 0;
  tm_write(TM_LOSSLESS, 'h8 | COMBINED_PRIO);
  for (int p = 0; p < 4; p++) begin
    combined_reserve[p] = combined_reserve_cells(combined_link[p], xoff_delay + MERGE_ALLOW + CLS_WORST_DELAY);
    reserved += combined_reserve[p] + TM_MAX_CELLS;
    tm_write(TM_PAIR + 16 * (2 * p) + 'h0, COMBINED_XOFF);
    tm_write(TM_PAIR + 16 * (2 * p) + 'h4, COMBINED_XON);
    tm_write(TM_PAIR + 16 * (2 * p) + 'h8, combined_reserve[p]);
  end
  tm_write(TM_SHARED_LIM, TM_TOTAL_CELLS - reserved - 2048);
  for (int p = 0; p < 2; p++) tm_write(TM_PORT_CTRL + 4 * p, 1 | (mac_limit << 8));
endtask

// Classifier: ports 0 and 1 take their PFC priority from DSCP and trust
// DSCP, ports 2 and 3 take it from PCP and trust MPLS TC. The jumbo ports
// are lossy and go to Bequia-TM's port 1.
task automatic combined_cls_config();
  int prio_of[64];
  foreach (prio_of[d]) prio_of[d] = d == COMBINED_DSCP ? COMBINED_PRIO : d == 46 ? 5 : 0;
  for (int i = 0; i < COS_ENTRIES; i++) begin
    set_cos(1, i, i == COS_DSCP_BASE + COMBINED_DSCP ? 2 : i < COS_DSCP_BASE ? 1 : 0, 0);
    set_cos(2, i, i >= COS_TC_BASE ? i - COS_TC_BASE : 1, 0);
  end
  for (int p = 0; p < 4; p++) begin
    set_service(10 + p, 1'b1, p < 2 ? TRUST_DSCP : TRUST_MPLS, p < 2 ? 1 : 2, 1'b0, 1'b0, 0);
    set_port(p, KEY_PORT, 1'b0, p < 2, 0, 10 + p);
    if (p < 2) set_port_dscp(p, prio_of);
  end
  for (int p = 8; p < 12; p++) begin
    set_service(62 + p, 1'b1, TRUST_DEFAULT, 0, 1'b0, 1'b0, 4);
    set_port(p, KEY_PORT, 1'b0, 1'b0, 0, 62 + p);
  end
endtask

// A frame of a lossless port, lossless or not, with the priority its
// link pauses it by
function automatic bqt_cls_frame combined_frame(input int port, input bit lossless);
  bqt_cls_frame f = combined_headers(port, lossless);
  for (int i = 0; i < 4; i++) f.data[ID_BYTE+i] = 8'(f.id >> (8 * i));
  return f;
endfunction

function automatic bqt_cls_frame combined_headers(input int port, input bit lossless);
  bqt_cls_frame f;
  if (port >= 8) begin
    f = sized_frame("ipv4_udp_t0", CFG.max_frame_bytes);
    f.pfc_prio = 0;
    return f;
  end
  if (port < 2) begin
    int dscp = lossless ? COMBINED_DSCP : 0;
    f = sized_frame("ipv4_udp_t0", 65 + $urandom_range(135));
    f.data[15] = 8'(dscp << 2);
    f.pfc_prio = lossless ? COMBINED_PRIO : 0;
  end else begin
    int pcp = lossless ? COMBINED_PRIO : 0;
    f = sized_frame("ipv4_udp_t1", 65 + $urandom_range(135));
    f.data[14] = {3'(pcp), f.data[14][4:0]};
    f.data[16] = 8'h88;
    f.data[17] = 8'h47;
    f.data[20] = {f.data[20][7:4], 3'($urandom_range(7)), 1'b1};
    f.pfc_prio = pcp;
  end
  return f;
endfunction

// Links kept full until the feed stops
bit combined_feeding;

task automatic combined_feed();
  while (combined_feeding) begin
    for (int p = 0; p < PORTS; p++) begin
      if (combined_link[p] == 0) continue;
      while (link_pending[p].size() < 8) link_pending[p].push_back(combined_frame(p, $urandom_range(3) != 0));
    end
    @(posedge clk);
  end
endtask

// Lossless drops, headroom against R and XOFF per pair, and every frame
// that entered Bequia-TM since the given counts either left or was dropped
task automatic combined_check(input string phase, input int link_base, input longint out_base,
                              input bit at_rest = 1'b1);
  longint drops = 0;
  int     data;
  for (int r = 1; r <= TM_DROP_REASONS; r++) begin
    tm_read(TM_DROP_COUNT + 8 * r, data);
    drops += data;
    if (r == TM_HEADROOM_DROP && data != 0) tb_error($sformatf("%s: %0d lossless frames dropped", phase, data));
    tm_read(TM_DROP_COUNT + 8 * r + 4, data);
  end
  $display("[%0d] %s: %0d frames into Bequia-TM, %0d out, %0d dropped", cycle, phase,
           frames_out - link_base, tm_frames_out - out_base, drops);
  if (at_rest && frames_out - link_base != tm_frames_out - out_base + drops) begin
    tb_error($sformatf("%s: frames into Bequia-TM do not equal frames out plus drops", phase));
  end
  if (at_rest && drops == 0) begin
    foreach (tm_inside[id]) begin
      tb_error($sformatf("%s: frame %0d entered Bequia-TM at %0d and never left", phase, id, tm_inside[id]));
    end
  end
  if (at_rest && tm_inside.num() != 0) begin
    int free_cells;
    int credits[2];
    tm_read('h0_000C, free_cells);
    for (int p = 0; p < 2; p++) tm_read('h5_0040 + 4 * p, credits[p]);
    $display("[%0d] %s: Bequia-TM holds %0d frames, %0d free cells, credits %0d and %0d, MAC beats %0d and %0d",
             cycle, phase, tm_inside.num(), free_cells, credits[0], credits[1], mac_held[0], mac_held[1]);
  end
  for (int p = 0; p < 4; p++) begin
    int xoffs;
    int high;
    tm_read(TM_PAIR_STATS + 8 * (2 * p), xoffs);
    tm_read(TM_PAIR_STATS + 8 * (2 * p) + 4, high);
    $display("[%0d] %s: port %0d headroom high-water %0d of R %0d, %0d XOFF assertions, paused %0d cycles",
             cycle, phase, p, high, combined_reserve[p], xoffs, xoff_cycles[p]);
    if (high > combined_reserve[p]) tb_error($sformatf("%s: port %0d headroom above R", phase, p));
    if (xoffs == 0) tb_error($sformatf("%s: port %0d never saw XOFF, the incast did not congest", phase, p));
  end
endtask

// Everything upstream sent and Bequia-TM empty, with its ports fast
task automatic combined_drain();
  longint start = cycle;
  longint quiet;
  longint seen;
  for (int p = 0; p < 2; p++) mac_mbps[p] = 100000;
  while ((link_frames() != 0 || upstream_frames() != 0) && cycle - start < 1_000_000) @(posedge clk);
  wait_drain();
  quiet = cycle;
  seen  = tm_frames_out;
  while (cycle - quiet < 3000) begin
    @(posedge clk);
    if (tm_frames_out != seen) begin
      seen  = tm_frames_out;
      quiet = cycle;
    end
  end
endtask

task automatic test_combined();
  longint span = 30_000;
  int     link_base;
  longint out_base;

  void'($value$plusargs("COMBINED_CYCLES=%d", span));
  void'($value$plusargs("XOFF_DELAY=%d", xoff_delay));
  mac_mbps[0] = 10000;
  mac_mbps[1] = 25000;
  combined_tm_config();
  combined_cls_config();
  $display("[%0d] combined: response %0d cycles, %0d in the merge and the classifier's %0d, R %0d cells at %0d Gb/s",
           cycle, xoff_delay, MERGE_ALLOW, CLS_WORST_DELAY, combined_reserve[0], combined_link[0] / 1000);

  measure_start();
  for (int p = 0; p < PORTS; p++) link_mbps[p] = combined_link[p];
  combined_feeding = 1;
  fork
    combined_feed();
  join_none

  // Both core resets together in mid-traffic, then both set up again with
  // the links held
  repeat (span / 2) @(posedge clk);
  combined_check("before the joint reset", 0, 0, 1'b0);
  ingress_hold = 1;
  core_reset(40);
  for (int p = 0; p < PORTS; p++) xoff_cycles[p] = 0;
  wait_core_ready();
  tm_wait_ready();
  combined_tm_config();
  combined_cls_config();
  link_base = frames_out;
  out_base  = tm_frames_out;
  measure_start();
  merge_wait_max = 0;
  for (int p = 0; p < PORTS; p++) begin
    for (int k = 0; k < upstream[p].size(); k++) upstream[p][k].handed_cycle = cycle;
  end
  ingress_hold = 0;

  repeat (span) @(posedge clk);
  combined_feeding = 0;
  combined_drain();
  combined_check("after the joint reset", link_base, out_base);
  $display("[%0d] combined: with Bequia-TM ready, a frame waited at most %0d cycles in the merge", cycle,
           merge_wait_max);
  if (merge_wait_max > MERGE_ALLOW) tb_error("a frame waited in the merge longer than the response allows");
  check_counters();
endtask
