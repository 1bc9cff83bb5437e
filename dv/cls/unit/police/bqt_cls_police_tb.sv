// ============================================================================
// bqt_cls_police_tb.sv
// Classifier policer unit testbench against the model
// ============================================================================

module bqt_cls_police_tb #(
    parameter bit          FULL   = 1'b0,
    parameter int unsigned FRAMES = 20000,
    parameter int unsigned RACES  = 300
);
  import bqt_pkg::TS_W;
  import bqt_pkg::COLOR_W;
  import bqt_pkg::PRIO_W;
  import bqt_pkg::PORT_W;
  import bqt_pkg::QID_W;
  import bqt_pkg::CSR_ADDR_W;
  import bqt_pkg::bqt_tuser_in_t;
  import bqt_pkg::bqt_csr_req_t;
  import bqt_pkg::bqt_csr_rsp_t;
  import bqt_cls_pkg::*;

  // ==========================================================================
  // Model
  // ==========================================================================

  import "DPI-C" function void bqt_cls_model_reset(input int unsigned full_size);
  import "DPI-C" function void bqt_cls_model_write(
    input int unsigned addr,
    input int unsigned data
  );
  import "DPI-C" function int bqt_cls_model_read(
    input  int unsigned addr,
    output int unsigned data
  );
  import "DPI-C" function int bqt_cls_model_police(
    input  int unsigned port,
    input  int unsigned time_stamp,
    input  int unsigned mac_error,
    input  int unsigned too_long,
    input  int unsigned keep_error,
    input  int unsigned runt,
    input  int unsigned miss_drop,
    input  int unsigned service_off,
    input  int unsigned service,
    input  int unsigned class_id,
    input  int unsigned initial_color,
    input  int unsigned color_aware,
    input  int unsigned red_drop,
    input  int unsigned express,
    input  int unsigned length,
    output int unsigned color
  );
  import "DPI-C" function void bqt_cls_model_levels(
    input int unsigned level,
    input int unsigned index,
    output longint unsigned committed,
    output longint unsigned peak
  );
  import "DPI-C" function int bqt_cls_model_save();
  import "DPI-C" function void bqt_cls_model_restore(input int unsigned handle);
  import "DPI-C" function void bqt_cls_model_levels_at(
    input int unsigned level,
    input int unsigned index,
    input int unsigned time_stamp,
    output longint unsigned committed,
    output longint unsigned peak
  );

  // ==========================================================================
  // Sizes and bounds
  // ==========================================================================

  localparam bqt_cls_cfg_t CFG = FULL ? BQT_CLS_CFG_FULL : BQT_CLS_CFG_SMALL;
  localparam int unsigned SERVICES = CFG.services;
  localparam int unsigned POLICERS = cfg_policers(CFG);
  localparam int unsigned PROFILES = CFG.profiles;
  localparam int unsigned RECORDS = CFG.records;
  localparam int unsigned LEN_MAX = (1 << LEN_W) - 1;

  // The lookup hands a frame over this many cycles after its last beat
  localparam int unsigned FRAME_LAG = HDR_LATENCY + PARSE_LATENCY + LOOKUP_LATENCY;

  // Decision at most 28 cycles after the last beat with no frame ahead, and
  // each frame waiting ahead adds at most 3 cycles
  localparam int unsigned DECIDE_BOUND = 28 - FRAME_LAG;
  localparam int unsigned WAIT_COST = 3;
  localparam int unsigned DECIDE_BUDGET = 14;

  // The register crossing waits 64 cycles for an answer
  localparam int unsigned CSR_BOUND = 64;
  localparam int unsigned INIT_BOUND = 2 * POLICERS + 256;
  localparam int unsigned SWEEP_PERIOD = 32;
  localparam int unsigned BUSY_PENDING = 8;
  localparam longint unsigned WATCHDOG = 64'd20_000_000;

  // Rates in bytes per cycle x 2^26, bursts in bytes
  localparam longint unsigned RATE_MIN = 1491;
  localparam longint unsigned RATE_MAX = 2330168889;
  localparam int unsigned BURST_MIN = 64;
  localparam int unsigned BURST_MAX = 1 << 20;

  // Police window
  localparam int unsigned WINDOW = 32'h2_0000;
  localparam int unsigned LEVEL_C_ADDR = WINDOW + CLS_LEVEL_C;
  localparam int unsigned LEVEL_P_ADDR = WINDOW + CLS_LEVEL_P;

  localparam int unsigned CLASS_LEVEL = 0;
  localparam int unsigned SERVICE_LEVEL = 1;

  function automatic int unsigned profile_addr(int unsigned profile, int unsigned word);
    return WINDOW + CLS_PROF_BASE + 16 * profile + 4 * word;
  endfunction

  function automatic int unsigned policer_addr(int unsigned level, int unsigned index);
    return WINDOW + (level == CLASS_LEVEL ? CLS_CPOL_BASE : CLS_SPOL_BASE) + 4 * index;
  endfunction

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic                            clk = 1'b0;
  logic                            rst_n;
  logic                            init_done;
  logic               [TIME_W-1:0] now;
  bqt_cls_class_t                  classified;
  bqt_cls_decision_t               decision;
  bqt_cls_port_stat_t              port_stat;
  bqt_cls_svc_stat_t               svc_stat;
  bqt_csr_req_t                    csr_req;
  bqt_csr_rsp_t                    csr_rsp;

  always #1389 clk = ~clk;

  bqt_cls_police #(
      .CFG        (CFG),
      .class_t    (bqt_cls_class_t),
      .decision_t (bqt_cls_decision_t),
      .port_stat_t(bqt_cls_port_stat_t),
      .svc_stat_t (bqt_cls_svc_stat_t),
      .csr_req_t  (bqt_csr_req_t),
      .csr_rsp_t  (bqt_csr_rsp_t)
  ) u_police (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .now       (now),
      .classified(classified),
      .decision  (decision),
      .port_stat (port_stat),
      .svc_stat  (svc_stat),
      .csr_req   (csr_req),
      .csr_rsp   (csr_rsp)
  );

  // Core cycle count from the release of the reset, as the buffer keeps it
  int unsigned     count = 0;
  longint unsigned cycle = 0;

  assign now = count[TIME_W-1:0];

  always @(posedge clk) begin
    count <= rst_n ? count + 1 : 0;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "bqt_cls_police_tb: watchdog at cycle %0d", cycle);
  end

  // ==========================================================================
  // Expected outputs, in arrival order
  // ==========================================================================

  typedef struct {
    logic                    keep;
    logic [BEATS_W-1:0]      beats;
    logic [LAST_BYTES_W-1:0] last_bytes;
    bqt_tuser_in_t           tuser;
    int unsigned             pushed;
    int unsigned             ahead;
    int unsigned             id;
    bit                      deferred;
  } decision_want_t;

  typedef struct {
    logic [PORT_W-1:0]   port;
    logic [REASON_W-1:0] reason;
    int unsigned         id;
  } port_want_t;

  typedef struct {
    logic [SERVICE_W-1:0] service;
    logic [COLOR_W-1:0]   color;
    logic [LEN_W-1:0]     length;
    int unsigned          id;
  } svc_want_t;

  // Outputs recorded while a race is open, judged once it has ended
  typedef struct {
    decision_want_t decided;
    int unsigned    cycle;
  } seen_t;

  bit             deferring = 1'b0;
  seen_t          seen_decisions     [$];
  port_want_t     seen_ports         [$];
  svc_want_t      seen_svcs          [$];

  decision_want_t decision_queue     [$];
  port_want_t     port_queue         [$];
  svc_want_t      svc_queue          [$];

  int unsigned    errors = 0;
  int unsigned    frames_sent = 0;
  int unsigned    frames_decided = 0;
  int unsigned    reason_count       [8] = '{default: 0};
  int unsigned    color_count        [4] = '{default: 0};
  int unsigned    svc_events = 0;
  int unsigned    longest_alone = 0;
  int unsigned    busy_windows = 0;
  int unsigned    level_reads = 0;
  int unsigned    level_exact = 0;
  int unsigned    csr_accesses = 0;
  int unsigned    csr_longest = 0;
  int unsigned    lost_in_reset = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $error("bqt_cls_police_tb cycle %0d: %s", cycle, text);
  endfunction

  function automatic void report(string name, int unsigned start_errors);
    if (errors == start_errors) $display("bqt_cls_police_tb: %s passed", name);
    else $display("bqt_cls_police_tb: %s failed with %0d errors", name, errors - start_errors);
  endfunction

  function automatic int unsigned in_flight();
    return frames_sent - frames_decided;
  endfunction

  // ==========================================================================
  // Output checks, sampling the cycle that ends at each edge
  // ==========================================================================

  // Decisions per cycle over the last sweep period, and the run of cycles
  // with enough frames waiting to fill every slot
  bit          decided_at            [SWEEP_PERIOD] = '{default: 0};
  int unsigned decided_in_window = 0;
  int unsigned busy_run = 0;
  bit          decided_before = 1'b0;

  function automatic void check_decision();
    decision_want_t want;
    int unsigned    latency;
    if (decision_queue.size() == 0) begin
      fail("decision with no frame in flight");
      return;
    end
    want = decision_queue.pop_front();
    frames_decided++;
    latency = count - want.pushed;
    if (latency > DECIDE_BOUND + WAIT_COST * want.ahead) begin
      fail($sformatf(
           "frame %0d: decided %0d cycles after it arrived behind %0d frames",
           want.id,
           latency,
           want.ahead
           ));
    end
    if (want.ahead == 0 && latency > longest_alone) longest_alone = latency;
    if (want.deferred) begin
      seen_t seen;
      seen.decided            = want;
      seen.decided.keep       = decision.keep;
      seen.decided.beats      = decision.beats;
      seen.decided.last_bytes = decision.last_bytes;
      seen.decided.tuser      = decision.tuser;
      seen.cycle              = count;
      seen_decisions.push_back(seen);
      return;
    end
    if (decision.keep !== want.keep) begin
      fail($sformatf("frame %0d: keep %b, expected %b", want.id, decision.keep, want.keep));
    end
    if (decision.beats !== want.beats || decision.last_bytes !== want.last_bytes) begin
      fail($sformatf(
           "frame %0d: beats %0d last_bytes %0d, expected %0d and %0d",
           want.id,
           decision.beats,
           decision.last_bytes,
           want.beats,
           want.last_bytes
           ));
    end
    if (want.keep && decision.tuser !== want.tuser) begin
      fail($sformatf(
           "frame %0d: tuser %p, expected %p", want.id, bqt_tuser_in_t'(decision.tuser), want.tuser
           ));
    end
  endfunction

  function automatic void check_port_stat();
    port_want_t want;
    if (deferring) begin
      want.port   = port_stat.port;
      want.reason = port_stat.reason;
      seen_ports.push_back(want);
      return;
    end
    if (port_queue.size() == 0) begin
      fail("port statistic with no frame decided");
      return;
    end
    want = port_queue.pop_front();
    if (port_stat.port !== want.port || port_stat.reason !== want.reason) begin
      fail($sformatf(
           "frame %0d: port statistic port %0d reason %0d, expected %0d and %0d",
           want.id,
           port_stat.port,
           port_stat.reason,
           want.port,
           want.reason
           ));
    end
  endfunction

  function automatic void check_svc_stat();
    svc_want_t want;
    svc_events++;
    if (deferring) begin
      want.service = svc_stat.service;
      want.color   = svc_stat.color;
      want.length  = svc_stat.length;
      seen_svcs.push_back(want);
      return;
    end
    if (svc_queue.size() == 0) begin
      fail("service statistic with no frame policed");
      return;
    end
    want = svc_queue.pop_front();
    if (svc_stat.service !== want.service || svc_stat.color !== want.color ||
        svc_stat.length !== want.length) begin
      fail($sformatf(
           "frame %0d: service statistic %0d color %0d length %0d, expected %0d, %0d and %0d",
           want.id,
           svc_stat.service,
           svc_stat.color,
           svc_stat.length,
           want.service,
           want.color,
           want.length
           ));
    end
  endfunction

  // One decision per slot, none in the sweep slot of every 16, and every
  // slot but that one used while enough frames wait
  function automatic void check_slots(bit decided);
    int unsigned slot = count % SWEEP_PERIOD;
    if (decided && decided_before) fail("decisions in two consecutive cycles");
    decided_before = decided;
    decided_in_window += decided;
    decided_in_window -= decided_at[slot];
    decided_at[slot] = decided;
    if (decided_in_window > SWEEP_PERIOD / 2 - 1) begin
      fail($sformatf(
           "%0d decisions in %0d cycles, leaving no sweep slot", decided_in_window, SWEEP_PERIOD));
    end
    busy_run = in_flight() >= BUSY_PENDING ? busy_run + 1 : 0;
    if (busy_run >= SWEEP_PERIOD) begin
      busy_windows++;
      if (decided_in_window < SWEEP_PERIOD / 2 - 1) begin
        fail($sformatf(
             "%0d decisions in %0d cycles with %0d frames waiting",
             decided_in_window,
             SWEEP_PERIOD,
             in_flight()
             ));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_in_reset += decision_queue.size();
      frames_decided += decision_queue.size();
      decision_queue.delete();
      port_queue.delete();
      svc_queue.delete();
      decided_at = '{default: 0};
      decided_in_window = 0;
      decided_before = 1'b0;
      busy_run = 0;
      if (decision.valid === 1'b1) fail("decision during reset");
    end else begin
      if (decision.valid !== 1'b0 && decision.valid !== 1'b1) fail("decision valid unknown");
      if (port_stat.valid !== 1'b0 && port_stat.valid !== 1'b1) fail("port statistic unknown");
      if (svc_stat.valid !== 1'b0 && svc_stat.valid !== 1'b1) fail("service statistic unknown");
      if (decision.valid === 1'b1) check_decision();
      if (port_stat.valid === 1'b1) check_port_stat();
      if (svc_stat.valid === 1'b1) check_svc_stat();
      if (init_done) check_slots(decision.valid === 1'b1);
      if (csr_rsp.done === 1'b1 && csr_req.valid !== 1'b1) fail("register answer with no access");
    end
  end

  // ==========================================================================
  // Frames
  // ==========================================================================

  typedef struct {
    int unsigned port;
    int unsigned length;
    int unsigned service;
    int unsigned class_id;
    int unsigned express_port;
    int unsigned prio;
    int unsigned color;
    bit          mac_error;
    bit          keep_error;
    bit          miss_drop;
    bit          service_off;
    bit          color_aware;
    bit          red_drop;
    bit          express;
  } frame_t;

  // Idle cycles carry junk, which the unit must ignore
  function automatic bqt_cls_class_t junk_class();
    logic [191:0] raw = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    return bqt_cls_class_t'(raw[$bits(bqt_cls_class_t)-1:0]);
  endfunction

  task automatic idle();
    bqt_cls_class_t junk = junk_class();
    junk.valid = 1'b0;
    classified <= junk;
  endtask

  function automatic bqt_cls_class_t build(frame_t spec, int unsigned time_stamp);
    bqt_cls_class_t item;
    int unsigned    written;
    item                  = junk_class();
    item.valid            = 1'b1;
    item.frame.port       = PORT_W'(spec.port);
    item.frame.timestamp  = TS_W'({$urandom, $urandom, $urandom});
    item.frame.length     = LEN_W'(spec.length > LEN_MAX ? LEN_MAX : spec.length);
    item.frame.time_stamp = TIME_W'(time_stamp);
    item.frame.mac_error  = spec.mac_error;
    item.frame.too_long   = spec.length > CFG.max_frame_bytes;
    item.frame.keep_error = spec.keep_error;
    item.frame.runt       = spec.length < 14;
    written               = item.frame.too_long ? CFG.max_frame_bytes : spec.length;
    if (written == 0) written = 1;
    item.frame.beats = BEATS_W'((written + 63) / 64);
    item.frame.last_bytes = LAST_BYTES_W'(written - 64 * ((written + 63) / 64 - 1));
    item.miss_drop = spec.miss_drop;
    item.service_off = spec.service_off;
    item.service = SERVICE_W'(spec.service);
    item.class_id = CLASS_W'(spec.class_id);
    item.qid              = QID_W'(spec.express ? CLASSES * SERVICES + spec.express_port
                                                : CLASSES * spec.service + spec.class_id);
    item.prio = PRIO_W'(spec.prio);
    item.color = COLOR_W'(spec.color);
    item.color_aware = spec.color_aware;
    item.red_drop = spec.red_drop;
    item.express = spec.express;
    return item;
  endfunction

  // The model counts time in 32 bits, the unit in TIME_W
  typedef struct {
    frame_t         spec;
    bqt_cls_class_t item;
    int unsigned    time_stamp;
  } sent_t;

  sent_t episode[$];

  // The model's outcome of one frame. Returns 1 when the frame reached its
  // service's policers and so makes a service statistic.
  function automatic bit model_step(sent_t sent, output decision_want_t decided,
                                    output port_want_t counted, output svc_want_t policed);
    int unsigned color;
    int          reason;
    reason = bqt_cls_model_police(
        sent.spec.port,
        sent.time_stamp,
        sent.item.frame.mac_error,
        sent.item.frame.too_long,
        sent.item.frame.keep_error,
        sent.item.frame.runt,
        sent.spec.miss_drop,
        sent.spec.service_off,
        sent.spec.service,
        sent.spec.class_id,
        sent.spec.color,
        sent.spec.color_aware,
        sent.spec.red_drop,
        sent.spec.express,
        sent.item.frame.length,
        color
    );
    decided = '{default: 0};
    decided.keep = reason == CLS_KEPT;
    decided.beats = sent.item.frame.beats;
    decided.last_bytes = sent.item.frame.last_bytes;
    decided.tuser.timestamp = sent.item.frame.timestamp;
    decided.tuser.color = COLOR_W'(color);
    decided.tuser.prio = sent.item.prio;
    decided.tuser.port = sent.item.frame.port;
    decided.tuser.qid = sent.item.qid;
    counted = '{default: 0};
    counted.port = sent.item.frame.port;
    counted.reason = REASON_W'(reason);
    policed = '{default: 0};
    policed.service = sent.item.service;
    policed.color = COLOR_W'(color);
    policed.length = sent.item.frame.length;
    return reason == CLS_KEPT || reason == CLS_DROP_RED;
  endfunction

  function automatic void tally(decision_want_t decided, port_want_t counted);
    reason_count[counted.reason]++;
    if (decided.keep || counted.reason == CLS_DROP_RED) color_count[decided.tuser.color]++;
  endfunction

  // Offer a frame in the next cycle, stamped as the top level stamps it,
  // then hold the line idle until gap cycles have passed. Frames wait while
  // every record is in flight. The testbench reads its own state at the
  // falling edge and drives at the rising edge, so that the order in which
  // a simulator resumes processes at an edge never matters. While a race is
  // open the frame is only recorded.
  task automatic send(frame_t spec, int unsigned gap);
    sent_t          sent;
    decision_want_t decided;
    port_want_t     counted;
    svc_want_t      policed;
    if (gap < 2) $fatal(1, "bqt_cls_police_tb: frames are at least one slot apart");
    do @(negedge clk); while (in_flight() >= RECORDS);
    sent.spec       = spec;
    sent.time_stamp = count + 1 - FRAME_LAG;
    sent.item       = build(spec, sent.time_stamp);
    if (deferring) begin
      decided          = '{default: 0};
      decided.deferred = 1'b1;
      episode.push_back(sent);
    end else begin
      bit reached = model_step(sent, decided, counted, policed);
      tally(decided, counted);
      counted.id = frames_sent;
      policed.id = frames_sent;
      port_queue.push_back(counted);
      if (reached) svc_queue.push_back(policed);
    end
    decided.pushed = count + 1;
    decided.ahead  = in_flight();
    decided.id     = frames_sent;
    decision_queue.push_back(decided);
    frames_sent++;

    @(posedge clk);
    classified <= sent.item;
    @(posedge clk);
    idle();
    repeat (gap - 2) @(posedge clk);
  endtask

  // Every frame decided and every statistic seen
  task automatic settle();
    int unsigned waited = 0;
    while (in_flight() != 0 && waited < 10 * RECORDS * SWEEP_PERIOD) begin
      @(negedge clk);
      waited++;
    end
    repeat (SWEEP_PERIOD) @(negedge clk);
    if (in_flight() != 0) fail($sformatf("%0d frames never decided", in_flight()));
    if (port_queue.size() != 0) fail($sformatf("%0d port statistics missing", port_queue.size()));
    if (svc_queue.size() != 0) fail($sformatf("%0d service statistics missing", svc_queue.size()));
    port_queue.delete();
    svc_queue.delete();
  endtask

  // ==========================================================================
  // Register access
  // ==========================================================================

  // Levels captured by the latest policer read, as a range: what the frames
  // left, and that filled up to the read
  int unsigned     csr_started = 0;
  int unsigned     csr_done = 0;
  longint unsigned level_low          [2];
  bit              profiled           [int unsigned];
  longint unsigned level_high         [2];
  bit              level_known = 1'b0;
  string           level_owner = "";

  task automatic csr(bit write, int unsigned addr, int unsigned wdata, output int unsigned rdata,
                     output bit error);
    int unsigned waited = 0;
    bit          answered;
    @(negedge clk);
    csr_started = count + 1;
    @(posedge clk);
    csr_req.valid <= 1'b1;
    csr_req.write <= write;
    csr_req.addr  <= CSR_ADDR_W'(addr);
    csr_req.wdata <= wdata;
    csr_req.strb  <= 4'hF;
    do begin
      @(negedge clk);
      waited++;
    end while (csr_rsp.done !== 1'b1 && waited < 10 * CSR_BOUND);
    rdata = csr_rsp.rdata;
    error = csr_rsp.error;
    answered = csr_rsp.done === 1'b1;
    csr_done = count;
    @(posedge clk);
    csr_req.valid <= 1'b0;
    csr_req.addr  <= CSR_ADDR_W'($urandom);
    csr_req.wdata <= $urandom;
    csr_accesses++;
    if (waited > csr_longest) csr_longest = waited;
    if (!answered) fail($sformatf("access to %05h never answered", addr));
    else if (waited > CSR_BOUND) fail($sformatf("access to %05h took %0d cycles", addr, waited));
  endtask

  function automatic bit read_only(int unsigned addr);
    return addr == LEVEL_C_ADDR || addr == LEVEL_P_ADDR;
  endfunction

  function automatic bit mapped(int unsigned addr);
    int unsigned ignored;
    return bqt_cls_model_read(addr, ignored) != 0;
  endfunction

  task automatic write_reg(int unsigned addr, int unsigned data);
    int unsigned rdata;
    bit          error;
    bit          want_error = !mapped(addr) || read_only(addr);
    csr(1'b1, addr, data, rdata, error);
    if (error != want_error) begin
      fail($sformatf("write %08h to %05h: error %0d, expected %0d", data, addr, error, want_error));
    end
    if (!error) bqt_cls_model_write(addr, data);
    if (!error && addr >= WINDOW + CLS_CPOL_BASE) begin
      int unsigned index = (addr - policer_addr(CLASS_LEVEL, 0)) / 4;
      if ((data & (PROFILES - 1)) != 0) profiled[index] = 1'b1;
      else if (profiled.exists(index)) profiled.delete(index);
    end
  endtask

  // A policer read captures its levels, and a level read returns them
  task automatic read_reg(int unsigned addr);
    int unsigned rdata;
    int unsigned want;
    bit          error;
    int          outcome = bqt_cls_model_read(addr, want);
    bit          is_policer = addr >= WINDOW + CLS_SPOL_BASE;
    bit          quiet = in_flight() == 0;
    csr(1'b0, addr, 0, rdata, error);
    quiet = quiet && in_flight() == 0;
    if (error != (outcome == 0)) begin
      fail($sformatf("read of %05h: error %0d, expected %0d", addr, error, outcome == 0));
    end else if (!error && (addr == LEVEL_C_ADDR || addr == LEVEL_P_ADDR)) begin
      int unsigned level = addr == LEVEL_C_ADDR ? 0 : 1;
      if (level_known) begin
        level_reads++;
        if (rdata < level_low[level] || rdata > level_high[level]) begin
          fail($sformatf(
               "%s level %s %0d, expected %0d to %0d",
               level_owner,
               level == 0 ? "C" : "P",
               rdata,
               level_low[level],
               level_high[level]
               ));
        end
        if (rdata == level_low[level]) level_exact++;
      end
    end else if (!error && rdata != want) begin
      fail($sformatf("read of %05h: %08h, expected %08h", addr, rdata, want));
    end
    if (!error && is_policer) begin
      int unsigned kind = addr >= WINDOW + CLS_CPOL_BASE ? CLASS_LEVEL : SERVICE_LEVEL;
      int unsigned index = (addr - policer_addr(kind, 0)) / 4;
      longint unsigned c, p;
      bqt_cls_model_levels(kind, index, c, p);
      level_low = '{c, p};
      bqt_cls_model_levels_at(kind, index, count - FRAME_LAG, c, p);
      level_high  = '{c, p};
      level_known = quiet;
      level_owner = $sformatf("%s policer %0d", kind == CLASS_LEVEL ? "class" : "service", index);
    end
  endtask

  task automatic write_profile(int unsigned profile, longint unsigned cir, longint unsigned pir,
                               int unsigned cbs, int unsigned pbs, int adjust);
    write_reg(profile_addr(profile, 0), cir[31:0]);
    write_reg(profile_addr(profile, 1), pir[31:0]);
    write_reg(profile_addr(profile, 2), cbs);
    write_reg(profile_addr(profile, 3), pbs | (adjust & 'hFF) << 24);
  endtask

  task automatic write_policer(int unsigned level, int unsigned index, int unsigned profile);
    write_reg(policer_addr(level, index), profile);
  endtask

  task automatic read_levels(int unsigned level, int unsigned index);
    read_reg(policer_addr(level, index));
    read_reg(LEVEL_C_ADDR);
    read_reg(LEVEL_P_ADDR);
  endtask

  // ==========================================================================
  // Random settings
  // ==========================================================================

  function automatic longint unsigned log_uniform(longint unsigned low, longint unsigned high);
    real position = real'($urandom) / 4294967296.0;
    real value = $exp($ln(real'(low)) + position * ($ln(real'(high)) - $ln(real'(low))));
    longint unsigned result = longint'(value);
    if (result < low) result = low;
    if (result > high) result = high;
    return result;
  endfunction

  function automatic longint unsigned random_rate();
    int unsigned choice;
    choice = $urandom_range(9);
    case (choice)
      0:       return RATE_MIN;
      1:       return RATE_MAX;
      default: return log_uniform(RATE_MIN, RATE_MAX);
    endcase
  endfunction

  function automatic int unsigned random_burst();
    int unsigned choice;
    choice = $urandom_range(9);
    case (choice)
      0:       return BURST_MIN;
      1:       return BURST_MAX;
      default: return int'(log_uniform(BURST_MIN, BURST_MAX));
    endcase
  endfunction

  function automatic int random_adjust();
    int unsigned choice;
    choice = $urandom_range(7);
    case (choice)
      0:       return -128;
      1:       return 127;
      2:       return 0;
      default: return $urandom_range(255) - 128;
    endcase
  endfunction

  // Peak at or above committed, as software should keep them, except
  // one profile in eight
  task automatic random_profile(int unsigned profile);
    longint unsigned cir = random_rate();
    longint unsigned pir = random_rate();
    int unsigned     cbs = random_burst();
    int unsigned     pbs = random_burst();
    if ($urandom_range(7) != 0) begin
      if (pir < cir) {cir, pir} = {pir, cir};
      if (pbs < cbs) {cbs, pbs} = {pbs, cbs};
    end
    write_profile(profile, cir, pir, cbs, pbs, random_adjust());
  endtask

  // Policers that frames meet often, so that consecutive frames share them
  int unsigned hot_services[$];

  function automatic frame_t random_frame();
    int unsigned choice;
    frame_t spec;
    spec.port = $urandom_range(15);
    if ($urandom_range(3) == 0 || hot_services.size() == 0)
      spec.service = $urandom_range(SERVICES - 1);
    else spec.service = hot_services[$urandom_range(hot_services.size()-1)];
    spec.class_id     = $urandom_range(2) == 0 ? $urandom_range(7) : spec.service % 3;
    spec.express_port = $urandom_range(15);
    spec.prio         = $urandom_range(7);
    spec.color        = $urandom_range(9) == 0 ? 3 : $urandom_range(2);
    spec.mac_error    = $urandom_range(39) == 0;
    spec.keep_error   = $urandom_range(39) == 0;
    spec.miss_drop    = $urandom_range(39) == 0;
    spec.service_off  = $urandom_range(39) == 0;
    spec.color_aware  = $urandom_range(1);
    spec.red_drop     = $urandom_range(2) == 0;
    spec.express      = $urandom_range(19) == 0;
    choice            = $urandom_range(19);
    case (choice)
      0:       spec.length = $urandom_range(13);
      1:       spec.length = $urandom_range(CFG.max_frame_bytes + 1, LEN_MAX);
      2, 3:    spec.length = $urandom_range(14, CFG.max_frame_bytes);
      4, 5, 6: spec.length = 64;
      default: spec.length = $urandom_range(14, 1518);
    endcase
    return spec;
  endfunction

  function automatic int unsigned random_profile_index();
    return $urandom_range(5) == 0 ? 0 : $urandom_range(PROFILES - 1);
  endfunction

  // A frame that reaches both policers
  function automatic frame_t policed_frame();
    frame_t spec = random_frame();
    spec.mac_error   = 1'b0;
    spec.keep_error  = 1'b0;
    spec.miss_drop   = 1'b0;
    spec.service_off = 1'b0;
    spec.express     = 1'b0;
    if (spec.length < 14 || spec.length > CFG.max_frame_bytes) spec.length = 64;
    return spec;
  endfunction

  // Every profile random but 0, and policers given a profile, 0 for about
  // one in six. A policer whose profile changes is written again, because
  // its next fill would otherwise depend on when the sweep last filled it.
  // At full size the class policers that keep profile 0 are left alone.
  task automatic random_setup();
    int unsigned rewrite[$];
    hot_services.delete();
    repeat (3) hot_services.push_back($urandom_range(SERVICES - 1));
    for (int unsigned profile = 1; profile < PROFILES; profile++) random_profile(profile);
    for (int unsigned service = 0; service < SERVICES; service++) begin
      write_policer(SERVICE_LEVEL, service, random_profile_index());
    end
    foreach (profiled[index]) rewrite.push_back(index);
    for (int unsigned index = 0; index < POLICERS; index++) begin
      if (!FULL || index / CLASSES inside {hot_services} || $urandom_range(63) == 0) begin
        rewrite.push_back(index);
      end
    end
    foreach (rewrite[i]) write_policer(CLASS_LEVEL, rewrite[i], random_profile_index());
  endtask

  function automatic int unsigned random_gap();
    int unsigned choice;
    choice = $urandom_range(9);
    case (choice)
      0, 1, 2, 3: return 2;
      4, 5:       return $urandom_range(3, 8);
      6, 7:       return $urandom_range(9, 64);
      8:          return $urandom_range(65, 600);
      default:    return $urandom_range(2, 40);
    endcase
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic start();
    int unsigned waited = 0;
    rst_n <= 1'b0;
    idle();
    csr_req <= '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    bqt_cls_model_reset(FULL);
    profiled.delete();
    level_known = 1'b1;
    level_low   = '{0, 0};
    level_high  = '{0, 0};
    @(negedge clk);
    while (init_done !== 1'b1 && waited < 4 * INIT_BOUND) begin
      @(negedge clk);
      waited++;
    end
    if (waited > INIT_BOUND) fail($sformatf("init_done after %0d cycles", waited));
    repeat (4) @(posedge clk);
  endtask

  // Reset values, decode, staging and masks
  task automatic test_registers();
    int unsigned holes[$] = '{
        WINDOW + 'h1000,
        WINDOW + 'h2008,
        WINDOW + 'h3FFC,
        WINDOW + CLS_PROF_BASE + 16 * PROFILES,
        policer_addr(SERVICE_LEVEL, SERVICES),
        WINDOW + 'h7FFC,
        WINDOW + 'h0002,
        WINDOW + CLS_SPOL_BASE + 1,
        WINDOW + CLS_CPOL_BASE + 3
    };
    int unsigned start_errors = errors;
    if (!FULL) holes.push_back(policer_addr(CLASS_LEVEL, POLICERS));
    for (int unsigned profile = 0; profile < PROFILES; profile++) begin
      for (int unsigned word = 0; word < 4; word++) read_reg(profile_addr(profile, word));
    end
    read_reg(LEVEL_C_ADDR);
    read_reg(LEVEL_P_ADDR);
    for (int unsigned service = 0; service < SERVICES; service++) begin
      read_levels(SERVICE_LEVEL, service);
    end
    for (int unsigned index = 0; index < POLICERS; index += FULL ? 61 : 1) begin
      read_levels(CLASS_LEVEL, index);
    end
    read_levels(CLASS_LEVEL, POLICERS - 1);
    foreach (holes[i]) begin
      read_reg(holes[i]);
      write_reg(holes[i], $urandom);
    end
    write_reg(LEVEL_C_ADDR, $urandom);
    write_reg(LEVEL_P_ADDR, $urandom);

    // Staged words stay unseen until the commit, and stay staged after it
    write_reg(profile_addr(1, 0), 32'h1234_5678);
    write_reg(profile_addr(1, 1), 32'h9ABC_DEF0);
    write_reg(profile_addr(1, 2), 32'hFFFF_FFFF);
    for (int unsigned word = 0; word < 4; word++) read_reg(profile_addr(1, word));
    write_reg(profile_addr(1, 3), 32'hFFFF_FFFF);
    write_reg(profile_addr(PROFILES - 1, 3), 32'h8000_0040);
    for (int unsigned word = 0; word < 4; word++) begin
      read_reg(profile_addr(1, word));
      read_reg(profile_addr(PROFILES - 1, word));
    end
    write_reg(policer_addr(CLASS_LEVEL, 5), 32'hFFFF_FFFF);
    write_reg(policer_addr(SERVICE_LEVEL, 3), 32'hFFFF_FF01);
    read_levels(CLASS_LEVEL, 5);
    read_levels(SERVICE_LEVEL, 3);
    report("registers", start_errors);
  endtask

  // Frames on one policer pair at every distance from one slot to 40, and
  // at the odd cycle counts between, starting on either phase
  task automatic test_distance();
    int unsigned start_errors = errors;
    frame_t      spec;
    write_profile(1, 64'd8 << 26, 64'd16 << 26, 1500, 3000, 4);
    write_profile(2, 64'd12 << 26, 64'd20 << 26, 2000, 2500, -24);
    write_profile(3, 64'd3 << 26, 64'd5 << 26, 9000, 12000, 0);
    for (int unsigned distance = 2; distance <= 81; distance++) begin
      int unsigned service = $urandom_range(SERVICES - 1);
      int unsigned class_id = $urandom_range(7);
      bit          split = distance % 3 == 0;
      settle();
      write_policer(CLASS_LEVEL, CLASSES * service + class_id, 1 + distance % 3);
      write_policer(CLASS_LEVEL, CLASSES * service + (class_id ^ 1), 1 + (distance + 1) % 3);
      write_policer(SERVICE_LEVEL, service, distance % 4 == 0 ? 0 : 2);
      repeat ($urandom_range(1)) @(posedge clk);
      for (int unsigned n = 0; n < 24; n++) begin
        spec          = policed_frame();
        spec.service  = service;
        spec.class_id = split && n % 2 == 1 ? class_id ^ 1 : class_id;
        spec.length   = $urandom_range(64, 1518);
        send(spec, distance);
      end
    end
    settle();
    report("distances", start_errors);
  endtask

  // Integral rates and bursts, so that buckets meet a frame's need exactly,
  // and a counted length of zero
  task automatic test_edges();
    int unsigned start_errors = errors;
    frame_t      spec;
    write_profile(1, 0, 0, 1000, 2000, 0);
    write_profile(2, 0, 0, 500, 500, -128);
    write_profile(3, 64'd1 << 26, 64'd2 << 26, 64, 128, 10);
    spec = policed_frame();
    spec.color_aware = 1'b0;
    for (int unsigned round = 0; round < 6; round++) begin
      int unsigned service = $urandom_range(SERVICES - 1);
      int unsigned index = CLASSES * service + $urandom_range(7);
      int unsigned profile = 1 + round % 3;
      spec.service  = service;
      spec.class_id = index % CLASSES;
      settle();
      write_policer(CLASS_LEVEL, index, round < 3 ? profile : 0);
      write_policer(SERVICE_LEVEL, service, round < 3 ? 0 : profile);
      for (int unsigned n = 0; n < 120; n++) begin
        spec.length = profile == 1 ? 500 * $urandom_range(1, 3) : $urandom_range(14, 74);
        send(spec, $urandom_range(3) == 0 ? $urandom_range(2, 90) : 2);
        if (profile == 1 && n % 4 == 3)
          write_policer(round < 3 ? CLASS_LEVEL : SERVICE_LEVEL, round < 3 ? index : service,
                        profile);
        if (n % 8 == 0) begin
          settle();
          read_levels(CLASS_LEVEL, index);
          read_levels(SERVICE_LEVEL, service);
        end
      end
    end
    settle();
    report("exact edges", start_errors);
  endtask

  // A race of one policer write and the frames on that policer: the write
  // falls between two of the frames, after every frame decided before the
  // write started and before every frame whose last beat came after it
  // completed. Every position in that window is tried on the model from a
  // snapshot, and the outputs and the levels read afterwards must match one.
  task automatic test_write_race(int unsigned episodes);
    int unsigned start_errors = errors;
    int unsigned inside_window = 0;
    write_profile(1, 64'd2 << 26, 64'd4 << 26, 4000, 8000, 0);
    write_profile(2, 64'd3 << 26, 64'd6 << 26, 6000, 9000, -16);
    write_profile(3, 64'd1 << 25, 64'd1 << 26, 2500, 5000, 20);
    for (int unsigned round = 0; round < episodes; round++) begin
      int unsigned service = $urandom_range(SERVICES - 1);
      int unsigned index = CLASSES * service + $urandom_range(7);
      int unsigned level = $urandom_range(1);
      int unsigned addr = policer_addr(level, level == CLASS_LEVEL ? index : service);
      int unsigned profile = $urandom_range(3);
      int unsigned delay = $urandom_range(40);
      int unsigned levels                                                             [4];
      int unsigned profiles                                                           [2];
      int unsigned read_at;
      int unsigned started;
      int unsigned done;
      int unsigned handle;
      int unsigned rdata;
      bit          error;
      frame_t      spec = policed_frame();
      spec.service = service;

      settle();
      write_policer(CLASS_LEVEL, index, 1);
      write_policer(SERVICE_LEVEL, service, 2);
      repeat ($urandom_range(
          6
      )) begin
        spec.class_id = index % CLASSES;
        spec.length   = $urandom_range(800, 1500);
        send(spec, 2);
      end
      settle();

      handle = bqt_cls_model_save();
      deferring = 1'b1;
      episode.delete();
      seen_decisions.delete();
      seen_ports.delete();
      seen_svcs.delete();
      fork
        repeat ($urandom_range(
            6, 12
        )) begin
          spec.class_id = $urandom_range(3) == 0 ? (index % CLASSES) ^ 1 : index % CLASSES;
          spec.length   = $urandom_range(200, 1500);
          send(spec, $urandom_range(2, 6));
        end
        begin
          repeat (delay) @(posedge clk);
          csr(1'b1, addr, profile, rdata, error);
          started = csr_started;
          done    = csr_done;
          if (error) fail($sformatf("policer write to %05h refused", addr));
        end
      join
      settle();
      deferring = 1'b0;

      csr(1'b0, policer_addr(CLASS_LEVEL, index), 0, profiles[0], error);
      csr(1'b0, LEVEL_C_ADDR, 0, levels[0], error);
      csr(1'b0, LEVEL_P_ADDR, 0, levels[1], error);
      csr(1'b0, policer_addr(SERVICE_LEVEL, service), 0, profiles[1], error);
      csr(1'b0, LEVEL_C_ADDR, 0, levels[2], error);
      csr(1'b0, LEVEL_P_ADDR, 0, levels[3], error);
      read_at = count;

      if (resolve_race(
              handle, addr, profile, started, done, index, service, profiles, levels, read_at
          )) begin
        inside_window++;
      end
    end
    $display("bqt_cls_police_tb: %0d of %0d policer writes met a frame inside their window",
             inside_window, episodes);
    report("policer write races", start_errors);
  endtask

  // Replays the race with the write at each position of its window, and
  // keeps the model in the first branch that explains what was seen.
  // Returns 1 when the window held more than one position.
  function automatic bit resolve_race(int unsigned handle, int unsigned addr, int unsigned profile,
                                      int unsigned started, int unsigned done, int unsigned index,
                                      int unsigned service, int unsigned profiles[2],
                                      int unsigned levels[4], int unsigned read_at);
    int unsigned frames = episode.size();
    int unsigned first = 0;
    int unsigned last = frames;
    string       why;
    if (seen_decisions.size() != frames || seen_ports.size() != frames) begin
      fail($sformatf(
           "race: %0d frames, %0d decisions, %0d port statistics",
           frames,
           seen_decisions.size(),
           seen_ports.size()
           ));
      return 1'b0;
    end
    for (int unsigned j = 0; j < frames; j++) begin
      if (seen_decisions[j].cycle < started) first = j + 1;
    end
    for (int unsigned j = frames; j > 0; j--) begin
      if (episode[j-1].time_stamp > done) last = j - 1;
    end
    for (int unsigned at = first; at <= last; at++) begin
      bqt_cls_model_restore(handle);
      why = replay_race(at, addr, profile, index, service, profiles, levels, read_at);
      if (why == "") return last > first;
    end
    fail($sformatf(
         "policer write %05h <- %0d (cycles %0d to %0d) fits no place %0d to %0d of %0d frames: %s",
         addr,
         profile,
         started,
         done,
         first,
         last,
         frames,
         why
         ));
    return 1'b0;
  endfunction

  // What differs when the write falls before frame at of the race, or
  // nothing
  function automatic string replay_race(
      int unsigned at, int unsigned addr, int unsigned profile, int unsigned index,
      int unsigned service, int unsigned profiles[2], int unsigned levels[4], int unsigned read_at);
    int unsigned     policed = 0;
    longint unsigned low         [4];
    longint unsigned high        [4];
    for (int unsigned j = 0; j <= episode.size(); j++) begin
      decision_want_t decided;
      port_want_t     counted;
      svc_want_t      charged;
      bit             reached;
      if (j == at) bqt_cls_model_write(addr, profile);
      if (j == episode.size()) break;
      reached = model_step(episode[j], decided, counted, charged);
      if (seen_decisions[j].decided.keep !== decided.keep ||
          seen_decisions[j].decided.beats !== decided.beats ||
          seen_decisions[j].decided.last_bytes !== decided.last_bytes ||
          (decided.keep && seen_decisions[j].decided.tuser !== decided.tuser)) begin
        return $sformatf(
            "frame %0d of the race kept %b color %0d, model %b color %0d",
            j,
            seen_decisions[j].decided.keep,
            seen_decisions[j].decided.tuser.color,
            decided.keep,
            decided.tuser.color
        );
      end
      if (seen_ports[j].reason !== counted.reason || seen_ports[j].port !== counted.port) begin
        return $sformatf(
            "frame %0d of the race: port statistic reason %0d, model %0d",
            j,
            seen_ports[j].reason,
            counted.reason
        );
      end
      if (reached) begin
        if (policed >= seen_svcs.size() || seen_svcs[policed].color !== charged.color ||
            seen_svcs[policed].service !== charged.service ||
            seen_svcs[policed].length !== charged.length) begin
          return $sformatf("frame %0d of the race: service statistic differs", j);
        end
        policed++;
      end
    end
    if (policed != seen_svcs.size()) return "service statistics";
    for (int unsigned level = CLASS_LEVEL; level <= SERVICE_LEVEL; level++) begin
      int unsigned want;
      void'(bqt_cls_model_read(policer_addr(level, level == CLASS_LEVEL ? index : service), want));
      if (profiles[level] != want)
        return $sformatf("policer reads profile %0d, model %0d", profiles[level], want);
    end
    bqt_cls_model_levels(CLASS_LEVEL, index, low[0], low[1]);
    bqt_cls_model_levels(SERVICE_LEVEL, service, low[2], low[3]);
    bqt_cls_model_levels_at(CLASS_LEVEL, index, read_at - FRAME_LAG, high[0], high[1]);
    bqt_cls_model_levels_at(SERVICE_LEVEL, service, read_at - FRAME_LAG, high[2], high[3]);
    for (int unsigned k = 0; k < 4; k++) begin
      if (levels[k] < low[k] || levels[k] > high[k]) begin
        return $sformatf(
            "%s level %s read %0d, model %0d to %0d",
            k < 2 ? "class" : "service",
            k % 2 ? "P" : "C",
            levels[k],
            low[k],
            high[k]
        );
      end
    end
    return "";
  endfunction

  // Bursts at one frame a slot, so that the records fill and frames wait
  // while sweep slots pass
  task automatic test_backlog(int unsigned bursts);
    int unsigned start_errors = errors;
    int unsigned busy_before = busy_windows;
    random_setup();
    for (int unsigned burst = 0; burst < bursts; burst++) begin
      int unsigned frames = $urandom_range(RECORDS * 16, RECORDS * 24);
      for (int unsigned n = 0; n < frames; n++) begin
        send(random_frame(), $urandom_range(9) == 0 ? 3 : 2);
      end
      repeat ($urandom_range(0, 200)) @(posedge clk);
    end
    settle();
    if (busy_windows == busy_before) fail("the records never filled");
    report("backlog", start_errors);
  endtask

  // Sparse frames, both levels read back after each
  task automatic test_levels(int unsigned frames);
    int unsigned start_errors = errors;
    int unsigned reads_before = level_reads;
    random_setup();
    for (int unsigned n = 0; n < frames; n++) begin
      frame_t spec = random_frame();
      if (n % 100 == 0) random_setup();
      send(spec, 2);
      settle();
      repeat ($urandom_range(0, 3000)) @(posedge clk);
      read_levels(CLASS_LEVEL, CLASSES * spec.service + spec.class_id);
      read_levels(SERVICE_LEVEL, spec.service);
    end
    if (level_reads == reads_before) fail("no level read was checked");
    report("levels", start_errors);
  endtask

  // Random traffic, with profile and policer reads racing it
  task automatic test_random(int unsigned frames);
    int unsigned start_errors = errors;
    bit          done = 1'b0;
    for (int unsigned phase = 0; phase < 4; phase++) begin
      random_setup();
      done = 1'b0;
      fork
        begin
          for (int unsigned n = 0; n < frames / 4; n++) send(random_frame(), random_gap());
          done = 1'b1;
        end
        while (!done) begin
          if ($urandom_range(1))
            read_reg(profile_addr($urandom_range(PROFILES - 1), $urandom_range(3)));
          else if ($urandom_range(1))
            read_reg(policer_addr(SERVICE_LEVEL, $urandom_range(SERVICES - 1)));
          else read_reg(policer_addr(CLASS_LEVEL, $urandom_range(POLICERS - 1)));
          repeat ($urandom_range(0, 20)) @(posedge clk);
        end
      join
      settle();
    end
    report("random traffic", start_errors);
  endtask

  // Fills whose interval holds the wrap of the 20-bit count. A class
  // policer and a service policer are drained just before the wrap. The
  // class policer meets a frame just after it, and the service policer is
  // left to the sweep for a while before its next frame.
  task automatic test_wrap(int unsigned wraps);
    int unsigned start_errors = errors;
    frame_t      spec = policed_frame();
    write_profile(1, 64'd1 << 26, 64'd2 << 26, 3000, 6000, 0);
    spec.color_aware = 1'b0;
    spec.red_drop    = 1'b0;
    spec.length      = 1500;
    for (int unsigned round = 0; round < wraps; round++) begin
      int unsigned service = $urandom_range(SERVICES - 1);
      int unsigned index = CLASSES * service + $urandom_range(7);
      int unsigned swept = (service + 1) % SERVICES;
      int unsigned wrap_at = (count | ((1 << TIME_W) - 1)) + 1;
      int unsigned lead = $urandom_range(20, 400);
      int unsigned lag = $urandom_range(20, 400);
      settle();
      write_policer(CLASS_LEVEL, index, 1);
      write_policer(SERVICE_LEVEL, service, 0);
      write_policer(SERVICE_LEVEL, swept, 1);
      while (count + FRAME_LAG + lead < wrap_at) @(negedge clk);
      spec.class_id = index % CLASSES;
      for (int unsigned n = 0; n < 6; n++) begin
        spec.service = n < 3 ? service : swept;
        send(spec, 2);
      end
      while (count + FRAME_LAG < wrap_at + lag) @(negedge clk);
      spec.service = service;
      send(spec, 2);
      repeat (2 * SWEEP_PERIOD * SERVICES) @(negedge clk);
      spec.service = swept;
      send(spec, 2);
      settle();
      read_levels(CLASS_LEVEL, index);
      read_levels(SERVICE_LEVEL, swept);
    end
    report("fills across the wrap", start_errors);
  endtask

  // Frames hundreds of thousands of cycles apart on slow policers, across
  // the wrap of the count, so that many sweep fills compose into each fill
  task automatic test_idle(int unsigned frames);
    int unsigned start_errors = errors;
    frame_t      spec;
    write_profile(1, 100_000, 300_000, 1 << 20, 1 << 20, 0);
    write_profile(2, RATE_MIN, 50_000, 60_000, 200_000, -7);
    write_policer(CLASS_LEVEL, 3, 1);
    write_policer(SERVICE_LEVEL, 0, 2);
    spec             = policed_frame();
    spec.color_aware = 1'b0;
    spec.service     = 0;
    spec.class_id    = 3;
    spec.length      = CFG.max_frame_bytes;
    repeat (1200) send(spec, 2);
    settle();
    read_levels(CLASS_LEVEL, 3);
    read_levels(SERVICE_LEVEL, 0);
    for (int unsigned n = 0; n < frames; n++) begin
      repeat ($urandom_range(300_000, 600_000)) @(posedge clk);
      for (int unsigned k = 0; k < 3; k++) begin
        spec.length = $urandom_range(14, CFG.max_frame_bytes);
        send(spec, 2);
      end
      settle();
      read_levels(CLASS_LEVEL, 3);
      read_levels(SERVICE_LEVEL, 0);
    end
    if (count < (1 << TIME_W)) fail("the count never wrapped");
    report("idle fills", start_errors);
  endtask

  // Reset with frames waiting: they are lost, and everything reads zero
  task automatic test_reset();
    int unsigned start_errors = errors;
    random_setup();
    repeat (RECORDS * 20) send(random_frame(), 2);
    start();
    if (decision_queue.size() != 0) fail("frames survived the reset");
    for (int unsigned profile = 0; profile < PROFILES; profile++)
      read_reg(profile_addr(profile, 3));
    for (int unsigned service = 0; service < SERVICES; service++)
      read_levels(SERVICE_LEVEL, service);
    random_setup();
    repeat (RECORDS * 4) send(random_frame(), random_gap());
    settle();
    report("reset", start_errors);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // A test runs when the list names it, or names all
  function automatic bit selected(string tests, string name);
    if (tests == "all") return 1'b1;
    for (int at = 0; at + name.len() <= tests.len(); at++) begin
      if (tests.substr(at, at + name.len() - 1) == name) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    string       tests;
    int unsigned idle_frames;
    if (!$value$plusargs("TESTS=%s", tests)) tests = "all";
    if (!$value$plusargs("IDLE_FRAMES=%d", idle_frames)) idle_frames = 4;
    #1 rst_n = 1'b0;
    classified = junk_class();
    classified.valid = 1'b0;
    csr_req = '0;

    start();
    if (selected(tests, "registers")) test_registers();
    if (selected(tests, "edges")) test_edges();
    if (selected(tests, "distance")) test_distance();
    if (selected(tests, "backlog")) test_backlog(4);
    if (selected(tests, "race")) test_write_race(RACES);
    if (selected(tests, "levels")) test_levels(FRAMES / 20);
    if (selected(tests, "random")) test_random(FRAMES);
    if (selected(tests, "reset")) test_reset();
    if (selected(tests, "idle")) test_idle(idle_frames);
    if (selected(tests, "wrap")) test_wrap(2);
    settle();

    $display("bqt_cls_police_tb: %0d frames sent, %0d decided, %0d lost in resets", frames_sent,
             frames_decided, lost_in_reset);
    $display("bqt_cls_police_tb: kept %0d, dropped for reasons 1 to 7: %0d %0d %0d %0d %0d %0d %0d",
             reason_count[0], reason_count[1], reason_count[2], reason_count[3], reason_count[4],
             reason_count[5], reason_count[6], reason_count[7]);
    $display("bqt_cls_police_tb: %0d green, %0d yellow, %0d red, %0d service statistics",
             color_count[0], color_count[1], color_count[2], svc_events);
    $display("bqt_cls_police_tb: longest decision with no frame ahead %0d cycles (budget %0d)",
             longest_alone, DECIDE_BUDGET);
    $display("bqt_cls_police_tb: %0d windows of %0d cycles with the records full", busy_windows,
             SWEEP_PERIOD);
    $display("bqt_cls_police_tb: %0d level reads checked, %0d equal to the frames' levels",
             level_reads, level_exact);
    $display("bqt_cls_police_tb: %0d register accesses, longest %0d cycles", csr_accesses,
             csr_longest);
    $display("bqt_cls_police_tb: %0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "bqt_cls_police_tb: %0d errors", errors);
    $finish;
  end

endmodule
