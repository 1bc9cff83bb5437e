// ============================================================================
// bqt_cls_tb_core.svh
// Classifier stream driver, scoreboard, measurements and watchdog
// ============================================================================

// ============================================================================
// Time
// ============================================================================

longint cycle;

always @(posedge clk) cycle <= cycle + 1;

function automatic bit [79:0] ptp_now(int salt);
  longint unsigned picoseconds = longint'(cycle) * CORE_PERIOD + 64'd123_456_789;
  longint unsigned nanoseconds = picoseconds / 1000;
  longint unsigned seconds     = 64'd1_700_000_000 + nanoseconds / 1_000_000_000 + 64'(salt) * 64'd1024;
  return {seconds[47:0], 32'(nanoseconds % 1_000_000_000)};
endfunction

// ============================================================================
// Test state and reporting
// ============================================================================

string                test_name;
bit                   measure_on;
bqt_cls_core_state_e  core_state = CORE_RESET;
int                   error_count;
bqt_cls_frame_library frame_library;
int                   next_id = 1;
longint               max_cycles = 4_000_000;
int                   reason_count[8];
int                   kept_by_service[int];
int                   kept_by_color[4];
int                   express_kept;
int                   frame_seq;
bit                   frame_logging;
bqt_cls_frame         frame_log[$];
bqt_cls_branch        branches[$];
bit                   egress_logging;
bqt_cls_frame         egress_log[$];
int                   frames_in;
int                   beats_in;
longint               wire_bytes_in;
int                   frames_out;

task automatic tb_error(input string message);
  error_count++;
  $error("[%0d] %s", cycle, message);
endtask

// A failed test still ends with $finish, so that a coverage build writes
// its data. Its $error lines give the simulator's failing exit status.
task automatic finish_test();
  $display("[%0d] frames kept green %0d, yellow %0d, red %0d", cycle, kept_by_color[0],
           kept_by_color[1], kept_by_color[2]);
  $display("[%0d] frames accepted %0d, sent %0d, by reason kept %0d error %0d long %0d keep %0d runt %0d miss %0d service %0d red %0d",
           cycle, frames_in, frames_out, reason_count[0], reason_count[1], reason_count[2],
           reason_count[3], reason_count[4], reason_count[5], reason_count[6], reason_count[7]);
  report_measures();
  if (error_count == 0) $display("TEST %s PASSED", test_name);
  else $error("TEST %s FAILED with %0d errors", test_name, error_count);
  $finish;
endtask

// Measurements, kept by the sections below
longint holdback_cycles;
bit     holdback_trace;
int     pacing_waits;
int     held_beats;
int     held_worst;
longint offer_wait_max;
longint measured_cycles;
longint last_tready_low = -1;
int     latency_max;
int     latency_frames;
int     latency_any_max;
int     offer_delay_max;
int     offer_delay_beats;
int     offer_delay_frames;
int     latency_qualified[int];

// ============================================================================
// Ingress driver
// ============================================================================

bqt_cls_frame upstream[WIRE_PORTS][$];
bqt_cls_frame current;
bqt_cls_frame expected[$];
int           current_beat;
int           gap_left;
int           last_port;
int           idle_percent;
bit           ingress_hold;
bit           port_hold[WIRE_PORTS];
bit   [7:0]   upstream_pause[WIRE_PORTS];
bit           tuser_noise = 1'b1;
bit           egress_trace;
longint       merge_wait_max;
int           ingress_mbps;
longint       ingress_budget;
longint       last_accept_cycle = -1000;
bit           last_kept;
int           drops_since_kept;
bit           drops_unknown;
int           drops_ahead[int];

// A port sends its frames in order, except that a frame whose PFC priority
// is paused lets the frames of other priorities behind it go first
function automatic bqt_cls_frame pick_upstream();
  if (ingress_mbps != 0 && ingress_budget < 0) return null;
  for (int i = 1; i <= WIRE_PORTS; i++) begin
    int port = (last_port + i) % WIRE_PORTS;
    bqt_cls_frame f;
    if (upstream[port].size() == 0 || port_hold[port]) continue;
    for (int k = 0; k < upstream[port].size(); k++) begin
      int prio = upstream[port][k].pfc_prio;
      if (prio >= 0 && upstream_pause[port][prio]) continue;
      f = upstream[port][k];
      upstream[port].delete(k);
      break;
    end
    if (f == null) continue;
    last_port = port;
    if (ingress_mbps != 0) begin
      ingress_budget -= longint'(f.length() + WIRE_GAP) * longint'(BYTE_UNITS);
    end
    return f;
  end
  return null;
endfunction

// The model's decision on a frame at the cycle of its last beat
task automatic model_eval(input bqt_cls_frame f);
  int unsigned qid;
  int unsigned prio;
  int unsigned color;
  foreach (f.data[i]) bqt_cls_model_byte(f.data[i]);
  f.reason = bqt_cls_model_frame(f.port, 32'(f.last_cycle), int'(f.keep_fault != KEEP_NONE),
                                 int'(f.mac_error), qid, prio, color);
  f.qid    = int'(qid);
  f.prio   = int'(prio);
  f.color  = int'(color);
  if (f.reason < 0 || f.reason > 7) begin
    tb_error($sformatf("model gave reason %0d for frame %0d", f.reason, f.id));
    f.reason = 0;
  end
endtask

// Every accepted frame goes to the model, and a kept frame waits for the
// egress monitor
task automatic model_accept(input bqt_cls_frame f);
  bit branched = branches.size() != 0;
  f.last_cycle = cycle;
  f.seq        = frame_seq++;
  if (frame_logging) frame_log.push_back(f);
  if (branched) branch_feed(f);
  else model_eval(f);
  reason_count[f.reason]++;
  frames_in++;
  count_drops_ahead(f, branched);
  if (measure_on) wire_bytes_in += f.length() + WIRE_GAP;
  latency_qualify(f);
  if (f.reason == CLS_KEPT) begin
    if (!branched) expected.push_back(f);
    if (!kept_by_service.exists(f.qid / CLASSES)) kept_by_service[f.qid / CLASSES] = 0;
    kept_by_service[f.qid / CLASSES]++;
    kept_by_color[f.color & 3]++;
    if (f.qid >= QID_EXPRESS) express_kept++;
  end
  last_kept         = f.reason == CLS_KEPT;
  last_accept_cycle = cycle;
endtask

// Dropped frames between a kept frame and the kept frame before it. Frames
// seen through model branches leave the count unknown.
function automatic void count_drops_ahead(input bqt_cls_frame f, input bit branched);
  if (branched) begin
    drops_unknown = 1;
  end else if (f.reason != CLS_KEPT) begin
    drops_since_kept++;
  end else begin
    if (!drops_unknown) drops_ahead[f.id] = drops_since_kept;
    drops_since_kept = 0;
    drops_unknown    = 0;
  end
endfunction

always @(posedge clk) begin
  if (ingress_mbps != 0) begin
    ingress_budget += longint'(ingress_mbps);
    if (ingress_budget > longint'(ingress_mbps) && current == null) begin
      ingress_budget = longint'(ingress_mbps);
    end
  end

  if (!rst_n) begin
    s_axis_tvalid <= 1'b0;
  end else begin
    if (s_axis_tvalid && s_axis_tready) begin
      beats_in++;
      if (current_beat == 0 && measure_on && cycle - current.offer_cycle > offer_wait_max) begin
        offer_wait_max = cycle - current.offer_cycle;
      end
      if (s_axis_tlast) begin
        model_accept(current);
        current = null;
      end else begin
        current_beat++;
      end
    end
    if (!s_axis_tvalid || s_axis_tready) begin
      if (current == null && !ingress_hold) begin
        current      = pick_upstream();
        current_beat = 0;
        gap_left     = current != null ? current.gap_before : 0;
        if (current != null && current.start_cycle - cycle - 1 > gap_left) begin
          gap_left = int'(current.start_cycle - cycle - 1);
        end
      end
      if (current != null && gap_left > 0) begin
        gap_left--;
        s_axis_tvalid <= 1'b0;
      end else if (current != null && (idle_percent == 0 || $urandom_range(99) >= idle_percent)) begin
        bqt_cls_tuser_t tuser;
        bit             last;
        last = current_beat == current.beats() - 1;
        if (current_beat == 0 && current.offer_cycle < 0) begin
          current.timestamp   = ptp_now(current.id);
          current.offer_cycle = cycle + 1;
          if (current.handed_cycle >= 0 && last_tready_low < current.handed_cycle &&
              current.offer_cycle - current.handed_cycle > merge_wait_max) begin
            merge_wait_max = current.offer_cycle - current.handed_cycle;
          end
        end
        tuser.error     = last ? current.mac_error : tuser_noise && $urandom_range(1);
        tuser.timestamp = current.timestamp;
        tuser.port      = PORT_W'(current.port);
        if (current_beat != 0 && tuser_noise) begin
          tuser.timestamp = {$urandom, $urandom, $urandom};
          tuser.port      = PORT_W'($urandom);
        end
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= current.beat_data(current_beat);
        s_axis_tkeep  <= current.beat_keep(current_beat);
        s_axis_tlast  <= last;
        s_axis_tuser  <= tuser;
      end else begin
        s_axis_tvalid <= 1'b0;
      end
    end
  end
end

// ============================================================================
// Egress backpressure settings
// ============================================================================

int tready_low_percent;
int tready_run;
bit tready_hold;
int tready_on;
int tready_off;

// ============================================================================
// Egress monitor and scoreboard
// ============================================================================

bqt_cls_frame          out_frame;
int                    out_beat;
bit                    sop_seen;
longint                sop_cycle;
bit [TUSER_IN_W-1:0]   out_tuser;
longint                last_egress_cycle = -1;
int                    express_last_tag[PORTS];

function automatic bit [63:0] contiguous_keep(int bytes);
  return bytes >= 64 ? '1 : (64'h1 << bytes) - 1;
endfunction

task automatic check_sop(input bqt_cls_frame f, input bit [TUSER_IN_W-1:0] tuser);
  bqt_pkg::bqt_tuser_in_t seen;
  seen = tuser;
  if (seen.qid >= QID_EXPRESS && (seen.qid >= QID_EXPRESS + 16 || seen.color != 0)) begin
    tb_error($sformatf("express frame %0d with qid %0d and color %0d", f.id, seen.qid, seen.color));
  end
  if (seen.timestamp !== f.timestamp || seen.port !== PORT_W'(f.port) ||
      seen.qid !== QID_W'(f.qid) || seen.prio !== PRIO_W'(f.prio) ||
      seen.color !== COLOR_W'(f.color)) begin
    tb_error($sformatf({"frame %0d (%s, %0d bytes, port %0d): tuser qid %0d prio %0d color %0d port %0d ts %h, ",
                        "expected qid %0d prio %0d color %0d port %0d ts %h"},
                       f.id, f.name, f.length(), f.port, seen.qid, seen.prio, seen.color, seen.port,
                       seen.timestamp, f.qid, f.prio, f.color, f.port, f.timestamp));
  end
endtask

task automatic check_beat(input bqt_cls_frame f, input int beat);
  bit   [63:0]     keep = contiguous_keep(f.length() - 64 * beat);
  logic [DATA_W-1:0] want = f.beat_data(beat);
  bit              last = beat == (f.length() + 63) / 64 - 1;
  for (int i = 0; i < 64; i++) begin
    if (keep[i] && m_axis_tdata[8*i+:8] !== want[8*i+:8]) begin
      tb_error($sformatf("frame %0d (%s) beat %0d byte %0d: %h, expected %h", f.id, f.name, beat, i,
                         m_axis_tdata[8*i+:8], want[8*i+:8]));
      break;
    end
  end
  if (m_axis_tkeep !== keep) begin
    tb_error($sformatf("frame %0d beat %0d: tkeep %h, expected %h", f.id, beat, m_axis_tkeep, keep));
  end
  if (m_axis_tlast !== last) begin
    tb_error($sformatf("frame %0d beat %0d of %0d: tlast %b", f.id, beat, (f.length() + 63) / 64,
                       m_axis_tlast));
  end
  if (m_axis_tuser !== out_tuser) begin
    tb_error($sformatf("frame %0d beat %0d: tuser changed within the frame", f.id, beat));
  end
endtask

// Egress gaps. When the next kept frame's last beat was accepted more than
// DECISION_PRESENT cycles before the last beat of the frame before it left,
// its decision is taken as present. With m_axis_tready high its first beat
// must then follow with no idle cycle, plus at most one for each dropped
// frame between the two.
localparam int DECISION_PRESENT = 32;

bit     gap_check;
int     gap_checks;
int     gap_worst;
longint gap_end = -1;
longint gap_due;
int     gap_id;

function automatic void gap_arm();
  bqt_cls_frame next;
  gap_end = -1;
  if (!gap_check || expected.size() == 0 || branches.size() != 0) return;
  next = expected[0];
  if (!drops_ahead.exists(next.id) || cycle - next.last_cycle <= DECISION_PRESENT) return;
  gap_end = cycle;
  gap_due = cycle + 1 + drops_ahead[next.id];
  gap_id  = next.id;
endfunction

task automatic gap_watch();
  if (m_axis_tready !== 1'b1) begin
    gap_end = -1;
  end else if (m_axis_tvalid === 1'b1) begin
    gap_checks++;
    if (int'(cycle - gap_end - 1) > gap_worst) gap_worst = int'(cycle - gap_end - 1);
    gap_end = -1;
  end else if (cycle >= gap_due) begin
    tb_error($sformatf("frame %0d not presented by cycle %0d, %0d cycles after the last beat before it with its decision present",
                       gap_id, gap_due, gap_due - gap_end));
    gap_end = -1;
  end
endtask

always @(posedge clk) begin
  if (!rst_n) begin
    out_frame = null;
    out_beat  = 0;
    sop_seen  = 0;
    gap_end   = -1;
  end else begin
    if (gap_end >= 0) gap_watch();
    if (m_axis_tvalid === 1'b1 && out_beat == 0 && !sop_seen) begin
      sop_seen  = 1;
      sop_cycle = cycle;
    end
    if (m_axis_tvalid === 1'b1 && m_axis_tready) begin
      if (out_beat == 0) begin
        out_tuser = m_axis_tuser;
        if (expected.size() == 0 && branches.size() != 0) begin
          out_frame = branch_sop(m_axis_tuser);
          check_sop(out_frame, m_axis_tuser);
          egress_sop(out_frame);
        end else if (expected.size() == 0) begin
          tb_error($sformatf("frame out with tuser %h when no frame is expected", m_axis_tuser));
          out_frame = null;
        end else begin
          out_frame = expected.pop_front();
          drops_ahead.delete(out_frame.id);
          if (egress_trace) begin
            $display("[%0d] SOP of frame %0d from port %0d, %0d bytes, qid %0d prio %0d color %0d", cycle,
                     out_frame.id, out_frame.port, out_frame.length(), out_frame.qid, out_frame.prio,
                     out_frame.color);
          end
          check_sop(out_frame, m_axis_tuser);
          egress_sop(out_frame);
        end
      end
      if (out_frame != null) check_beat(out_frame, out_beat);
      out_beat++;
      if (m_axis_tlast === 1'b1) begin
        frames_out++;
        out_beat          = 0;
        sop_seen          = 0;
        out_frame         = null;
        last_egress_cycle = cycle;
        gap_arm();
      end
    end
  end
end

// Frames still owed by the design
function automatic int kept_outstanding();
  int fewest = 0;
  foreach (branches[i]) if (i == 0 || branches[i].owed.size() < fewest) fewest = branches[i].owed.size();
  return expected.size() + int'(out_frame != null) + fewest;
endfunction

// ============================================================================
// Measurements
// ============================================================================

task automatic measure_start();
  measure_on         = 1;
  wire_bytes_in      = 0;
  holdback_cycles    = 0;
  pacing_waits       = 0;
  held_beats         = 0;
  held_worst         = 0;
  offer_wait_max     = 0;
  measured_cycles    = 0;
  latency_max        = 0;
  latency_frames     = 0;
  latency_any_max    = 0;
  offer_delay_max    = 0;
  offer_delay_beats  = 0;
  offer_delay_frames = 0;
endtask

// Hold-back of each beat on s_axis
int     beat_wait;
bit     beat_blocked;
longint beat_wait_start;
bit     beat_in_frame;
longint last_tlast_cycle = -10;

// A beat that waited with m_axis_tready high is a pacing wait when it is a
// frame of one beat offered right after a last beat and waited one cycle.
// Any other such wait counts as held back. A beat that also waited with
// m_axis_tready low is left out, because it may wait for buffer space.
task automatic holdback_classify();
  bit pacing = beat_wait == 1 && s_axis_tlast && !beat_in_frame && beat_wait_start == last_tlast_cycle + 1;
  if (pacing) begin
    pacing_waits++;
    return;
  end
  held_beats++;
  if (beat_wait > held_worst) held_worst = beat_wait;
  if (holdback_trace) begin
    $display("[%0d] beat held back %0d cycles from %0d: %s of frame %0d (%0d bytes), tlast %b, last beat accepted at %0d",
             cycle, beat_wait, beat_wait_start, beat_in_frame ? "later beat" : "first beat",
             current != null ? current.id : -1, current != null ? current.length() : 0, s_axis_tlast,
             last_tlast_cycle);
  end
endtask

always @(posedge clk) begin
  if (!m_axis_tready) last_tready_low <= cycle;
  if (!rst_n) begin
    beat_wait     = 0;
    beat_blocked  = 0;
    beat_in_frame = 0;
  end else begin
    if (measure_on && core_state == CORE_READY) begin
      measured_cycles++;
      if (s_axis_tvalid && !s_axis_tready) begin
        if (beat_wait == 0 && !beat_blocked) beat_wait_start = cycle;
        if (m_axis_tready) begin
          beat_wait++;
          holdback_cycles++;
        end else begin
          beat_blocked = 1;
        end
      end
    end
    if (s_axis_tvalid && s_axis_tready) begin
      if (measure_on && beat_wait != 0 && !beat_blocked) holdback_classify();
      beat_wait     = 0;
      beat_blocked  = 0;
      beat_in_frame = !s_axis_tlast;
      if (s_axis_tlast) last_tlast_cycle = cycle;
    end
  end
end

// A frame's latency counts against the bound when every frame ahead of it
// had left or been dropped in good time when its last beat arrived
function automatic void latency_qualify(bqt_cls_frame f);
  bit ahead_done = kept_outstanding() == 0 && (last_kept || cycle - last_accept_cycle >= 32);
  if (ahead_done) latency_qualified[f.id] = 1;
endfunction

// The log keeps what the design sent, for checks that stand apart from
// the model
task automatic egress_sop(input bqt_cls_frame f);
  int latency = int'(sop_cycle - f.last_cycle);
  if (egress_logging) begin
    bqt_pkg::bqt_tuser_in_t seen = m_axis_tuser;
    bqt_cls_frame           sent = f.result_copy();
    sent.qid   = int'(seen.qid);
    sent.color = int'(seen.color);
    egress_log.push_back(sent);
  end
  if (!measure_on) return;
  if (latency > latency_any_max) latency_any_max = latency;
  if (latency_qualified.exists(f.id)) begin
    latency_qualified.delete(f.id);
    if (last_tready_low < f.last_cycle) begin
      latency_frames++;
      if (latency > latency_max) latency_max = latency;
    end
  end
  if (last_tready_low < f.offer_cycle) begin
    int delay = int'(sop_cycle - f.offer_cycle);
    offer_delay_frames++;
    if (delay > offer_delay_max) begin
      offer_delay_max   = delay;
      offer_delay_beats = f.beats();
    end
  end
endtask

task automatic report_measures();
  if (measured_cycles == 0) return;
  $display("[%0d] measured %0d cycles: s_axis_tready held back %0d cycles with m_axis_tready high, a first beat waited at most %0d cycles",
           cycle, measured_cycles, holdback_cycles, offer_wait_max);
  $display("[%0d] one-cycle pacing waits %0d, other beats held back %0d (longest %0d cycles)", cycle,
           pacing_waits, held_beats, held_worst);
  $display("[%0d] last beat to SOP: worst %0d cycles over %0d frames with the path clear, worst %0d over all",
           cycle, latency_max, latency_frames, latency_any_max);
  $display("[%0d] first offer to SOP with egress ready: worst %0d cycles (frame of %0d beats) over %0d frames",
           cycle, offer_delay_max, offer_delay_beats, offer_delay_frames);
  if (gap_check) begin
    $display("[%0d] egress gap checked on %0d frames, longest %0d idle cycles", cycle, gap_checks, gap_worst);
  end
endtask

// ============================================================================
// Watchdog
// ============================================================================

longint last_progress;
int     watchdog_cycles = 50_000;

function automatic bit work_pending();
  if (current != null || kept_outstanding() != 0) return 1;
  for (int p = 0; p < WIRE_PORTS; p++) begin
    if (upstream[p].size() != 0) return 1;
  end
  return 0;
endfunction

// A completed APB access also counts, because at a slow pclk the
// configuration and counter reads of a test can outlast the watchdog
always @(posedge clk) begin
  if ((s_axis_tvalid && s_axis_tready) || (m_axis_tvalid === 1'b1 && m_axis_tready) ||
      $realtime - apb_done_time < CORE_PERIOD * 1ps) begin
    last_progress <= cycle;
  end
  if (rst_n && cycle - last_progress > longint'(watchdog_cycles) && work_pending() && !tready_hold) begin
    tb_error($sformatf("watchdog: no transfer for %0d cycles with %0d frames owed and %0d waiting",
                       watchdog_cycles, kept_outstanding(), upstream_frames()));
    finish_test();
  end
  if (cycle > max_cycles) begin
    tb_error($sformatf("test ran past %0d cycles", max_cycles));
    finish_test();
  end
end
