// ============================================================================
// bqt_cls_tb_traffic.svh
// Frame making, sending and draining
// ============================================================================

// ============================================================================
// Frames
// ============================================================================

function automatic bqt_cls_frame new_frame(input int index);
  bqt_cls_frame f = frame_library.make(index);
  f.id = next_id++;
  return f;
endfunction

// A random library frame whose name starts with the prefix
function automatic bqt_cls_frame frame_like(input string prefix);
  int found[$];
  frame_library.find(prefix, found);
  if (found.size() == 0) $fatal(1, "no frame named %s* in the frame library", prefix);
  return new_frame(found[$urandom_range(found.size() - 1)]);
endfunction

// The same, cut or grown to the length
function automatic bqt_cls_frame sized_frame(input string prefix, input int length);
  bqt_cls_frame f = frame_like(prefix);
  f.resize(length);
  return f;
endfunction

// Lengths of the rate tests: a fixed size, a spread mix, or maximum frames
// among 64-byte frames
localparam int LENGTH_MIX   = 0;
localparam int LENGTH_JUMBO = -1;

function automatic int pick_length(input int mode);
  if (mode > 0) return mode;
  if (mode == LENGTH_JUMBO) return $urandom_range(7) == 0 ? CFG.max_frame_bytes : 64;
  return mixed_length();
endfunction

function automatic int mixed_length();
  case ($urandom_range(9))
    0, 1, 2: return 64;
    3:       return 65 + $urandom_range(62);
    4, 5:    return 128 + $urandom_range(383);
    6:       return 512 + $urandom_range(1006);
    7:       return 1518;
    8:       return 1519 + $urandom_range(7696);
    default: return 9216;
  endcase
endfunction

// Tags of a frame as the key sees them, read here only to choose flow entries
function automatic void frame_vids(input bqt_cls_frame f, output int outer_vid, output int inner_vid);
  int n = f.length() < HDR_BYTES ? f.length() : HDR_BYTES;
  outer_vid = 0;
  inner_vid = 0;
  if (n < 16 || !is_tpid(f, 12)) return;
  outer_vid = {f.data[14][3:0], f.data[15]};
  if (n < 20 || !is_tpid(f, 16)) return;
  inner_vid = {f.data[18][3:0], f.data[19]};
endfunction

function automatic bit is_tpid(input bqt_cls_frame f, input int offset);
  int value = {f.data[offset], f.data[offset+1]};
  return value == 'h8100 || value == 'h88A8 || value == 'h9100;
endfunction

// ============================================================================
// Sending
// ============================================================================

task automatic send(input bqt_cls_frame f, input int port);
  f.port = port;
  upstream[port].push_back(f);
endtask

function automatic int upstream_frames();
  int total = int'(current != null);
  for (int p = 0; p < WIRE_PORTS; p++) total += upstream[p].size();
  return total;
endfunction

// Keeps a few frames waiting, so that a test's loop stays ahead of the driver
task automatic wait_upstream_below(input int frames);
  while (upstream_frames() >= frames) @(posedge clk);
endtask

task automatic wait_ingress_empty(input longint limit = 2_000_000);
  longint start = cycle;
  while (upstream_frames() != 0 && cycle - start < limit) @(posedge clk);
endtask

// Every frame sent and every kept frame out
task automatic wait_drain(input longint limit = 2_000_000);
  longint start = cycle;
  while ((upstream_frames() != 0 || kept_outstanding() != 0) && cycle - start < limit) begin
    repeat (16) @(posedge clk);
  end
  if (cycle - start >= limit) begin
    tb_error($sformatf("drain incomplete after %0d cycles: %0d frames waiting, %0d owed", limit,
                       upstream_frames(), kept_outstanding()));
  end
  repeat (100) @(posedge clk);
  branch_settle();
endtask

task automatic drain_and_check();
  wait_drain();
  check_counters();
endtask

// Random frames of a library prefix from a range of ports at an offered rate
// (0 for back to back) for a number of cycles, lengths as pick_length
task automatic offer_random(input string prefix, input int first_port, input int ports, input int mbps,
                            input longint cycles, input int length = LENGTH_MIX);
  longint stop = cycle + cycles;
  ingress_mbps   = mbps;
  ingress_budget = 0;
  while (cycle < stop) begin
    send(sized_frame(prefix, pick_length(length)),
         first_port + $urandom_range(ports - 1));
    wait_upstream_below(4);
  end
  wait_ingress_empty();
  ingress_mbps = 0;
endtask

// ============================================================================
// Capacity
// ============================================================================

// Accepted frames or beats while egress is stopped, once nothing moves
task automatic stalled_intake(output int frames, output int beats);
  int frames_before = frames_in;
  int beats_before  = beats_in;
  int sent_before   = frames_out;
  longint quiet     = cycle;
  int last_beats    = beats_in;
  while (cycle - quiet < 300) begin
    @(posedge clk);
    if (beats_in != last_beats) begin
      last_beats = beats_in;
      quiet      = cycle;
    end
  end
  frames = frames_in - frames_before;
  beats  = beats_in - beats_before;
  if (frames_out != sent_before) tb_error("frames left while egress was stopped");
endtask

// Egress reads up to three beats ahead of m_axis and frees what it reads,
// and it frees a dropped frame whole as it passes it
localparam int READ_AHEAD = 3;

// With egress stopped and frames of one beat on one port, the records of
// the frames up to the one of the third kept beat are free, and those of
// dropped frames right behind it may be. Frames are taken in the order sent.
function automatic void one_beat_bounds(input bqt_cls_frame sent[$], input int taken, output int least,
                                        output int most);
  int kept = 0;
  least = sent.size();
  most  = sent.size();
  for (int n = 0; n < taken; n++) begin
    if (sent[n].reason != CLS_KEPT) continue;
    kept++;
    if (kept == READ_AHEAD) least = CFG.records + n + 1;
    if (kept == READ_AHEAD + 1) most = CFG.records + n;
  end
  if (least > sent.size()) least = sent.size();
endfunction

// With egress stopped, the buffer, the three beats read ahead of the first
// kept frame and the dropped frames ahead of it
function automatic int stalled_beats(input bqt_cls_frame sent[$]);
  int total = 0;
  int ahead = 0;
  bit found = 0;
  foreach (sent[n]) begin
    total += sent[n].beats();
    if (found) continue;
    if (sent[n].reason == CLS_KEPT) found = 1;
    else ahead += sent[n].beats();
  end
  if (!found || CFG.buffer_beats + READ_AHEAD + ahead > total) return total;
  return CFG.buffer_beats + READ_AHEAD + ahead;
endfunction

// With egress stopped the design must take its records of one-beat frames
// and its buffer of beats, each with what egress has read ahead. A leaked
// record or beat shows here.
task automatic check_capacity(input int port);
  bqt_cls_frame sent[$];
  int           frames;
  int           beats;
  int           least;
  int           most;
  wait_drain();
  tready_hold = 1;
  for (int n = 0; n < CFG.records + 16; n++) begin
    sent.push_back(sized_frame("ipv4_udp", 64));
    send(sent[n], port);
  end
  stalled_intake(frames, beats);
  one_beat_bounds(sent, frames, least, most);
  $display("[%0d] %0d one-beat frames taken with egress stopped, %0d to %0d expected", cycle, frames, least, most);
  if (frames < least || frames > most) begin
    tb_error($sformatf("%0d one-beat frames taken with egress stopped, expected %0d to %0d (records %0d)", frames,
                       least, most, CFG.records));
  end
  tready_hold = 0;
  wait_drain();

  sent.delete();
  tready_hold = 1;
  for (int n = 0; n < 3; n++) begin
    sent.push_back(sized_frame("ipv4_udp", CFG.max_frame_bytes));
    send(sent[n], port);
  end
  stalled_intake(frames, beats);
  least = stalled_beats(sent);
  $display("[%0d] %0d beats taken with egress stopped, %0d expected", cycle, beats, least);
  if (beats != least) begin
    tb_error($sformatf("%0d beats taken with egress stopped, expected %0d (buffer %0d)", beats, least,
                       CFG.buffer_beats));
  end
  tready_hold = 0;
  wait_drain();
endtask

// ============================================================================
// Directed steps
// ============================================================================

// Waits for the frames of a step and reports each kept frame still owed at
// the limit with the tuser it should have carried
task automatic step_wait(input string step, output bit stuck, input int limit = 4000);
  longint start = cycle;
  while ((upstream_frames() != 0 || kept_outstanding() != 0) && cycle - start < limit) @(posedge clk);
  repeat (50) @(posedge clk);
  stuck = upstream_frames() != 0 || kept_outstanding() != 0;
  foreach (expected[i]) begin
    tb_error($sformatf("%s: frame %0d (%0d bytes, port %0d) not sent within %0d cycles, expected qid %0d prio %0d color %0d",
                       step, expected[i].id, expected[i].length(), expected[i].port, limit, expected[i].qid,
                       expected[i].prio, expected[i].color));
  end
  if (upstream_frames() != 0) tb_error($sformatf("%s: %0d frames not taken on s_axis", step, upstream_frames()));
endtask

// A core reset clears a step that left frames behind, and the frames still
// waiting upstream are dropped with it
task automatic step_recover();
  ingress_hold = 1;
  core_reset();
  foreach (upstream[p]) upstream[p].delete();
  ingress_hold = 0;
  wait_core_ready();
endtask

// The model's outcome of a frame against the one worked out by the step
task automatic expect_outcome(input string step, input bqt_cls_frame f, input int reason, input int qid,
                               input int prio, input int color);
  bit kept = reason == CLS_KEPT;
  if (f.reason != reason || (kept && (f.qid != qid || f.prio != prio || f.color != color))) begin
    tb_error($sformatf("%s: model gave reason %0d qid %0d prio %0d color %0d, expected reason %0d qid %0d prio %0d color %0d",
                       step, f.reason, f.qid, f.prio, f.color, reason, qid, prio, color));
  end
endtask

// A register read against the model and against the step's own value
task automatic expect_register(input string step, input int addr, input int unsigned want);
  int data;
  reg_read(addr, data);
  if (data != want) tb_error($sformatf("%s: register %05h reads %08h, expected %08h", step, addr, data, want));
endtask
