// ============================================================================
// bqt_cls_lookup.sv
// Flow, service and CoS lookup with its registers
// ============================================================================

module bqt_cls_lookup
  import bqt_pkg::PRIO_W;
  import bqt_pkg::COLOR_W;
  import bqt_pkg::QID_W;
  import bqt_pkg::PORT_W;
  import bqt_pkg::CSR_ADDR_W;
  import bqt_pkg::CSR_DATA_W;
  import bqt_pkg::COLOR_GREEN;
  import bqt_pkg::COLOR_RED;
  import bqt_pkg::COLOR_RSVD;
  import bqt_cls_pkg::*;
#(
    parameter bqt_cls_cfg_t CFG       = BQT_CLS_CFG_FULL,
    parameter type          parsed_t  = bqt_cls_parsed_t,
    parameter type          class_t   = bqt_cls_class_t,
    parameter type          csr_req_t = bqt_pkg::bqt_csr_req_t,
    parameter type          csr_rsp_t = bqt_pkg::bqt_csr_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Frames
    input  parsed_t parsed,
    output class_t  classified,

    // Register access
    input  csr_req_t csr_req,
    output csr_rsp_t csr_rsp
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned SERVICES = CFG.services;
  localparam int unsigned SETS = CFG.flow_sets;
  localparam int unsigned ENTRIES = cfg_flow_entries(CFG);
  localparam int unsigned COS_WORDS = CFG.cos_maps * COS_ENTRIES;
  localparam int unsigned PORT_INDEX_W = index_w(PORTS);
  localparam int unsigned SERVICE_INDEX_W = index_w(SERVICES);
  localparam int unsigned MAP_INDEX_W = index_w(CFG.cos_maps);
  localparam int unsigned SET_INDEX_W = index_w(SETS);
  localparam int unsigned COS_ADDR_W = index_w(COS_WORDS);

  localparam int unsigned SWEEP_WORDS = (SETS > SERVICES) ?
      ((SETS > COS_WORDS) ? SETS : COS_WORDS) : ((SERVICES > COS_WORDS) ? SERVICES : COS_WORDS);
  localparam int unsigned SWEEP_W = index_w(SWEEP_WORDS);

  localparam int unsigned DSCP_CODES = 2 ** DSCP_W;
  localparam int unsigned DSCP_PER_WORD = 8;

  localparam logic [SET_W-1:0] CRC_POLY = SET_W'('h233);

  // ==========================================================================
  // Table formats
  // ==========================================================================

  typedef struct packed {
    logic                       valid;
    logic [KEY_W-1:0]           key;
    logic [SERVICE_INDEX_W-1:0] service;
  } flow_entry_t;

  localparam int unsigned ENTRY_BITS = $bits(flow_entry_t);
  localparam int unsigned ROW_BITS = WAYS * ENTRY_BITS;

  typedef flow_entry_t [WAYS-1:0] flow_row_t;

  typedef struct packed {
    logic [PTP_TYPES-1:0]   ptp_mask;
    logic [PORT_W-1:0]      express_port;
    logic [CLASS_W-1:0]     default_class;
    logic                   red_drop;
    logic                   color_aware;
    logic [MAP_INDEX_W-1:0] cos_map;
    bqt_cls_trust_e         trust;
    logic                   enable;
  } service_t;

  localparam int unsigned SERVICE_BITS = $bits(service_t);

  typedef struct packed {
    logic [COLOR_W-1:0] color;
    logic [CLASS_W-1:0] class_id;
  } cos_t;

  localparam int unsigned COS_BITS = $bits(cos_t);

  typedef struct packed {
    logic [SERVICE_INDEX_W-1:0] default_service;
    logic [PRIO_W-1:0]          default_prio;
    logic                       pfc_dscp;
    logic                       miss_drop;
    bqt_cls_key_mode_e          key_mode;
  } port_ctrl_t;

  // Register bit positions of PORT_CTRL and FLOW_KEY
  localparam int unsigned CTRL_MODE_LSB = 0;
  localparam int unsigned CTRL_MISS_BIT = 2;
  localparam int unsigned CTRL_PFC_BIT = 3;
  localparam int unsigned CTRL_PRIO_LSB = 4;
  localparam int unsigned CTRL_SERVICE_LSB = 16;
  localparam int unsigned FLOW_VALID_BIT = 31;

  // The service table keeps the low bits of cos_map, so the fields above it
  // sit lower than in SERVICE
  localparam int unsigned SVC_MAP_LSB = 3;
  localparam int unsigned SVC_HIGH_W = SERVICE_BITS - SVC_MAP_LSB - MAP_INDEX_W;

  // The set index is the low bits of the CRC, so the table must be a power
  // of two no larger than the CRC's range.
  if (SETS == 0 || (SETS & (SETS - 1)) != 0 || SETS > 2 ** SET_W) begin : g_bad_sets
    $error("bqt_cls_lookup: flow_sets %0d is not a power of two up to %0d", SETS, 2 ** SET_W);
  end

  // Ports, services and CoS maps are named by the low bits of their fields,
  // so each table must be a power of two that its field can name.
  function automatic bit fits_field(int unsigned entries, int unsigned field_w);
    return entries > 1 && (entries & (entries - 1)) == 0 && entries <= 2 ** field_w;
  endfunction

  localparam bit PORTS_FIT = fits_field(PORTS, PORT_W);
  localparam bit SERVICES_FIT = fits_field(SERVICES, SERVICE_W);
  localparam bit MAPS_FIT = fits_field(CFG.cos_maps, COS_MAP_W);

  if (!PORTS_FIT || !SERVICES_FIT || !MAPS_FIT) begin : g_bad_index
    $error("bqt_cls_lookup: ports, services or cos_maps not a power of two in its field");
  end

  // ==========================================================================
  // Key hash
  // ==========================================================================

  // CRC-10, register cleared, key fed from its top bit, no final XOR
  function automatic logic [SET_W-1:0] key_hash(logic [KEY_W-1:0] key);
    logic [SET_W-1:0] crc;
    logic             feedback;
    crc = '0;
    for (int i = KEY_W - 1; i >= 0; i--) begin
      feedback = crc[SET_W-1] ^ key[i];
      crc      = {crc[SET_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
    return crc;
  endfunction

  // ==========================================================================
  // Port settings in flops
  // ==========================================================================

  port_ctrl_t [PORTS-1:0]                             port_ctrl;
  logic       [PORTS-1:0][DSCP_CODES-1:0][PRIO_W-1:0] port_dscp;

  // ==========================================================================
  // Pipeline contents
  // ==========================================================================

  // Cycle of each step, counted from the cycle the parsed fields arrive
  localparam int unsigned STAGES = LOOKUP_LATENCY - 1;
  localparam int unsigned AT_FLOW_READ = 1;
  localparam int unsigned AT_COMPARE = 3;
  localparam int unsigned AT_SERVICE_READ = 4;
  localparam int unsigned AT_RESOLVE = 6;
  localparam int unsigned AT_FINISH = 8;

  typedef enum logic {
    SOURCE_DEFAULT,
    SOURCE_MAP
  } source_e;

  typedef struct packed {
    bqt_cls_frame_t             frame;
    bqt_cls_fields_t            fields;
    logic [KEY_W-1:0]           key;
    logic [SET_W-1:0]           hash;
    logic                       miss_drop;
    logic [SERVICE_INDEX_W-1:0] default_service;
    logic [PRIO_W-1:0]          prio;
    logic                       miss;
    logic [SERVICE_INDEX_W-1:0] service;
    logic [COS_ADDR_W-1:0]      cos_addr;
    logic                       enable;
    logic                       color_aware;
    logic                       red_drop;
    logic [CLASS_W-1:0]         default_class;
    logic                       express;
    logic [PORT_W-1:0]          express_port;
    source_e                    source;
  } work_t;

  logic      [        STAGES:1] stage_valid;
  work_t     [        STAGES:1] stage;
  work_t     [        STAGES:1] stage_next;
  work_t                        arrival;

  // Registered outputs of the three tables, one cycle after each read
  flow_row_t                    flow_row_q;
  service_t                     service_q;
  cos_t                         cos_q;

  // ==========================================================================
  // Arrival: port registers, key and hash
  // ==========================================================================

  logic      [       SET_W-1:0] outer_hash;
  logic      [       SET_W-1:0] inner_hash;
  logic      [PORT_INDEX_W-1:0] arrival_port;

  // The key and tuser carry the whole port, the port tables its low bits
  assign arrival_port = PORT_INDEX_W'(parsed.frame.port);

  assign outer_hash = parsed.fields.outer_tag ? key_hash(
      {(KEY_MODE_W + PORT_W)'(0), parsed.fields.outer_vid, VID_W'(0)}
  ) : '0;
  assign inner_hash = parsed.fields.inner_tag ? key_hash(
      {(KEY_MODE_W + PORT_W + VID_W)'(0), parsed.fields.inner_vid}
  ) : '0;

  always_comb begin
    logic              [PORT_W-1:0] port;
    port_ctrl_t                     ctrl;
    logic              [PRIO_W-1:0] dscp_prio;
    bqt_cls_key_mode_e              mode;
    logic              [ VID_W-1:0] outer_vid;
    logic              [ VID_W-1:0] inner_vid;

    port = parsed.frame.port;
    ctrl = port_ctrl[arrival_port];
    dscp_prio = port_dscp[arrival_port][parsed.fields.dscp];

    // Mode 3 keys and behaves as mode 2
    mode = (ctrl.key_mode == KEY_RESERVED) ? KEY_OUTER_INNER : ctrl.key_mode;
    outer_vid = (mode != KEY_PORT && parsed.fields.outer_tag) ? parsed.fields.outer_vid : '0;
    inner_vid = (mode == KEY_OUTER_INNER && parsed.fields.inner_tag) ? parsed.fields.inner_vid : '0;

    arrival = '0;
    arrival.frame = parsed.frame;
    arrival.fields = parsed.fields;
    arrival.key = {mode, port, outer_vid, inner_vid};

    // The CRC is linear, so the VID terms are hashed before the port's mode
    // is known and only then selected, which keeps the port register mux out
    // of the XOR trees.
    arrival.hash = key_hash({mode, port, (2 * VID_W)'(0)});
    if (mode != KEY_PORT) arrival.hash ^= outer_hash;
    if (mode == KEY_OUTER_INNER) arrival.hash ^= inner_hash;
    arrival.miss_drop = ctrl.miss_drop;
    arrival.default_service = ctrl.default_service;

    // PFC priority by the port's rule
    if (ctrl.pfc_dscp) begin
      arrival.prio = (parsed.fields.ipv4 || parsed.fields.ipv6) ? dscp_prio : ctrl.default_prio;
    end else begin
      arrival.prio = parsed.fields.outer_tag ? parsed.fields.outer_pcp : ctrl.default_prio;
    end
  end

  // ==========================================================================
  // Stages
  // ==========================================================================

  always_comb begin
    stage_next[1] = arrival;
    for (int s = 2; s <= STAGES; s++) begin
      stage_next[s] = stage[s-1];
    end

    // Way compare, the lowest valid match wins, else the port default
    begin : b_compare
      work_t work;
      logic  hit;
      work         = stage[AT_COMPARE];
      hit          = 1'b0;
      work.service = work.default_service;
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (flow_row_q[w].valid && flow_row_q[w].key == work.key) begin
          hit          = 1'b1;
          work.service = flow_row_q[w].service;
        end
      end
      work.miss                = !hit;
      stage_next[AT_COMPARE+1] = work;
    end

    // Service record, then trust with its fallbacks and the CoS entry
    begin : b_resolve
      work_t                     work;
      service_t                  record;
      logic                      ip;
      logic     [COS_ADDR_W-1:0] pcp_entry;
      logic     [COS_ADDR_W-1:0] dscp_entry;
      logic     [COS_ADDR_W-1:0] tc_entry;
      logic     [COS_ADDR_W-1:0] entry;
      work               = stage[AT_RESOLVE];
      record             = service_q;
      ip                 = work.fields.ipv4 || work.fields.ipv6;
      pcp_entry          = COS_ADDR_W'({work.fields.outer_pcp, work.fields.outer_dei});
      dscp_entry         = COS_ADDR_W'(COS_DSCP_BASE) + COS_ADDR_W'(work.fields.dscp);
      tc_entry           = COS_ADDR_W'(COS_TC_BASE) + COS_ADDR_W'(work.fields.mpls_tc);

      work.enable        = record.enable;
      work.color_aware   = record.color_aware;
      work.red_drop      = record.red_drop;
      work.default_class = record.default_class;
      work.express_port  = record.express_port;
      work.express       = work.fields.ptp && record.ptp_mask[work.fields.ptp_type];

      work.source        = SOURCE_DEFAULT;
      entry              = pcp_entry;
      unique case (record.trust)
        TRUST_PCP: begin
          if (work.fields.outer_tag) work.source = SOURCE_MAP;
        end
        TRUST_DSCP: begin
          if (ip) begin
            work.source = SOURCE_MAP;
            entry       = dscp_entry;
          end else if (work.fields.outer_tag) begin
            work.source = SOURCE_MAP;
          end
        end
        TRUST_MPLS: begin
          if (work.fields.mpls) begin
            work.source = SOURCE_MAP;
            entry       = tc_entry;
          end else if (ip) begin
            work.source = SOURCE_MAP;
            entry       = dscp_entry;
          end else if (work.fields.outer_tag) begin
            work.source = SOURCE_MAP;
          end
        end
        default: ;
      endcase

      work.cos_addr = '0;
      if (work.source == SOURCE_MAP) begin
        work.cos_addr = COS_ADDR_W'(record.cos_map) * COS_ADDR_W'(COS_ENTRIES) + entry;
      end
      stage_next[AT_RESOLVE+1] = work;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], parsed.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (parsed.valid) begin
      stage[1] <= stage_next[1];
    end
    for (int s = 2; s <= STAGES; s++) begin
      if (stage_valid[s-1]) begin
        stage[s] <= stage_next[s];
      end
    end
  end

  // Table reads of the lookup, each at most every other cycle
  logic                       flow_lookup;
  logic [    SET_INDEX_W-1:0] flow_lookup_addr;
  logic                       service_lookup;
  logic [SERVICE_INDEX_W-1:0] service_lookup_addr;
  logic                       cos_lookup;
  logic [     COS_ADDR_W-1:0] cos_lookup_addr;

  assign flow_lookup = stage_valid[AT_FLOW_READ];
  assign flow_lookup_addr = SET_INDEX_W'(stage[AT_FLOW_READ].hash);
  assign service_lookup = stage_valid[AT_SERVICE_READ];
  assign service_lookup_addr = stage[AT_SERVICE_READ].service;
  assign cos_lookup = stage_valid[AT_RESOLVE] && stage_next[AT_RESOLVE+1].source == SOURCE_MAP;
  assign cos_lookup_addr = stage_next[AT_RESOLVE+1].cos_addr;

  // ==========================================================================
  // Result
  // ==========================================================================

  class_t classified_next;
  class_t classified_q;
  logic   classified_valid;

  // The last stage reads only the fields of the result
  /* verilator lint_off UNUSEDSIGNAL */
  work_t  finish;
  /* verilator lint_on UNUSEDSIGNAL */

  assign finish = stage[AT_FINISH];

  always_comb begin
    logic [CLASS_W-1:0] class_id;
    logic [COLOR_W-1:0] color;
    class_id = '0;
    color    = COLOR_GREEN;
    unique case (finish.source)
      SOURCE_DEFAULT: class_id = finish.default_class;
      SOURCE_MAP: begin
        class_id = cos_q.class_id;
        color    = (cos_q.color == COLOR_RSVD) ? COLOR_RED : cos_q.color;
      end
    endcase

    classified_next             = '0;
    classified_next.frame       = finish.frame;
    classified_next.miss_drop   = finish.miss && finish.miss_drop;
    classified_next.service_off = !finish.enable;
    classified_next.service     = SERVICE_W'(finish.service);
    classified_next.class_id    = class_id;
    classified_next.prio        = finish.prio;
    classified_next.color_aware = finish.color_aware;
    classified_next.red_drop    = finish.red_drop;
    classified_next.express     = finish.express;
    if (finish.express) begin
      classified_next.qid   = QID_W'(SERVICES * CLASSES) + QID_W'(finish.express_port);
      classified_next.color = COLOR_GREEN;
    end else begin
      classified_next.qid   = QID_W'({finish.service, class_id});
      classified_next.color = color;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      classified_valid <= 1'b0;
    end else begin
      classified_valid <= stage_valid[AT_FINISH];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[AT_FINISH]) begin
      classified_q <= classified_next;
    end
  end

  always_comb begin
    classified       = classified_q;
    classified.valid = classified_valid;
  end

  // ==========================================================================
  // Register decode
  // ==========================================================================

  typedef enum logic [2:0] {
    SEL_NONE,
    SEL_CTRL,
    SEL_DSCP,
    SEL_COS,
    SEL_SERVICE,
    SEL_FLOW_SERVICE,
    SEL_FLOW_KEY
  } select_e;

  localparam int unsigned OFFSET_W = 16;
  localparam int unsigned TABLE_INDEX_W = 12;

  logic    [     OFFSET_W-1:0] offset;
  logic                        in_window;
  select_e                     sel;
  logic    [TABLE_INDEX_W-1:0] table_index;
  logic                        unused_strb;

  // Byte strobes are ignored because every write writes the whole word
  assign unused_strb = ^csr_req.strb;
  assign offset = csr_req.addr[OFFSET_W-1:0];
  assign in_window   = csr_req.addr[CSR_ADDR_W-1:OFFSET_W] == CLS_WIN_LOOKUP
      && offset[1:0] == 2'b00 && init_done;

  // Every base is aligned to its block, so the indices are bit fields
  always_comb begin
    sel         = SEL_NONE;
    table_index = '0;
    if (in_window) begin
      if (offset[15:10] == CLS_PORT_CTRL[15:10]) begin
        table_index = TABLE_INDEX_W'(offset[9:2]);
        if (int'(offset[9:2]) < PORTS) sel = SEL_CTRL;
      end else if (offset[15:10] == CLS_PORT_DSCP[15:10]) begin
        table_index = TABLE_INDEX_W'(offset[9:2]);
        if (int'(offset[9:5]) < PORTS) sel = SEL_DSCP;
      end else if (offset[15:13] == CLS_COS_BASE[15:13]) begin
        table_index = TABLE_INDEX_W'(offset[12:2]);
        if (int'(offset[12:2]) < COS_WORDS) sel = SEL_COS;
      end else if (offset[15:13] == CLS_SVC_BASE[15:13]) begin
        table_index = TABLE_INDEX_W'(offset[12:2]);
        if (int'(offset[12:2]) < SERVICES) sel = SEL_SERVICE;
      end else if (offset[15] == CLS_FLOW_BASE[15]) begin
        table_index = offset[14:3];
        if (int'(offset[14:3]) < ENTRIES) sel = offset[2] ? SEL_FLOW_KEY : SEL_FLOW_SERVICE;
      end
    end
  end

  // ==========================================================================
  // Register access sequence
  // ==========================================================================

  typedef enum logic [1:0] {
    CSR_IDLE,
    CSR_ACCESS,
    CSR_FETCH,
    CSR_ANSWER
  } csr_state_e;

  csr_state_e                       csr_state;
  select_e                          sel_q;
  logic                             write_q;
  logic       [     CSR_DATA_W-1:0] wdata_q;
  logic       [  TABLE_INDEX_W-1:0] index_q;
  logic                             done_q;
  logic                             error_q;
  logic       [     CSR_DATA_W-1:0] rdata_q;
  logic       [SERVICE_INDEX_W-1:0] staged_service;

  logic                             start;
  logic                             table_free;
  logic                             table_access;
  logic       [   PORT_INDEX_W-1:0] ctrl_port;
  logic       [   PORT_INDEX_W-1:0] dscp_port;
  logic       [                2:0] dscp_word;
  logic       [    SET_INDEX_W-1:0] csr_set;
  logic       [          WAY_W-1:0] csr_way;
  logic       [     COS_ADDR_W-1:0] csr_cos;
  logic       [SERVICE_INDEX_W-1:0] csr_service;

  assign start       = csr_state == CSR_IDLE && csr_req.valid && !done_q;
  assign ctrl_port   = PORT_INDEX_W'(index_q);
  assign dscp_port   = PORT_INDEX_W'(index_q[TABLE_INDEX_W-1:3]);
  assign dscp_word   = index_q[2:0];
  assign csr_set     = SET_INDEX_W'(index_q[TABLE_INDEX_W-1:WAY_W]);
  assign csr_way     = index_q[WAY_W-1:0];
  assign csr_cos     = COS_ADDR_W'(index_q);
  assign csr_service = SERVICE_INDEX_W'(index_q);

  // A table is free in every cycle that its lookup read leaves
  always_comb begin
    unique case (sel_q)
      SEL_COS:                        table_free = !stage_valid[AT_RESOLVE];
      SEL_SERVICE:                    table_free = !stage_valid[AT_SERVICE_READ];
      SEL_FLOW_SERVICE, SEL_FLOW_KEY: table_free = !stage_valid[AT_FLOW_READ];
      default:                        table_free = 1'b0;
    endcase
  end

  // Flow service writes only stage, so they never reach the table
  assign table_access = csr_state == CSR_ACCESS && table_free
      && !(sel_q == SEL_FLOW_SERVICE && write_q);

  logic [CSR_DATA_W-1:0] flop_rdata;
  logic [CSR_DATA_W-1:0] table_rdata;

  always_comb begin
    port_ctrl_t ctrl;
    ctrl       = port_ctrl[ctrl_port];
    flop_rdata = '0;
    if (sel_q == SEL_CTRL) begin
      flop_rdata[CTRL_MODE_LSB+:KEY_MODE_W]         = ctrl.key_mode;
      flop_rdata[CTRL_MISS_BIT]                     = ctrl.miss_drop;
      flop_rdata[CTRL_PFC_BIT]                      = ctrl.pfc_dscp;
      flop_rdata[CTRL_PRIO_LSB+:PRIO_W]             = ctrl.default_prio;
      flop_rdata[CTRL_SERVICE_LSB+:SERVICE_INDEX_W] = ctrl.default_service;
    end else if (sel_q == SEL_DSCP) begin
      for (int i = 0; i < DSCP_PER_WORD; i++) begin
        flop_rdata[4*i+:PRIO_W] = port_dscp[dscp_port][{dscp_word, 3'(i)}];
      end
    end
  end

  always_comb begin
    flow_entry_t entry;
    entry       = flow_row_q[csr_way];
    table_rdata = '0;
    unique case (sel_q)
      SEL_COS:          table_rdata = CSR_DATA_W'(cos_q);
      SEL_SERVICE: begin
        table_rdata[CSR_DATA_W-1-:SVC_HIGH_W] = service_q[SERVICE_BITS-1-:SVC_HIGH_W];
        table_rdata[SVC_MAP_LSB+:MAP_INDEX_W] = service_q.cos_map;
        table_rdata[SVC_MAP_LSB-1:0]          = service_q[SVC_MAP_LSB-1:0];
      end
      SEL_FLOW_SERVICE: table_rdata = CSR_DATA_W'(entry.service);
      SEL_FLOW_KEY: begin
        table_rdata[FLOW_VALID_BIT] = entry.valid;
        table_rdata[KEY_W-1:0]      = entry.key;
      end
      default:          ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_state      <= CSR_IDLE;
      sel_q          <= SEL_NONE;
      write_q        <= 1'b0;
      wdata_q        <= '0;
      index_q        <= '0;
      done_q         <= 1'b0;
      error_q        <= 1'b0;
      rdata_q        <= '0;
      staged_service <= '0;
    end else begin
      done_q <= 1'b0;
      unique case (csr_state)
        CSR_IDLE: begin
          if (start) begin
            sel_q     <= sel;
            write_q   <= csr_req.write;
            wdata_q   <= csr_req.wdata;
            index_q   <= table_index;
            csr_state <= CSR_ACCESS;
          end
        end
        CSR_ACCESS: begin
          unique case (sel_q)
            SEL_NONE, SEL_CTRL, SEL_DSCP: begin
              done_q    <= 1'b1;
              error_q   <= sel_q == SEL_NONE;
              rdata_q   <= write_q ? '0 : flop_rdata;
              csr_state <= CSR_IDLE;
            end
            default: begin
              if (sel_q == SEL_FLOW_SERVICE && write_q) begin
                staged_service <= wdata_q[SERVICE_INDEX_W-1:0];
              end
              if (table_free || (sel_q == SEL_FLOW_SERVICE && write_q)) begin
                done_q    <= write_q;
                error_q   <= 1'b0;
                rdata_q   <= '0;
                csr_state <= write_q ? CSR_IDLE : CSR_FETCH;
              end
            end
          endcase
        end
        CSR_FETCH: begin
          csr_state <= CSR_ANSWER;
        end
        default: begin
          done_q    <= 1'b1;
          error_q   <= 1'b0;
          rdata_q   <= table_rdata;
          csr_state <= CSR_IDLE;
        end
      endcase
    end
  end

  always_comb begin
    csr_rsp       = '0;
    csr_rsp.done  = done_q;
    csr_rsp.error = error_q;
    csr_rsp.rdata = rdata_q;
  end

  // ==========================================================================
  // Port setting writes
  // ==========================================================================

  logic flop_write;

  assign flop_write = csr_state == CSR_ACCESS && write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ctrl <= '0;
      port_dscp <= '0;
    end else if (flop_write && sel_q == SEL_CTRL) begin
      port_ctrl[ctrl_port].key_mode <= bqt_cls_key_mode_e'(wdata_q[CTRL_MODE_LSB+:KEY_MODE_W]);
      port_ctrl[ctrl_port].miss_drop <= wdata_q[CTRL_MISS_BIT];
      port_ctrl[ctrl_port].pfc_dscp <= wdata_q[CTRL_PFC_BIT];
      port_ctrl[ctrl_port].default_prio <= wdata_q[CTRL_PRIO_LSB+:PRIO_W];
      port_ctrl[ctrl_port].default_service <= wdata_q[CTRL_SERVICE_LSB+:SERVICE_INDEX_W];
    end else if (flop_write && sel_q == SEL_DSCP) begin
      for (int i = 0; i < DSCP_PER_WORD; i++) begin
        port_dscp[dscp_port][{dscp_word, 3'(i)}] <= wdata_q[4*i+:PRIO_W];
      end
    end
  end

  // ==========================================================================
  // Post-reset sweep
  // ==========================================================================

  logic [SWEEP_W-1:0] sweep_count;
  logic               sweeping;

  assign sweeping = !init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_count <= '0;
      init_done   <= 1'b0;
    end else if (sweeping) begin
      sweep_count <= sweep_count + 1'b1;
      if (sweep_count == SWEEP_W'(SWEEP_WORDS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Tables
  // ==========================================================================

  logic csr_read;
  logic csr_write;

  assign csr_read  = table_access && !write_q;
  assign csr_write = table_access && write_q;

  // Flow table, four ways a row, one way written under the mask
  flow_entry_t flow_new;
  flow_row_t   flow_wdata;
  service_t    service_new;

  assign flow_new = '{
          valid: wdata_q[FLOW_VALID_BIT],
          key: wdata_q[KEY_W-1:0],
          service: staged_service
      };
  assign flow_wdata = {WAYS{flow_new}};

  assign service_new = {
    wdata_q[CSR_DATA_W-1-:SVC_HIGH_W], wdata_q[SVC_MAP_LSB+:MAP_INDEX_W], wdata_q[SVC_MAP_LSB-1:0]
  };

  bqt_cls_lookup_table #(
      .DEPTH  (SETS),
      .WIDTH  (ROW_BITS),
      .SWEEP_W(SWEEP_W)
  ) u_flow (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_read (flow_lookup),
      .lookup_addr (flow_lookup_addr),
      .access_read (csr_read && sel_q inside {SEL_FLOW_SERVICE, SEL_FLOW_KEY}),
      .access_write(csr_write && sel_q == SEL_FLOW_KEY),
      .access_addr (csr_set),
      .access_wdata(flow_wdata),
      .access_wmask(ROW_BITS'({ENTRY_BITS{1'b1}}) << (ENTRY_BITS * int'(csr_way))),
      .sweep       (sweeping),
      .sweep_addr  (sweep_count),
      .rdata_q     (flow_row_q)
  );

  bqt_cls_lookup_table #(
      .DEPTH  (SERVICES),
      .WIDTH  (SERVICE_BITS),
      .SWEEP_W(SWEEP_W)
  ) u_service (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_read (service_lookup),
      .lookup_addr (service_lookup_addr),
      .access_read (csr_read && sel_q == SEL_SERVICE),
      .access_write(csr_write && sel_q == SEL_SERVICE),
      .access_addr (csr_service),
      .access_wdata(service_new),
      .access_wmask('1),
      .sweep       (sweeping),
      .sweep_addr  (sweep_count),
      .rdata_q     (service_q)
  );

  // CoS maps, 128 entries a map
  bqt_cls_lookup_table #(
      .DEPTH  (COS_WORDS),
      .WIDTH  (COS_BITS),
      .SWEEP_W(SWEEP_W)
  ) u_cos (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_read (cos_lookup),
      .lookup_addr (cos_lookup_addr),
      .access_read (csr_read && sel_q == SEL_COS),
      .access_write(csr_write && sel_q == SEL_COS),
      .access_addr (csr_cos),
      .access_wdata(wdata_q[COS_BITS-1:0]),
      .access_wmask('1),
      .sweep       (sweeping),
      .sweep_addr  (sweep_count),
      .rdata_q     (cos_q)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [2:0] csr_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_wait <= '0;
    end else if (csr_state == CSR_IDLE) begin
      csr_wait <= '0;
    end else if (csr_wait != '1) begin
      csr_wait <= csr_wait + 1'b1;
    end
  end

  bqt_cls_lookup_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) parsed.valid |=> !parsed.valid)
  else $error("bqt_cls_lookup: frames in consecutive cycles");

  bqt_cls_lookup_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) parsed.valid |-> init_done)
  else $error("bqt_cls_lookup: frame before the tables are cleared");

  bqt_cls_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      parsed.valid |-> ##LOOKUP_LATENCY classified.valid)
  else $error("bqt_cls_lookup: result not out %0d cycles after the fields", LOOKUP_LATENCY);

  bqt_cls_lookup_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) classified.valid |-> $past(
      parsed.valid, LOOKUP_LATENCY
  ))
  else $error("bqt_cls_lookup: result without a frame");

  bqt_cls_lookup_frame_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      classified.valid |-> classified.frame == $past(
      parsed.frame, LOOKUP_LATENCY
  ))
  else $error("bqt_cls_lookup: frame record changed on the way");

  bqt_cls_lookup_csr_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rsp.done |=> !csr_rsp.done)
  else $error("bqt_cls_lookup: done held for two cycles");

  bqt_cls_lookup_csr_done_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rsp.done |-> csr_req.valid)
  else $error("bqt_cls_lookup: answer without a request");

  bqt_cls_lookup_csr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_req.valid && !csr_rsp.done |=> csr_req.valid && $stable(
      csr_req
  ))
  else $error("bqt_cls_lookup: request changed before its answer");

  bqt_cls_lookup_csr_bound :
  assert property (@(posedge clk) disable iff (!rst_n) csr_wait <= 3'd4)
  else $error("bqt_cls_lookup: answer later than five cycles after the request");

  // Every index is a field's low bits, so in range by construction
  bqt_cls_lookup_port_range :
  assert property (@(posedge clk) disable iff (!rst_n) parsed.valid |-> int'(arrival_port) < PORTS)
  else $error("bqt_cls_lookup: port index %0d beyond %0d", arrival_port, PORTS);

  bqt_cls_lookup_service_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      service_lookup |-> int'(service_lookup_addr) < SERVICES)
  else $error("bqt_cls_lookup: service %0d beyond %0d", service_lookup_addr, SERVICES);

  bqt_cls_lookup_cos_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cos_lookup |-> int'(cos_lookup_addr) < COS_WORDS)
  else $error("bqt_cls_lookup: CoS word %0d beyond %0d", cos_lookup_addr, COS_WORDS);

  bqt_cls_lookup_result_service :
  assert property (@(posedge clk) disable iff (!rst_n)
      classified.valid |-> int'(classified.service) < SERVICES)
  else $error("bqt_cls_lookup: result service %0d beyond %0d", classified.service, SERVICES);
`endif

endmodule
