// ============================================================================
// bqt_cls_tb_branch.svh
// Model branches for frames that may or may not see a write
// ============================================================================

// A raced write is made with egress held from a snapshot of the model taken
// a window ahead of it. When it completes, every frame accepted since the
// snapshot and up to its completion may have seen the old or the new value,
// and because frames use a table in arrival order, the outcomes are "the
// first j saw the old value" for each j. Each outcome becomes a branch of
// the model. Branches with the same results merge, and each frame that
// leaves keeps only the branches that predicted it. Merging by results is
// exact for the lookup tables. For policer and profile writes it assumes
// that different buckets show in the colors, which the writes of the tests
// are chosen to make true.

int raced_writes;
int raced_frames;
int branch_peak;

function automatic bit branch_known(input bqt_cls_branch list[$], input string results);
  foreach (list[i]) if (list[i].results == results) return 1;
  return 0;
endfunction

function automatic void branch_collapse();
  bqt_cls_model_restore(branches[0].handle);
  foreach (branches[0].owed[i]) expected.push_back(branches[0].owed[i]);
  branches.delete();
endfunction

// A frame accepted while branches are open goes to each of them
task automatic branch_feed(input bqt_cls_frame f);
  bqt_cls_branch kept[$];
  foreach (branches[i]) begin
    bqt_cls_branch b = branches[i];
    bqt_cls_model_restore(b.handle);
    model_eval(f);
    b.results = {b.results, f.result_text()};
    if (f.reason == CLS_KEPT) b.owed.push_back(f.result_copy());
    if (branch_known(kept, b.results)) continue;
    b.handle = bqt_cls_model_save();
    kept.push_back(b);
  end
  branches = kept;
  if (branches.size() == 1) branch_collapse();
endtask

// Rebuilds the model from the snapshot once for every allowed outcome
task automatic branch_fork(input int snapshot, input int addr, input int data, input longint done);
  bqt_cls_frame  log[$] = frame_log;
  bqt_cls_frame  older[$];
  bqt_cls_branch built[$];
  int            ambiguous = 0;
  int            first_seq = log.size() != 0 ? log[0].seq : frame_seq;

  frame_logging = 0;
  frame_log.delete();
  foreach (log[i]) if (log[i].last_cycle <= done) ambiguous++;
  foreach (expected[i]) if (expected[i].seq < first_seq) older.push_back(expected[i]);
  expected = older;

  for (int j = 0; j <= ambiguous; j++) begin
    bqt_cls_branch b = new();
    bqt_cls_model_restore(snapshot);
    foreach (log[i]) begin
      bqt_cls_frame f = log[i].result_copy();
      if (i == j) bqt_cls_model_write(addr, data);
      model_eval(f);
      b.results = {b.results, f.result_text()};
      if (f.reason == CLS_KEPT) b.owed.push_back(f);
    end
    if (j == log.size()) bqt_cls_model_write(addr, data);
    if (branch_known(built, b.results)) continue;
    b.handle = bqt_cls_model_save();
    built.push_back(b);
  end
  branches = built;
  raced_frames += ambiguous;
  if (branches.size() > branch_peak) branch_peak = branches.size();
  if (branches.size() == 1) branch_collapse();
endtask

// The branches that predicted the frame now leaving live on
function automatic bqt_cls_frame branch_sop(input bit [TUSER_IN_W-1:0] tuser);
  bqt_pkg::bqt_tuser_in_t seen = tuser;
  bqt_cls_branch          matched[$];
  bqt_cls_frame           out;
  foreach (branches[i]) begin
    bqt_cls_frame f;
    if (branches[i].owed.size() == 0) continue;
    f = branches[i].owed[0];
    if (f.timestamp == seen.timestamp && f.qid == int'(seen.qid) && f.prio == int'(seen.prio) &&
        f.color == int'(seen.color)) begin
      matched.push_back(branches[i]);
    end
  end
  // With no match the first branch that owes a frame is kept, and the
  // checks of the frame report the difference
  if (matched.size() == 0) begin
    foreach (branches[i]) begin
      if (branches[i].owed.size() != 0) begin
        matched.push_back(branches[i]);
        break;
      end
    end
  end
  if (matched.size() == 0) return null;
  branches = matched;
  for (int i = branches.size() - 1; i >= 0; i--) out = branches[i].owed.pop_front();
  if (branches.size() == 1) branch_collapse();
  return out;
endfunction

// With the design at rest, the branches that still owe frames are wrong
task automatic branch_settle();
  bqt_cls_branch done[$];
  if (branches.size() == 0) return;
  foreach (branches[i]) if (branches[i].owed.size() == 0) done.push_back(branches[i]);
  if (done.size() == 0) begin
    tb_error($sformatf("every outcome of a raced write still owes frames, at least %0d",
                       branches[0].owed.size()));
    done.push_back(branches[0]);
  end
  branches = done;
  branches = '{branches[0]};
  branch_collapse();
endtask

// A write that frames in flight may or may not see, with the window in
// cycles ahead of its start in which their last beats count as in flight
task automatic reg_write_raced(input int addr, input int data, input int window);
  int     snapshot;
  int     rdata;
  bit     error;
  bit     timed_out;
  longint done;
  while (branches.size() != 0) begin
    @(posedge clk);
    if (current == null && kept_outstanding() == 0 && upstream_frames() == 0) branch_settle();
  end
  tready_hold = 1;
  snapshot        = bqt_cls_model_save();
  frame_logging = 1;
  frame_log.delete();
  repeat (window) @(posedge clk);
  apb_access(1'b1, addr, data, rdata, error, timed_out);
  done = cycle;
  if (error || timed_out) begin
    tb_error($sformatf("raced write %05h = %08h: pslverr %0b", addr, data, error));
    frame_logging = 0;
    tready_hold   = 0;
    return;
  end
  branch_fork(snapshot, addr, data, done);
  tready_hold = 0;
  raced_writes++;
endtask
