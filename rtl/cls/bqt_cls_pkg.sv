// ============================================================================
// bqt_cls_pkg.sv
// Classifier widths, configuration and inter-unit structs
// ============================================================================

package bqt_cls_pkg;

  import bqt_pkg::DATA_W;
  import bqt_pkg::KEEP_W;
  import bqt_pkg::TS_W;
  import bqt_pkg::COLOR_W;
  import bqt_pkg::PRIO_W;
  import bqt_pkg::PORT_W;
  import bqt_pkg::QID_W;
  import bqt_pkg::TUSER_IN_W;
  import bqt_pkg::CSR_ADDR_W;
  import bqt_pkg::CSR_DATA_W;

  // ==========================================================================
  // Field widths at full size
  // ==========================================================================

  localparam int unsigned HDR_BYTES     = 128;
  localparam int unsigned HDR_W         = HDR_BYTES * 8;
  localparam int unsigned LEN_W         = 14;
  localparam int unsigned BEATS_W       = 8;
  localparam int unsigned LAST_BYTES_W  = 7;
  localparam int unsigned TIME_W        = 20;
  localparam int unsigned SERVICE_W     = 10;
  localparam int unsigned CLASS_W       = 3;
  localparam int unsigned CLASSES       = 8;
  localparam int unsigned POLICER_W     = SERVICE_W + CLASS_W;
  localparam int unsigned PROFILE_W     = 8;
  localparam int unsigned COS_MAP_W     = 4;
  localparam int unsigned COS_INDEX_W   = 7;
  localparam int unsigned VID_W         = 12;
  localparam int unsigned KEY_MODE_W    = 2;
  localparam int unsigned KEY_W         = KEY_MODE_W + PORT_W + 2 * VID_W;
  localparam int unsigned SET_W         = 10;
  localparam int unsigned WAYS          = 4;
  localparam int unsigned WAY_W         = 2;
  localparam int unsigned DSCP_W        = 6;
  localparam int unsigned PTP_TYPE_W    = 4;
  localparam int unsigned PTP_TYPES     = 16;
  localparam int unsigned REASON_W      = 3;
  localparam int unsigned RATE_W        = 32;
  localparam int unsigned RATE_FRAC_W   = 26;
  localparam int unsigned BURST_W       = 21;
  localparam int unsigned TOKEN_W       = BURST_W + RATE_FRAC_W;
  localparam int unsigned ADJUST_W      = 8;
  localparam int unsigned CLS_TUSER_W   = 1 + TS_W + PORT_W;

  // Fixed pipeline latencies from a valid input to its valid output. The
  // policer bounds its sweep stamps with their sum, so each unit holds its
  // own to exactly this count.
  localparam int unsigned HDR_LATENCY    = 1;
  localparam int unsigned PARSE_LATENCY  = 3;
  localparam int unsigned LOOKUP_LATENCY = 9;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned ports;
    int unsigned services;
    int unsigned flow_sets;
    int unsigned profiles;
    int unsigned cos_maps;
    int unsigned buffer_beats;
    int unsigned records;
    int unsigned max_frame_bytes;
  } bqt_cls_cfg_t;

  localparam bqt_cls_cfg_t BQT_CLS_CFG_FULL = '{
      ports:           16,
      services:        1024,
      flow_sets:       1024,
      profiles:        256,
      cos_maps:        16,
      buffer_beats:    256,
      records:         128,
      max_frame_bytes: 9216
  };

  // Proofs, unit tests and layout
  localparam bqt_cls_cfg_t BQT_CLS_CFG_SMALL = '{
      ports:           4,
      services:        16,
      flow_sets:       16,
      profiles:        8,
      cos_maps:        4,
      buffer_beats:    64,
      records:         16,
      max_frame_bytes: 2048
  };

  function automatic int unsigned cfg_policers(bqt_cls_cfg_t cfg);
    return cfg.services * CLASSES;
  endfunction

  function automatic int unsigned cfg_flow_entries(bqt_cls_cfg_t cfg);
    return cfg.flow_sets * WAYS;
  endfunction

  function automatic int unsigned cfg_max_beats(bqt_cls_cfg_t cfg);
    return (cfg.max_frame_bytes + KEEP_W - 1) / KEEP_W;
  endfunction

  // Index width of a table of the given size, at least one bit
  function automatic int unsigned index_w(int unsigned entries);
    return (entries > 1) ? $clog2(entries) : 1;
  endfunction

  // Frame buffer address a number of beats further around the ring. Both the
  // address and the step are below cfg.buffer_beats.
  function automatic logic [BEATS_W-1:0] buffer_add(bqt_cls_cfg_t cfg, logic [BEATS_W-1:0] addr,
                                                    logic [BEATS_W-1:0] step);
    logic [BEATS_W:0] sum;
    sum = {1'b0, addr} + {1'b0, step};
    if (sum >= (BEATS_W + 1)'(cfg.buffer_beats)) sum = sum - (BEATS_W + 1)'(cfg.buffer_beats);
    return BEATS_W'(sum);
  endfunction

  // ==========================================================================
  // Enumerations
  // ==========================================================================

  // Drop reasons, in order of precedence when several apply
  typedef enum logic [REASON_W-1:0] {
    CLS_KEPT         = 3'd0,
    CLS_DROP_ERROR   = 3'd1,
    CLS_DROP_LONG    = 3'd2,
    CLS_DROP_KEEP    = 3'd3,
    CLS_DROP_RUNT    = 3'd4,
    CLS_DROP_MISS    = 3'd5,
    CLS_DROP_SERVICE = 3'd6,
    CLS_DROP_RED     = 3'd7
  } bqt_cls_reason_e;

  typedef enum logic [KEY_MODE_W-1:0] {
    KEY_PORT        = 2'd0,
    KEY_OUTER       = 2'd1,
    KEY_OUTER_INNER = 2'd2,
    KEY_RESERVED    = 2'd3
  } bqt_cls_key_mode_e;

  typedef enum logic [1:0] {
    TRUST_DEFAULT = 2'd0,
    TRUST_PCP     = 2'd1,
    TRUST_DSCP    = 2'd2,
    TRUST_MPLS    = 2'd3
  } bqt_cls_trust_e;

  // CoS map entry offsets inside one map of 128 entries
  localparam int unsigned COS_PCP_BASE  = 0;
  localparam int unsigned COS_DSCP_BASE = 16;
  localparam int unsigned COS_TC_BASE   = 80;
  localparam int unsigned COS_ENTRIES   = 128;

  // ==========================================================================
  // Ports
  // ==========================================================================

  // Ingress tuser, most significant field first. The error bit is read on
  // the last beat, the others at SOP.
  typedef struct packed {
    logic            error;
    logic [TS_W-1:0] timestamp;
    logic [PORT_W-1:0] port;
  } bqt_cls_tuser_t;

  // ==========================================================================
  // Frame path
  // ==========================================================================

  // What the buffer knows of a frame at its last beat
  typedef struct packed {
    logic [PORT_W-1:0]       port;
    logic [TS_W-1:0]         timestamp;
    logic [LEN_W-1:0]        length;
    logic [BEATS_W-1:0]      beats;
    logic [LAST_BYTES_W-1:0] last_bytes;
    logic [TIME_W-1:0]       time_stamp;
    logic                    mac_error;
    logic                    too_long;
    logic                    keep_error;
    logic                    runt;
  } bqt_cls_frame_t;

  // Header of a frame, buf to parse, one per slot at most. Byte k of the
  // frame is hdr[8k+:8].
  typedef struct packed {
    logic                 valid;
    logic [HDR_W-1:0]     hdr;
    bqt_cls_frame_t       frame;
  } bqt_cls_hdr_t;

  // Parsed fields
  typedef struct packed {
    logic                  outer_tag;
    logic [PRIO_W-1:0]     outer_pcp;
    logic                  outer_dei;
    logic [VID_W-1:0]      outer_vid;
    logic                  inner_tag;
    logic [VID_W-1:0]      inner_vid;
    logic                  ipv4;
    logic                  ipv6;
    logic [DSCP_W-1:0]     dscp;
    logic                  mpls;
    logic [PRIO_W-1:0]     mpls_tc;
    logic                  ptp;
    logic [PTP_TYPE_W-1:0] ptp_type;
  } bqt_cls_fields_t;

  // Parse to lookup, PARSE_LATENCY cycles after the header
  typedef struct packed {
    logic            valid;
    bqt_cls_fields_t fields;
    bqt_cls_frame_t  frame;
  } bqt_cls_parsed_t;

  // Lookup to police, LOOKUP_LATENCY cycles after the parsed fields
  typedef struct packed {
    logic                 valid;
    bqt_cls_frame_t       frame;
    logic                 miss_drop;
    logic                 service_off;
    logic [SERVICE_W-1:0] service;
    logic [CLASS_W-1:0]   class_id;
    logic [QID_W-1:0]     qid;
    logic [PRIO_W-1:0]    prio;
    logic [COLOR_W-1:0]   color;
    logic                 color_aware;
    logic                 red_drop;
    logic                 express;
  } bqt_cls_class_t;

  // Police to egress, in arrival order
  typedef struct packed {
    logic                    valid;
    logic                    keep;
    logic [BEATS_W-1:0]      beats;
    logic [LAST_BYTES_W-1:0] last_bytes;
    logic [TUSER_IN_W-1:0]   tuser;
  } bqt_cls_decision_t;

  // Frame buffer read, egress to buf, data one cycle later
  typedef struct packed {
    logic valid;
    logic [BEATS_W-1:0] addr;
  } bqt_cls_rd_req_t;

  typedef struct packed {
    logic              valid;
    logic [DATA_W-1:0] data;
  } bqt_cls_rd_rsp_t;

  // Buffer space handed back by egress, one beat per read of a kept frame or
  // every beat of a dropped one. The frame's record goes with its last beats.
  typedef struct packed {
    logic               valid;
    logic               last;
    logic [BEATS_W-1:0] beats;
  } bqt_cls_free_t;

  // ==========================================================================
  // Statistics events, police to regs
  // ==========================================================================

  // One per decided frame
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    bqt_cls_reason_e   reason;
  } bqt_cls_port_stat_t;

  // One per frame that reached a service's policers, express frames as green
  typedef struct packed {
    logic                 valid;
    logic [SERVICE_W-1:0] service;
    logic [COLOR_W-1:0]   color;
    logic [LEN_W-1:0]     length;
  } bqt_cls_svc_stat_t;

  // ==========================================================================
  // Register map, byte addresses
  // ==========================================================================

  // Unit windows, selected by address bits 19:16
  localparam logic [3:0] CLS_WIN_GLOBAL  = 4'h0;
  localparam logic [3:0] CLS_WIN_LOOKUP  = 4'h1;
  localparam logic [3:0] CLS_WIN_POLICE  = 4'h2;
  localparam logic [3:0] CLS_WIN_SVCSTAT = 4'h3;

  // Global window
  localparam logic [15:0] CLS_ID          = 16'h0000;
  localparam logic [15:0] CLS_STATUS      = 16'h0004;
  localparam logic [15:0] CLS_SCRATCH     = 16'h0008;
  localparam logic [15:0] CLS_PSTAT_BASE  = 16'h0100;
  localparam logic [31:0] CLS_ID_VALUE    = 32'h4251_4301;

  // Lookup window
  localparam logic [15:0] CLS_PORT_CTRL   = 16'h0000;
  localparam logic [15:0] CLS_PORT_DSCP   = 16'h0400;
  localparam logic [15:0] CLS_COS_BASE    = 16'h2000;
  localparam logic [15:0] CLS_SVC_BASE    = 16'h6000;
  localparam logic [15:0] CLS_FLOW_BASE   = 16'h8000;

  // Police window
  localparam logic [15:0] CLS_PROF_BASE   = 16'h0000;
  localparam logic [15:0] CLS_LEVEL_C     = 16'h2000;
  localparam logic [15:0] CLS_LEVEL_P     = 16'h2004;
  localparam logic [15:0] CLS_SPOL_BASE   = 16'h4000;
  localparam logic [15:0] CLS_CPOL_BASE   = 16'h8000;

endpackage
