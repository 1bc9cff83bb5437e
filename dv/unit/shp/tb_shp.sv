// ============================================================================
// tb_shp.sv
// Shaper unit testbench with its own bucket model
// ============================================================================

module tb;
  import bqt_pkg::*;

  // ==========================================================================
  // Sizes, formats and schedule
  // ==========================================================================

  localparam bqt_cfg_t CFG = BQT_CFG_FULL;
  localparam int PORTS = CFG.ports;
  localparam int SITES = CFG.sites;
  localparam int SERVICES = CFG.services;
  localparam int NODES = PORTS + SITES + SERVICES;
  localparam int ALL_NODES = NODES + PORTS;
  localparam int SITE_WORDS = (SITES + 7) / 8;
  localparam int SERVICE_WORDS = (SERVICES + 7) / 8;

  localparam int CIR = 0;
  localparam int PIR = 1;
  localparam int FRAC_BITS = 26;
  localparam longint INT_MIN = -(64'sd1 <<< 21);
  localparam real CLOCK_HZ = 360.0e6;

  localparam int PORT_PERIOD = 16;
  localparam int SITE_PERIOD = 32;
  localparam int SERVICE_PERIOD = 64;
  localparam int CSR_LIMIT = 64;
  localparam longint WATCHDOG = 64'd1_500_000;

  // Register kinds as decoded by the testbench
  localparam int REG_NONE = 0;
  localparam int REG_NODE = 1;
  localparam int REG_XCAP = 2;
  localparam int REG_OVERHEAD = 3;
  localparam int REG_LEVEL = 4;
  localparam int REG_XLEVEL = 5;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic                        clk = 1'b0;
  logic                        rst_n;
  logic                        init_done;
  bqt_charge_t                 charge;
  bqt_xcharge_t                xcharge;
  logic         [   PORTS-1:0] port_cir_ok;
  logic         [   PORTS-1:0] port_pir_ok;
  logic         [   SITES-1:0] site_cir_ok;
  logic         [   SITES-1:0] site_pir_ok;
  logic         [SERVICES-1:0] service_cir_ok;
  logic         [SERVICES-1:0] service_pir_ok;
  logic         [   PORTS-1:0] xcap_ok;
  bqt_csr_req_t                csr_req;
  bqt_csr_rsp_t                csr_rsp;

  always #1 clk = !clk;

  bqt_shp #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .charge        (charge),
      .xcharge       (xcharge),
      .port_cir_ok   (port_cir_ok),
      .port_pir_ok   (port_pir_ok),
      .site_cir_ok   (site_cir_ok),
      .site_pir_ok   (site_pir_ok),
      .service_cir_ok(service_cir_ok),
      .service_pir_ok(service_pir_ok),
      .xcap_ok       (xcap_ok),
      .csr_req       (csr_req),
      .csr_rsp       (csr_rsp)
  );

  // ==========================================================================
  // Bucket model
  // ==========================================================================

  // Node numbers follow the register map, express caps come after the
  // services and use the PIR slot
  longint                level_int         [ALL_NODES] [2];
  longint                level_frac        [ALL_NODES] [2];
  bit                    nonzero           [ALL_NODES] [2];
  longint                rate_now          [ALL_NODES] [2];
  longint                rate_before       [ALL_NODES] [2];
  longint                rate_from         [ALL_NODES] [2];
  longint                burst_now         [ALL_NODES] [2];
  longint                burst_before      [ALL_NODES] [2];
  longint                burst_from        [ALL_NODES] [2];
  longint                ovh_now           [    PORTS];
  longint                ovh_before        [    PORTS];
  longint                ovh_from          [    PORTS];

  logic   [   PORTS-1:0] model_port_cir;
  logic   [   PORTS-1:0] model_port_pir;
  logic   [   SITES-1:0] model_site_cir;
  logic   [   SITES-1:0] model_site_pir;
  logic   [SERVICES-1:0] model_service_cir;
  logic   [SERVICES-1:0] model_service_pir;
  logic   [   PORTS-1:0] model_xcap;

  function automatic void set_ok(int node, int bucket, bit value);
    if (node < PORTS) begin
      if (bucket == CIR) model_port_cir[node] = value;
      else model_port_pir[node] = value;
    end else if (node < PORTS + SITES) begin
      if (bucket == CIR) model_site_cir[node-PORTS] = value;
      else model_site_pir[node-PORTS] = value;
    end else if (node < NODES) begin
      if (bucket == CIR) model_service_cir[node-PORTS-SITES] = value;
      else model_service_pir[node-PORTS-SITES] = value;
    end else begin
      model_xcap[node-NODES] = value;
    end
  endfunction

  function automatic longint rate_at(int node, int bucket, longint when);
    return when >= rate_from[node][bucket] ? rate_now[node][bucket] : rate_before[node][bucket];
  endfunction

  function automatic longint burst_at(int node, int bucket, longint when);
    return when >= burst_from[node][bucket] ? burst_now[node][bucket] : burst_before[node][bucket];
  endfunction

  function automatic longint overhead_at(int port, longint when);
    return when >= ovh_from[port] ? ovh_now[port] : ovh_before[port];
  endfunction

  function automatic void model_charge(int node, int bucket, longint amount);
    level_int[node][bucket] -= amount;
    if (level_int[node][bucket] < INT_MIN) level_int[node][bucket] = INT_MIN;
    set_ok(node, bucket, nonzero[node][bucket] && level_int[node][bucket] >= 0);
  endfunction

  function automatic void model_refresh(int node, int bucket, longint period, longint start);
    longint rate;
    longint burst;
    longint full;
    rate  = rate_at(node, bucket, start);
    burst = burst_at(node, bucket, start);
    full  = (level_int[node][bucket] <<< FRAC_BITS) + level_frac[node][bucket] + rate * period;
    if (full >= (burst <<< FRAC_BITS)) begin
      level_int[node][bucket]  = burst;
      level_frac[node][bucket] = 0;
    end else begin
      level_int[node][bucket]  = full >>> FRAC_BITS;
      level_frac[node][bucket] = full & ((64'd1 << FRAC_BITS) - 1);
    end
    nonzero[node][bucket] = rate != 0;
    set_ok(node, bucket, nonzero[node][bucket] && level_int[node][bucket] >= 0);
  endfunction

  function automatic void model_reset();
    for (int node = 0; node < ALL_NODES; node++) begin
      for (int bucket = 0; bucket < 2; bucket++) begin
        rate_now[node][bucket]     = bucket == PIR ? 64'hFFFF_FFFF : 0;
        burst_now[node][bucket]    = bucket == PIR ? 16383 : 0;
        rate_before[node][bucket]  = rate_now[node][bucket];
        burst_before[node][bucket] = burst_now[node][bucket];
        rate_from[node][bucket]    = 0;
        burst_from[node][bucket]   = 0;
        level_int[node][bucket]    = burst_now[node][bucket];
        level_frac[node][bucket]   = 0;
        nonzero[node][bucket]      = bucket == PIR;
        set_ok(node, bucket, bucket == PIR);
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      ovh_now[port]    = 20;
      ovh_before[port] = 20;
      ovh_from[port]   = 0;
    end
  endfunction

  // ==========================================================================
  // Stimulus history and refresh schedule
  // ==========================================================================

  typedef struct {
    bit     charge;
    int     port;
    int     site;
    int     service;
    bit     port_cir;
    bit     site_cir;
    bit     service_cir;
    longint amount;
    bit     xcharge;
    int     xport;
    longint xamount;
  } event_t;

  event_t history       [16];
  longint merges;
  int     reset_hold;
  bit     reset_release;
  longint cycle;
  longint start_cycle;
  bit     running;

  function automatic bit is_tick(longint when);
    return running && when >= start_cycle && ((when - start_cycle) % 2) == 0;
  endfunction

  function automatic bit site_bank_charged(longint when, int bank);
    event_t entry;
    if (when < start_cycle) return 0;
    entry = history[when%16];
    return entry.charge && ((entry.site / 8) % 2) == bank;
  endfunction

  function automatic bit service_bank_charged(longint when, int bank);
    event_t entry;
    if (when < start_cycle) return 0;
    entry = history[when%16];
    return entry.charge && ((entry.service / 8) % 4) == bank;
  endfunction

  // Word read by a site bank in the given cycle, or -1
  function automatic int site_read(longint when, int bank);
    int word;
    if (is_tick(when)) begin
      word = (((when - start_cycle) % SITE_PERIOD) / 2) * 2 + bank;
      if (word < SITE_WORDS && !site_bank_charged(when, bank)) return word;
    end
    if (is_tick(when - 1)) begin
      word = (((when - 1 - start_cycle) % SITE_PERIOD) / 2) * 2 + bank;
      if (word < SITE_WORDS && site_bank_charged(when - 1, bank)) return word;
    end
    return -1;
  endfunction

  function automatic int service_read(longint when, int bank);
    int word;
    if (is_tick(when)) begin
      word = (((when - start_cycle) % SERVICE_PERIOD) / 2) * 4 + bank;
      if (word < SERVICE_WORDS && !service_bank_charged(when, bank)) return word;
    end
    if (is_tick(when - 1)) begin
      word = (((when - 1 - start_cycle) % SERVICE_PERIOD) / 2) * 4 + bank;
      if (word < SERVICE_WORDS && service_bank_charged(when - 1, bank)) return word;
    end
    return -1;
  endfunction

  // Everything that becomes visible in this cycle, in the order it is taken
  function automatic void model_step(longint now);
    event_t entry;
    longint start;
    int     word;
    int     node;

    // Port charges of two cycles ago, express charges of the previous cycle
    if (now - 2 >= start_cycle) begin
      entry = history[(now-2)%16];
      if (entry.charge) begin
        model_charge(entry.port, PIR, entry.amount);
        if (entry.port_cir) model_charge(entry.port, CIR, entry.amount);
      end
    end
    if (now - 1 >= start_cycle) begin
      entry = history[(now-1)%16];
      if (entry.xcharge) begin
        model_charge(entry.xport, PIR, entry.xamount);
        model_charge(NODES + entry.xport, PIR, entry.xamount);
      end
    end

    // Port refresh that started two cycles ago
    start = now - 2;
    if (running && start >= start_cycle && ((start - start_cycle) % PORT_PERIOD) < PORTS) begin
      node = int'((start - start_cycle) % PORT_PERIOD);
      model_refresh(node, CIR, PORT_PERIOD, start);
      model_refresh(node, PIR, PORT_PERIOD, start);
      model_refresh(NODES + node, PIR, PORT_PERIOD, start);
    end

    // Site and service charges of two cycles ago
    if (now - 2 >= start_cycle) begin
      entry = history[(now-2)%16];
      if (entry.charge) begin
        model_charge(PORTS + entry.site, PIR, entry.amount);
        if (entry.site_cir) model_charge(PORTS + entry.site, CIR, entry.amount);
        model_charge(PORTS + SITES + entry.service, PIR, entry.amount);
        if (entry.service_cir) model_charge(PORTS + SITES + entry.service, CIR, entry.amount);
      end
    end

    // Site and service words read three cycles ago
    start = now - 3;
    if (now - 2 >= start_cycle && history[(now-2)%16].charge) begin
      entry = history[(now-2)%16];
      if (site_read(start, (entry.site / 8) % 2) == entry.site / 8) merges++;
      if (service_read(start, (entry.service / 8) % 4) == entry.service / 8) merges++;
    end
    for (int bank = 0; bank < 2; bank++) begin
      word = site_read(start, bank);
      if (word >= 0) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (word * 8 + lane < SITES) begin
            model_refresh(PORTS + word * 8 + lane, CIR, SITE_PERIOD, start);
            model_refresh(PORTS + word * 8 + lane, PIR, SITE_PERIOD, start);
          end
        end
      end
    end
    for (int bank = 0; bank < 4; bank++) begin
      word = service_read(start, bank);
      if (word >= 0) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (word * 8 + lane < SERVICES) begin
            model_refresh(PORTS + SITES + word * 8 + lane, CIR, SERVICE_PERIOD, start);
            model_refresh(PORTS + SITES + word * 8 + lane, PIR, SERVICE_PERIOD, start);
          end
        end
      end
    end
  endfunction

  // ==========================================================================
  // Checks and counters
  // ==========================================================================

  int     errors;
  int     checks_passed;
  longint level_checks;
  longint ok_checks;

  task automatic fail(string text);
    errors++;
    $error("tb_shp cycle %0d: %s", cycle, text);
  endtask

  function automatic bit ok_match();
    return port_cir_ok == model_port_cir && port_pir_ok == model_port_pir &&
        site_cir_ok == model_site_cir && site_pir_ok == model_site_pir &&
        service_cir_ok == model_service_cir && service_pir_ok == model_service_pir &&
        xcap_ok == model_xcap;
  endfunction

  task automatic report_ok_mismatch();
    for (int node = 0; node < PORTS; node++) begin
      if (port_cir_ok[node] != model_port_cir[node] || port_pir_ok[node] != model_port_pir[node] ||
          xcap_ok[node] != model_xcap[node]) begin
        $display("  port %0d: cir %b/%b pir %b/%b xcap %b/%b, model levels %0d %0d %0d", node,
                 port_cir_ok[node], model_port_cir[node], port_pir_ok[node], model_port_pir[node],
                 xcap_ok[node], model_xcap[node], level_int[node][CIR], level_int[node][PIR],
                 level_int[NODES+node][PIR]);
      end
    end
    for (int site = 0; site < SITES; site++) begin
      if (site_cir_ok[site] != model_site_cir[site] || site_pir_ok[site] != model_site_pir[site]) begin
        $display("  site %0d: cir %b/%b pir %b/%b, model levels %0d %0d", site, site_cir_ok[site],
                 model_site_cir[site], site_pir_ok[site], model_site_pir[site],
                 level_int[PORTS+site][CIR], level_int[PORTS+site][PIR]);
      end
    end
    for (int service = 0; service < SERVICES; service++) begin
      if (service_cir_ok[service] != model_service_cir[service] ||
          service_pir_ok[service] != model_service_pir[service]) begin
        $display("  service %0d: cir %b/%b pir %b/%b, model levels %0d %0d", service,
                 service_cir_ok[service], model_service_cir[service], service_pir_ok[service],
                 model_service_pir[service], level_int[PORTS+SITES+service][CIR],
                 level_int[PORTS+SITES+service][PIR]);
      end
    end
  endtask

  // ==========================================================================
  // Register access engine
  // ==========================================================================

  typedef struct {
    bit          write;
    logic [19:0] addr;
    logic [31:0] wdata;
  } access_t;

  access_t access_queue   [$];
  bit      access_busy;
  bit      access_early;
  int      early_answers;
  longint  access_longest;
  int      access_gap;
  longint  access_start;
  access_t access_now;
  int      access_kind;
  int      access_node;
  int      access_field;
  longint  level_seen     [$];
  longint  last_rdata;
  bit      last_error;
  int      accesses_done;

  function automatic logic [19:0] node_addr(int node, int field);
    return 20'h40000 | 20'(node * 16 + field * 4);
  endfunction

  function automatic logic [19:0] level_addr(int node, int bucket);
    return 20'h48000 | 20'(node * 16 + bucket * 4);
  endfunction

  function automatic logic [19:0] xcap_addr(int port, int field);
    return 20'h46000 | 20'(port * 16 + field * 4);
  endfunction

  function automatic logic [19:0] overhead_addr(int port);
    return 20'h47000 | 20'(port * 4);
  endfunction

  // Address decode written from the register map
  function automatic int decode(logic [19:0] addr, output int node, output int field);
    int offset;
    node   = 0;
    field  = 0;
    offset = int'(addr[15:0]);
    if (addr[19:16] != 4'h4 || addr[1:0] != 2'b00) return REG_NONE;
    field = (offset / 4) % 4;
    if (offset < 'h6000) begin
      node = offset / 16;
      return node < NODES ? REG_NODE : REG_NONE;
    end
    if (offset < 'h7000) begin
      node = (offset - 'h6000) / 16;
      return (node < PORTS && field < 2) ? REG_XCAP : REG_NONE;
    end
    if (offset < 'h8000) begin
      node = (offset - 'h7000) / 4;
      return node < PORTS ? REG_OVERHEAD : REG_NONE;
    end
    if (offset < 'hE000) begin
      node = (offset - 'h8000) / 16;
      return (node < NODES && field < 2) ? REG_LEVEL : REG_NONE;
    end
    node = (offset - 'hE000) / 16;
    return (node < PORTS && field == 0) ? REG_XLEVEL : REG_NONE;
  endfunction

  function automatic longint model_level(int kind, int node, int field);
    return kind == REG_XLEVEL ? level_int[NODES+node][PIR] : level_int[node][field];
  endfunction

  // Settings change for refreshes that start in the cycle of done or later
  function automatic void model_write(int kind, int node, int field, longint value, longint when);
    int target;
    int bucket;
    target = kind == REG_XCAP ? NODES + node : node;
    bucket = kind == REG_XCAP ? PIR : field / 2;
    if (kind == REG_OVERHEAD) begin
      ovh_before[node] = ovh_now[node];
      ovh_now[node]    = value & 'hFF;
      ovh_from[node]   = when;
    end else if (field % 2 == 0) begin
      rate_before[target][bucket] = rate_now[target][bucket];
      rate_now[target][bucket]    = value & 'hFFFF_FFFF;
      rate_from[target][bucket]   = when;
    end else begin
      burst_before[target][bucket] = burst_now[target][bucket];
      burst_now[target][bucket]    = value & 'hF_FFFF;
      burst_from[target][bucket]   = when;
    end
  endfunction

  function automatic longint model_setting(int kind, int node, int field);
    int target;
    int bucket;
    target = kind == REG_XCAP ? NODES + node : node;
    bucket = kind == REG_XCAP ? PIR : field / 2;
    if (kind == REG_OVERHEAD) return ovh_now[node];
    if (field % 2 == 0) return rate_now[target][bucket];
    return burst_now[target][bucket];
  endfunction

  task automatic access_finish();
    bit     expect_error;
    longint value;
    bit     found;
    expect_error = access_early || access_kind == REG_NONE ||
        (access_now.write && (access_kind == REG_LEVEL || access_kind == REG_XLEVEL));
    last_error = csr_rsp.error;
    if (access_early && csr_rsp.error && cycle == access_start + 1) early_answers++;
    last_rdata = longint'($signed(csr_rsp.rdata));
    if (csr_rsp.error != expect_error) begin
      fail($sformatf(
           "access %h write %0d: error %0d, expected %0d",
           access_now.addr,
           access_now.write,
           csr_rsp.error,
           expect_error
           ));
    end else if (!expect_error && access_now.write) begin
      model_write(access_kind, access_node, access_field, longint'(access_now.wdata), cycle);
    end else if (!expect_error && (access_kind == REG_LEVEL || access_kind == REG_XLEVEL)) begin
      found = 0;
      foreach (level_seen[i]) if (level_seen[i] == last_rdata) found = 1;
      level_checks++;
      if (!found) begin
        fail($sformatf(
             "level of node %0d field %0d read %0d, model %0d",
             access_node,
             access_field,
             last_rdata,
             model_level(
                 access_kind, access_node, access_field
             )
             ));
      end
    end else if (!expect_error) begin
      value = model_setting(access_kind, access_node, access_field);
      if (longint'(csr_rsp.rdata) != value) begin
        fail($sformatf("setting %h read %h, expected %h", access_now.addr, csr_rsp.rdata, value));
      end
    end
    if (cycle - access_start > access_longest) access_longest = cycle - access_start;
    if (cycle - access_start > CSR_LIMIT) begin
      fail($sformatf("access %h took %0d cycles", access_now.addr, cycle - access_start));
    end
  endtask

  task automatic access_step();
    if (access_busy) begin
      if (access_kind == REG_LEVEL || access_kind == REG_XLEVEL) begin
        level_seen.push_back(model_level(access_kind, access_node, access_field));
      end
      if (csr_rsp.done) begin
        access_finish();
        access_busy   = 0;
        access_gap    = 3;
        csr_req.valid = 1'b0;
        accesses_done++;
      end
    end else if (access_gap > 0) begin
      access_gap--;
    end else if (access_queue.size() > 0) begin
      access_now   = access_queue.pop_front();
      access_kind  = decode(access_now.addr, access_node, access_field);
      access_busy  = 1;
      access_start = cycle;
      access_early = !running;
      level_seen.delete();
      level_seen.push_back(model_level(access_kind, access_node, access_field));
      csr_req.valid = 1'b1;
      csr_req.write = access_now.write;
      csr_req.addr  = access_now.addr;
      csr_req.wdata = access_now.wdata;
      csr_req.strb  = 4'hF;
    end
  endtask

  task automatic csr_write(logic [19:0] addr, logic [31:0] data);
    access_queue.push_back('{write: 1, addr: addr, wdata: data});
  endtask

  task automatic csr_read(logic [19:0] addr);
    access_queue.push_back('{write: 0, addr: addr, wdata: '0});
  endtask

  task automatic csr_wait();
    while (access_queue.size() > 0 || access_busy) @(negedge clk);
  endtask

  // Blocking read of a level, returns the value and the cycle it was asked
  task automatic read_level(int node, int bucket, output longint value, output longint asked);
    csr_wait();
    csr_read(level_addr(node, bucket));
    @(negedge clk);
    asked = cycle;
    csr_wait();
    value = last_rdata;
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================

  localparam int MODE_IDLE = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_MEASURE = 2;

  int                 mode;
  event_t             planned;
  bit                 planned_valid;
  longint             planned_cycle;
  int                 charge_chance;
  int                 xcharge_chance;
  int                 xcharge_ports;
  bit                 express_follows_cap;
  longint             xcap_next           [PORTS];
  int                 hot_services        [    $];
  int                 hot_sites           [    $];
  longint             charges_sent;
  longint             xcharges_sent;
  longint             port_negative;
  longint             xcap_changes;
  logic   [PORTS-1:0] xcap_last;

  function automatic int frame_length();
    int pick;
    pick = $urandom_range(99, 0);
    if (pick < 40) return $urandom_range(128, 64);
    if (pick < 80) return $urandom_range(1518, 64);
    if (pick < 95) return $urandom_range(9216, 1519);
    return $urandom_range(16383, 9217);
  endfunction

  function automatic event_t random_charge();
    event_t entry;
    entry             = '{default: 0};
    entry.charge      = 1;
    entry.port        = $urandom_range(PORTS - 1, 0);
    entry.site        = hot_sites[$urandom_range(hot_sites.size()-1, 0)];
    entry.service     = hot_services[$urandom_range(hot_services.size()-1, 0)];
    entry.port_cir    = $urandom_range(1, 0);
    entry.site_cir    = $urandom_range(1, 0);
    entry.service_cir = $urandom_range(1, 0);
    entry.amount      = frame_length();
    return entry;
  endfunction

  // Measurement schedule, filled by the rate test
  typedef struct {
    int     level_node;
    int     port;
    int     site;
    int     service;
    int     length;
    longint next_allowed;
    longint bytes;
    bit     active;
  } flow_t;

  flow_t flows[$];
  int    flow_turn;

  // Climbs from a known deficit, watched every cycle
  typedef struct {
    int     node;
    real    bits;
    int     deficit;
    longint charged;
    longint recovered;
  } climb_t;

  climb_t climbs       [3];
  bit     climbs_armed;

  function automatic bit node_ok(int node);
    if (node < PORTS) return port_pir_ok[node];
    if (node < PORTS + SITES) return site_pir_ok[node-PORTS];
    return service_pir_ok[node-PORTS-SITES];
  endfunction

  // One flow a cycle, charged only while its bucket conforms, and looked at
  // again once the charge shows in its bit
  function automatic bit measure_charge(output event_t entry);
    entry = '{default: 0};
    for (int step = 0; step < flows.size(); step++) begin
      int index;
      index = (flow_turn + step) % flows.size();
      if (flows[index].active && cycle >= flows[index].next_allowed && node_ok(
              flows[index].level_node
          )) begin
        entry.charge              = 1;
        entry.port                = flows[index].port;
        entry.site                = flows[index].site;
        entry.service             = flows[index].service;
        entry.amount              = flows[index].length;
        flows[index].next_allowed = cycle + 3;
        flows[index].bytes += flows[index].length + overhead_at(flows[index].port, cycle);
        flow_turn = (index + 1) % flows.size();
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic drive_traffic();
    event_t entry;
    bit     last_charge;
    entry       = '{default: 0};
    last_charge = history[(cycle-1)%16].charge;
    if (planned_valid && !last_charge) begin
      entry         = planned;
      planned_valid = 0;
      planned_cycle = cycle;
    end else if (mode == MODE_RANDOM && !last_charge && $urandom_range(99, 0) < charge_chance) begin
      entry = random_charge();
    end else if (mode == MODE_MEASURE && !last_charge) begin
      void'(measure_charge(entry));
    end
    if (mode == MODE_RANDOM && $urandom_range(99, 0) < xcharge_chance) begin
      entry.xcharge = 1;
      entry.xport   = $urandom_range(xcharge_ports - 1, 0);
      entry.xamount = $urandom_range(2048, 64);

      // Like the dequeue engine, start an express frame only on a
      // conforming cap whose bit already shows the previous start
      if (express_follows_cap && (!xcap_ok[entry.xport] || cycle < xcap_next[entry.xport])) begin
        entry.xcharge = 0;
      end else if (express_follows_cap) begin
        xcap_next[entry.xport] = cycle + 2;
      end
    end

    // Lengths are driven, the model takes length plus overhead
    charge                   = '0;
    xcharge                  = '0;
    charge.valid             = entry.charge;
    charge.port              = PORT_W'(entry.port);
    charge.site              = SITE_W'(entry.site);
    charge.service           = SERVICE_W'(entry.service);
    charge.length            = LEN_W'(entry.amount);
    charge.port_committed    = entry.port_cir;
    charge.site_committed    = entry.site_cir;
    charge.service_committed = entry.service_cir;
    xcharge.valid            = entry.xcharge;
    xcharge.port             = PORT_W'(entry.xport);
    xcharge.length           = LEN_W'(entry.xamount);
    if (entry.charge) begin
      entry.amount += overhead_at(entry.port, cycle);
      charges_sent++;
    end
    if (entry.xcharge) begin
      entry.xamount += overhead_at(entry.xport, cycle);
      xcharges_sent++;
    end
    history[cycle%16] = entry;
  endtask

  // ==========================================================================
  // Cycle loop
  // ==========================================================================

  // Outputs are looked at and inputs driven at the falling edge, so a value
  // driven here belongs to the cycle that ends at the next rising edge
  always @(negedge clk) begin
    cycle <= cycle + 1;

    // Reset asked for by a test, released in this same step so that the
    // queued access lands in the first cycle out of reset
    if (reset_hold > 0) begin
      rst_n = 1'b0;
      reset_hold--;
    end else if (reset_release) begin
      rst_n         = 1'b1;
      reset_release = 0;
    end

    if (!rst_n) begin
      charge        = '0;
      xcharge       = '0;
      csr_req       = '0;
      planned_valid = 0;
      running       = 0;
      access_busy   = 0;
      access_gap    = 0;
      for (int i = 0; i < 16; i++) history[i] = '{default: 0};
      model_reset();
    end else begin
      if (!running && init_done) begin
        running     = 1;
        start_cycle = cycle;
      end
      if (running) begin
        model_step(cycle);
        ok_checks++;
        if (!ok_match()) begin
          report_ok_mismatch();
          fail("conformance bits differ from the model");
        end
        for (int port = 0; port < PORTS; port++) begin
          if (level_int[port][PIR] < 0 && level_int[NODES+port][PIR] >= 0) port_negative++;
        end
        if (xcap_ok != xcap_last) xcap_changes++;
        if (climbs_armed) begin
          for (int climb = 0; climb < 3; climb++) begin
            if (climbs[climb].charged > 0 && climbs[climb].recovered == 0 &&
                cycle > climbs[climb].charged + 3 && node_ok(
                    climbs[climb].node
                )) begin
              climbs[climb].recovered = cycle;
            end
          end
        end
        xcap_last = xcap_ok;
      end

      // Register results first, so that a charge in the cycle of done
      // sees a new overhead
      access_step();
      if (running) drive_traffic();
    end
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_shp: watchdog at cycle %0d", cycle);
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic pass_if(bit condition, string name);
    if (condition && errors == 0) begin
      checks_passed++;
      $display("tb_shp: %s passed at cycle %0d", name, cycle);
    end else begin
      fail($sformatf("%s failed", name));
    end
  endtask

  function automatic logic [31:0] rate_for(real bits_per_second);
    longint value;
    value = longint'(bits_per_second / 8.0 / CLOCK_HZ * 67108864.0);
    return value[31:0];
  endfunction

  // Reset values and decode, with errors for holes and read-only writes
  task automatic test_registers();
    int start_errors;
    start_errors = errors;
    for (int i = 0; i < 24; i++) begin
      int node;
      node = (i < 8) ? i * 2 : $urandom_range(NODES - 1, 0);
      for (int field = 0; field < 4; field++) csr_read(node_addr(node, field));
      csr_read(level_addr(node, CIR));
      csr_read(level_addr(node, PIR));
    end
    for (int port = 0; port < PORTS; port++) begin
      csr_read(xcap_addr(port, 0));
      csr_read(xcap_addr(port, 1));
      csr_read(overhead_addr(port));
      csr_read(20'h4E000 | 20'(port * 16));
    end
    csr_read(node_addr(NODES, 0));
    csr_read(20'h46008);
    csr_read(20'h47000 | 20'(PORTS * 4));
    csr_read(20'h4F000);
    csr_read(20'h48008);
    csr_read(20'h40002);
    csr_read(20'h30000);
    csr_write(level_addr(3, PIR), 32'h1234);
    csr_write(20'h4E000, 32'h1);
    csr_write(node_addr(NODES + 5, 0), 32'h5);
    csr_wait();
    pass_if(errors == start_errors, "register reset values and decode");
  endtask

  // Refresh and charge of one word at every offset within the period
  task automatic test_offsets();
    int start_errors;
    int word_service;
    int word_site;
    start_errors = errors;

    // Word 0 of service bank 0 and of site bank 0, lanes with mixed rates
    for (int lane = 0; lane < 8; lane++) begin
      csr_write(node_addr(PORTS + SITES + lane, 0), 32'($urandom_range(3 << 26, 0)));
      csr_write(node_addr(PORTS + SITES + lane, 1), 32'($urandom_range(6000, 0)));
      csr_write(node_addr(PORTS + SITES + lane, 2), lane == 7 ? 32'h0 : 32'((lane + 1) << 25));
      csr_write(node_addr(PORTS + SITES + lane, 3), 32'($urandom_range(12000, 2000)));
      csr_write(node_addr(PORTS + lane, 2), 32'((lane + 2) << 24));
      csr_write(node_addr(PORTS + lane, 3), 32'($urandom_range(12000, 2000)));
    end
    csr_wait();
    wait_cycles(80);

    for (int round = 0; round < 2; round++) begin
      for (int offset = 0; offset < SERVICE_PERIOD; offset++) begin
        // Line up with the read of service word 0 plus the offset
        while (((cycle + 1 - start_cycle) % SERVICE_PERIOD) != offset) @(negedge clk);
        for (int hit = 0; hit < 3; hit++) begin
          word_service        = (hit == 2) ? 0 : $urandom_range(7, 0);
          word_site           = $urandom_range(7, 0);
          planned             = '{default: 0};
          planned.charge      = 1;
          planned.port        = $urandom_range(PORTS - 1, 0);
          planned.site        = word_site;
          planned.service     = word_service;
          planned.site_cir    = $urandom_range(1, 0);
          planned.service_cir = $urandom_range(1, 0);
          planned.port_cir    = $urandom_range(1, 0);
          planned.amount      = $urandom_range(3000, 64);
          planned_valid       = 1;
          @(negedge clk);
          @(negedge clk);
        end
        if (offset % 8 == 0) csr_read(level_addr(PORTS + SITES + $urandom_range(7, 0), PIR));
      end
    end

    // Lane 3 held at the floor while its refreshes keep taking charges in
    for (int step = 0; step < 400; step++) begin
      planned             = '{default: 0};
      planned.charge      = 1;
      planned.port        = 0;
      planned.site        = 3;
      planned.service     = 3;
      planned.site_cir    = 1;
      planned.service_cir = 1;
      planned.amount      = 16383;
      planned_valid       = 1;
      @(negedge clk);
      @(negedge clk);
    end
    csr_read(level_addr(PORTS + SITES + 3, CIR));
    csr_wait();
    if (level_int[PORTS+SITES+3][CIR] > INT_MIN + 20000) fail("service 3 never reached the floor");
    pass_if(errors == start_errors, "same-word refresh and charge at every offset");
  endtask

  // Random commits, express starts and register traffic on hot nodes
  task automatic random_access();
    int pick;
    int node;
    pick = $urandom_range(99, 0);
    node = (pick % 2) ? PORTS + hot_sites[$urandom_range(hot_sites.size()-1, 0)] :
        PORTS + SITES + hot_services[$urandom_range(hot_services.size()-1, 0)];
    if (pick % 5 == 0) node = $urandom_range(PORTS - 1, 0);
    if (pick < 30) begin
      int value;
      case ($urandom_range(
          5, 0
      ))
        0:       value = 0;
        1:       value = 1491;
        2:       value = 32'hFFFF_FFFF;
        default: value = $urandom_range(24 << 26, 0);
      endcase
      csr_write(node_addr(node, $urandom_range(1, 0) * 2), 32'(value));
    end else if (pick < 45) begin
      csr_write(node_addr(node, $urandom_range(1, 0) * 2 + 1), 32'(($urandom_range(3, 0
                ) == 0) ? $urandom_range(1500, 0) : $urandom_range(40000, 1000)));
    end else if (pick < 50) begin
      csr_write(xcap_addr($urandom_range(PORTS - 1, 0), $urandom_range(1, 0)), $urandom_range(1, 0
                ) ? 32'($urandom_range(20 << 26, 0)) : 32'($urandom_range(30000, 100)));
    end else if (pick < 53) begin
      csr_write(overhead_addr($urandom_range(PORTS - 1, 0)), 32'($urandom_range(255, 0)));
    end else if (pick < 85) begin
      csr_read(level_addr(node, $urandom_range(1, 0)));
    end else if (pick < 90) begin
      csr_read(20'h4E000 | 20'($urandom_range(PORTS - 1, 0) * 16));
    end else if (pick < 97) begin
      csr_read(node_addr(node, $urandom_range(3, 0)));
    end else begin
      csr_write(level_addr(node, 0), 32'h77);
    end
  endtask

  task automatic test_random(int length);
    int start_errors;
    start_errors   = errors;
    charge_chance  = 70;
    xcharge_chance = 30;
    xcharge_ports  = PORTS;
    mode           = MODE_RANDOM;
    for (int step = 0; step < length; step++) begin
      if (access_queue.size() < 2) random_access();
      @(negedge clk);
    end
    mode = MODE_IDLE;
    csr_wait();
    pass_if(errors == start_errors, "random commits, express starts and rewrites");
  endtask

  // Reset in the middle of traffic, an access in the first cycle after it,
  // then traffic again from the reset values
  task automatic test_reset(int length);
    int start_errors;
    int early_before;
    start_errors   = errors;
    early_before   = early_answers;
    charge_chance  = 70;
    xcharge_chance = 30;
    xcharge_ports  = PORTS;
    mode           = MODE_RANDOM;
    for (int step = 0; step < length; step++) begin
      if (access_queue.size() < 2) random_access();
      if (step == length / 2) begin
        access_queue.delete();
        csr_read(node_addr(PORTS + 3, 2));
        reset_hold    = 3;
        reset_release = 1;
        while (reset_hold > 0 || reset_release) @(negedge clk);
        while (!running) @(negedge clk);
      end
      @(negedge clk);
    end
    mode = MODE_IDLE;
    csr_wait();
    pass_if(errors == start_errors && early_answers == early_before + 1,
            "reset in traffic and access in its first cycle");
  endtask

  // Express starts on a few ports drive the port PIR buckets below zero
  task automatic test_express(int length);
    int     start_errors;
    longint negative_before;
    longint changes_before;
    bit     waiting;
    start_errors = errors;

    // Start from full port and cap buckets
    for (int port = 0; port < 4; port++) begin
      csr_write(node_addr(port, 2), 32'hFFFF_FFFF);
      csr_write(xcap_addr(port, 0), 32'hFFFF_FFFF);
    end
    csr_wait();
    do begin
      waiting = 0;
      for (int port = 0; port < 4; port++) begin
        if (level_int[port][PIR] < 0 || level_int[NODES+port][PIR] < 0) waiting = 1;
      end
      if (waiting) @(negedge clk);
    end while (waiting);

    for (int port = 0; port < 4; port++) begin
      csr_write(node_addr(port, 2), 32'(2 << 26));
      csr_write(node_addr(port, 3), 32'd8000);
      csr_write(xcap_addr(port, 0), 32'(3 << 26));
      csr_write(xcap_addr(port, 1), 32'd6000);
    end
    csr_wait();
    negative_before     = port_negative;
    changes_before      = xcap_changes;
    charge_chance       = 20;
    xcharge_chance      = 90;
    xcharge_ports       = 4;
    express_follows_cap = 1;
    for (int port = 0; port < PORTS; port++) xcap_next[port] = 0;
    mode = MODE_RANDOM;
    for (int step = 0; step < length; step++) begin
      if (step % 97 == 0) csr_read(level_addr($urandom_range(3, 0), PIR));
      if (step % 89 == 0) csr_read(20'h4E000 | 20'($urandom_range(3, 0) * 16));
      @(negedge clk);
    end
    mode = MODE_IDLE;
    csr_wait();
    $display(
        "tb_shp: express cycles with a negative port PIR and a conforming cap %0d, cap bit changes %0d",
        port_negative - negative_before, xcap_changes - changes_before);
    pass_if(
        errors == start_errors && port_negative > negative_before && xcap_changes > changes_before,
        "express charges on the port bucket");
  endtask

  // Long-run token rates, from levels around a backlogged stretch, and from
  // the time a bucket takes to climb back from a known deficit
  task automatic test_rates(int length);
    int     start_errors;
    real    target_bits  [4];
    longint level_before [4];
    longint level_after  [4];
    longint time_before  [4];
    longint time_after   [4];
    longint bytes_before [4];
    real    measured;
    real    error_ratio;
    bit     rates_ok;
    bit     waiting;

    start_errors = errors;
    rates_ok     = 1;

    // Backlogged flows: port 3, site 100, service 500 and service 700
    target_bits  = '{100.0e9, 10.0e9, 25.0e9, 1.0e9};
    flows.delete();
    flows.push_back('{level_node: 3, port: 3, site: 200, service: 1000, length: 9000,
                    next_allowed: 0, bytes: 0, active: 1});
    flows.push_back('{level_node: PORTS + 100, port: 15, site: 100, service: 1001,
                    length: 1500, next_allowed: 0, bytes: 0, active: 1});
    flows.push_back('{level_node: PORTS + SITES + 500, port: 15, site: 201, service: 500,
                    length: 9000, next_allowed: 0, bytes: 0, active: 1});
    flows.push_back('{level_node: PORTS + SITES + 700, port: 15, site: 201, service: 700,
                    length: 512, next_allowed: 0, bytes: 0, active: 1});
    for (int flow = 0; flow < 4; flow ++) begin
      csr_write(node_addr(flows[flow].level_node, 2), rate_for(target_bits[flow]));
      csr_write(node_addr(flows[flow].level_node, 3), 32'd60000);
    end

    // Climbs: service 900 at 64 kb/s, port 5 at 10 Mb/s, site 150 at 1 Mb/s
    climbs[0] = '{node: PORTS + SITES + 900, bits: 64.0e3, deficit: 6, charged: 0, recovered: 0};
    climbs[1] = '{node: 5, bits: 10.0e6, deficit: 255, charged: 0, recovered: 0};
    climbs[2] = '{node: PORTS + 150, bits: 1.0e6, deficit: 100, charged: 0, recovered: 0};
    for (int climb = 0; climb < 3; climb++) begin
      csr_write(node_addr(climbs[climb].node, 2), 32'hFFFF_FFFF);
      csr_write(node_addr(climbs[climb].node, 3), 32'd16383);
    end
    csr_write(overhead_addr(5), 32'd255);
    csr_write(overhead_addr(14), 32'd255);
    csr_wait();
    do begin
      waiting = 0;
      for (int climb = 0; climb < 3; climb++) begin
        if (level_int[climbs[climb].node][PIR] != 16383) waiting = 1;
      end
      if (waiting) @(negedge clk);
    end while (waiting);
    for (int climb = 0; climb < 3; climb++) begin
      csr_write(node_addr(climbs[climb].node, 2), rate_for(climbs[climb].bits));
    end
    csr_wait();
    wait_cycles(200);

    // Each climb starts from a full bucket with no fraction, charged its
    // burst plus the deficit
    climbs_armed = 1;
    for (int climb = 0; climb < 3; climb++) begin
      int node;
      node = climbs[climb].node;
      planned = '{default: 0};
      planned.charge  = 1;
      planned.port    = node < PORTS ? node : 14;
      planned.site    = (node >= PORTS && node < PORTS + SITES) ? node - PORTS : 202;
      planned.service = node >= PORTS + SITES ? node - PORTS - SITES : 1002;
      planned.amount  = 16383 + climbs[climb].deficit - 255;
      planned_valid   = 1;
      while (planned_valid) @(negedge clk);
      climbs[climb].charged = planned_cycle;
      @(negedge clk);
    end

    // Warm the flows up, then take the levels around the measured stretch
    mode = MODE_MEASURE;
    wait_cycles(3000);
    for (int phase = 0; phase < 2; phase++) begin
      mode = MODE_IDLE;
      wait_cycles(8);
      for (int flow = 0; flow < 4; flow ++) begin
        if (phase == 0) begin
          read_level(flows[flow].level_node, PIR, level_before[flow], time_before[flow]);
          bytes_before[flow] = flows[flow].bytes;
        end else begin
          read_level(flows[flow].level_node, PIR, level_after[flow], time_after[flow]);
        end
      end
      mode = MODE_MEASURE;
      if (phase == 0) wait_cycles(length);
    end
    mode = MODE_IDLE;

    // Climbs that were still short keep going
    do begin
      waiting = 0;
      for (int climb = 0; climb < 3; climb++) begin
        if (climbs[climb].recovered == 0) waiting = 1;
      end
      if (waiting) @(negedge clk);
    end while (waiting);
    climbs_armed = 0;

    for (int flow = 0; flow < 4; flow ++) begin
      longint tokens;
      tokens = level_after[flow] - level_before[flow] + flows[flow].bytes - bytes_before[flow];
      measured = real'(tokens) / real'(time_after[flow] - time_before[flow]) * 8.0 * CLOCK_HZ;
      error_ratio = (measured - target_bits[flow]) / target_bits[flow];
      $display("tb_shp: node %0d target %0.6e b/s measured %0.6e b/s error %0.4f%%",
               flows[flow].level_node, target_bits[flow], measured, error_ratio * 100.0);
      if (error_ratio > 0.001 || error_ratio < -0.001) rates_ok = 0;
    end
    for (int climb = 0; climb < 3; climb++) begin
      measured = real'(climbs[climb].deficit) /
          real'(climbs[climb].recovered - climbs[climb].charged) * 8.0 * CLOCK_HZ;
      error_ratio = (measured - climbs[climb].bits) / climbs[climb].bits;
      $display("tb_shp: node %0d target %0.6e b/s measured %0.6e b/s error %0.4f%% (%0d cycles)",
               climbs[climb].node, climbs[climb].bits, measured, error_ratio * 100.0,
               climbs[climb].recovered - climbs[climb].charged);
      if (error_ratio > 0.001 || error_ratio < -0.001) rates_ok = 0;
    end
    flows.delete();
    pass_if(errors == start_errors && rates_ok, "long-run token rates within 0.1%");
  endtask

  // Idle buckets sit at their burst, and a lower burst clamps at the next
  // refresh
  task automatic test_saturation();
    int     start_errors;
    bit     levels_ok;
    longint value;
    longint asked;
    int     node;
    start_errors = errors;
    levels_ok    = 1;
    for (int step = 0; step < 12; step++) begin
      node = (step < 4) ? step : (step < 8) ? PORTS + hot_sites[step] :
                                              PORTS + SITES + hot_services[step];
      csr_write(node_addr(node, 2), 32'hFFFF_FFFF);
    end
    csr_wait();
    wait_cycles(40000);
    for (int step = 0; step < 12; step++) begin
      node = (step < 4) ? step : (step < 8) ? PORTS + hot_sites[step] :
                                              PORTS + SITES + hot_services[step];
      read_level(node, PIR, value, asked);
      if (value != burst_now[node][PIR]) begin
        levels_ok = 0;
        $display("tb_shp: node %0d level %0d, burst %0d", node, value, burst_now[node][PIR]);
      end
      csr_write(node_addr(node, 3), 32'(burst_now[node][PIR] / 3));
      csr_wait();
      wait_cycles(70);
      read_level(node, PIR, value, asked);
      if (value != burst_now[node][PIR]) begin
        levels_ok = 0;
        $display("tb_shp: node %0d level %0d after the burst fell to %0d", node, value,
                 burst_now[node][PIR]);
      end
      csr_write(node_addr(node, 2), 32'h0);
      csr_wait();
      wait_cycles(70);
      if (node_ok(node)) levels_ok = 0;
    end
    pass_if(errors == start_errors && levels_ok, "saturation at burst and burst rewrite");
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    string tests;
    int    length;
    errors              = 0;
    checks_passed       = 0;
    cycle               = 0;
    running             = 0;
    start_cycle         = 0;
    mode                = MODE_IDLE;
    access_busy         = 0;
    access_gap          = 0;
    charges_sent        = 0;
    xcharges_sent       = 0;
    port_negative       = 0;
    xcap_changes        = 0;
    xcap_last           = '1;
    ok_checks           = 0;
    level_checks        = 0;
    accesses_done       = 0;
    flow_turn           = 0;
    climbs_armed        = 0;
    planned_cycle       = 0;
    express_follows_cap = 0;
    merges              = 0;
    charge              = '0;
    xcharge             = '0;
    csr_req             = '0;
    rst_n               = 1'b0;
    reset_hold          = 0;
    reset_release       = 0;
    access_early        = 0;
    early_answers       = 0;
    access_longest      = 0;
    if (!$value$plusargs("tests=%s", tests)) tests = "all";
    if (!$value$plusargs("length=%d", length)) length = 40000;
    model_reset();

    // Hot words: all of service words 0, 1, 4 and 5, site words 0 to 3
    for (int service = 0; service < 16; service++) hot_services.push_back(service);
    for (int service = 32; service < 48; service++) hot_services.push_back(service);
    hot_services.push_back(64);
    hot_services.push_back(65);
    hot_services.push_back(200);
    hot_services.push_back(333);
    hot_services.push_back(519);
    hot_services.push_back(777);
    hot_services.push_back(801);
    hot_services.push_back(1023);
    for (int site = 0; site < 32; site++) hot_sites.push_back(site);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (!running) @(negedge clk);

    if (tests == "all" || tests == "registers") test_registers();
    if (tests == "all" || tests == "offsets") test_offsets();
    if (tests == "all" || tests == "random") test_random(length);
    if (tests == "all" || tests == "reset") test_reset(length / 4);
    if (tests == "all" || tests == "express") test_express(length / 2);
    if (tests == "all" || tests == "rates") test_rates(300000);
    if (tests == "all" || tests == "saturation") test_saturation();

    wait_cycles(10);
    $display("tb_shp: %0d cycles, %0d charges, %0d express charges, %0d accesses, %0d level reads",
             cycle, charges_sent, xcharges_sent, accesses_done, level_checks);
    $display("tb_shp: %0d charges met a refresh of their word in flight", merges);
    $display("tb_shp: longest register access %0d cycles", access_longest);
    $display("tb_shp: %0d passed, %0d failed", checks_passed, errors);
    if (errors != 0) $fatal(1, "tb_shp: %0d errors", errors);
    $finish;
  end

endmodule
