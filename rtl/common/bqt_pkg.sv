// ============================================================================
// bqt_pkg.sv
// Shared widths, configuration and inter-unit structs
// ============================================================================

package bqt_pkg;

  // ==========================================================================
  // Field widths at full size
  // ==========================================================================

  localparam int unsigned DATA_W      = 512;
  localparam int unsigned KEEP_W      = DATA_W / 8;
  localparam int unsigned TS_W        = 80;
  localparam int unsigned COLOR_W     = 2;
  localparam int unsigned PRIO_W      = 3;
  localparam int unsigned PORT_W      = 4;
  localparam int unsigned QID_W       = 14;
  localparam int unsigned QUEUE_W     = 13;
  localparam int unsigned SERVICE_W   = 10;
  localparam int unsigned SITE_W      = 8;
  localparam int unsigned NODE_W      = 11;
  localparam int unsigned CELL_W      = 14;
  localparam int unsigned BANK_W      = 3;
  localparam int unsigned INDEX_W     = CELL_W - BANK_W;
  localparam int unsigned CELLS_W     = 8;
  localparam int unsigned LAST_W      = 7;
  localparam int unsigned LEN_W       = 14;
  localparam int unsigned COUNT_W     = 15;
  localparam int unsigned POOL_W      = 2;
  localparam int unsigned REASON_W    = 4;
  localparam int unsigned CSR_ADDR_W  = 20;
  localparam int unsigned CSR_DATA_W  = 32;
  localparam int unsigned NUM_PRIOS   = 8;
  localparam int unsigned SVC_QUEUES  = 8;
  localparam int unsigned TUSER_IN_W  = TS_W + COLOR_W + PRIO_W + PORT_W + QID_W;
  localparam int unsigned TUSER_OUT_W = TS_W + 2;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned ports;
    int unsigned sites;
    int unsigned services;
    int unsigned banks;
    int unsigned bank_cells;
    int unsigned max_frame_cells;
    int unsigned express_depth;
    int unsigned desc_depth;
    int unsigned wred_profiles;
    int unsigned lossless_classes;
  } bqt_cfg_t;

  localparam bqt_cfg_t BQT_CFG_FULL = '{
      ports:              16,
      sites:              256,
      services:           1024,
      banks:              8,
      bank_cells:         2048,
      max_frame_cells:    144,
      express_depth:      16,
      desc_depth:         4,
      wred_profiles:      16,
      lossless_classes:   2
  };

  function automatic int unsigned cfg_queues(bqt_cfg_t cfg);
    return cfg.services * SVC_QUEUES;
  endfunction

  function automatic int unsigned cfg_cells(bqt_cfg_t cfg);
    return cfg.banks * cfg.bank_cells;
  endfunction

  function automatic int unsigned cfg_nodes(bqt_cfg_t cfg);
    return cfg.ports + cfg.sites + cfg.services;
  endfunction

  function automatic int unsigned cfg_pairs(bqt_cfg_t cfg);
    return cfg.ports * cfg.lossless_classes;
  endfunction

  // Wide counter add. Only the addend's width passes through a carry chain,
  // and the bits above are incremented in pieces picked by the carries.
  localparam int unsigned COUNT_PIECE_W = 16;
  localparam int unsigned COUNT_PIECES  = 3;
  localparam int unsigned WIDE_COUNT_W  = LEN_W + COUNT_PIECES * COUNT_PIECE_W;

  function automatic logic [WIDE_COUNT_W-1:0] wide_count_add(logic [WIDE_COUNT_W-1:0] value,
                                                             logic [LEN_W-1:0] addend);
    logic [LEN_W:0] low;
    logic [WIDE_COUNT_W-1:0] result;
    logic carry;
    low = {1'b0, value[LEN_W-1:0]} + {1'b0, addend};
    result = value;
    result[LEN_W-1:0] = low[LEN_W-1:0];
    carry = low[LEN_W];
    for (int piece = 0; piece < COUNT_PIECES; piece++) begin
      logic [COUNT_PIECE_W-1:0] bits;
      bits = value[LEN_W+piece*COUNT_PIECE_W+:COUNT_PIECE_W];
      if (carry) result[LEN_W+piece*COUNT_PIECE_W+:COUNT_PIECE_W] = bits + 1'b1;
      carry = carry && &bits;
    end
    return result;
  endfunction

  // A cell ID is {bank, index} in its low bits, with zeros above
  function automatic logic [BANK_W-1:0] cell_bank(bqt_cfg_t cfg, logic [CELL_W-1:0] cell_id);
    return BANK_W'(cell_id >> $clog2(cfg.bank_cells));
  endfunction

  // ==========================================================================
  // Enumerations
  // ==========================================================================

  typedef enum logic [POOL_W-1:0] {
    POOL_SHARED   = 2'd0,
    POOL_HEADROOM = 2'd1,
    POOL_EXPRESS  = 2'd2,
    POOL_NONE     = 2'd3
  } bqt_pool_e;

  typedef enum logic [REASON_W-1:0] {
    DROP_NONE          = 4'd0,
    DROP_INVALID_QUEUE = 4'd1,
    DROP_DISABLED      = 4'd2,
    DROP_SHARED_POOL   = 4'd3,
    DROP_THRESHOLD     = 4'd4,
    DROP_WRED          = 4'd5,
    DROP_HEADROOM      = 4'd6,
    DROP_EXPRESS_FIFO  = 4'd7,
    DROP_EXPRESS_POOL  = 4'd8,
    DROP_EXPRESS_PORT  = 4'd9,
    DROP_EXPRESS_SHARE = 4'd10
  } bqt_reason_e;

  typedef enum logic [COLOR_W-1:0] {
    COLOR_GREEN  = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED    = 2'd2,
    COLOR_RSVD   = 2'd3
  } bqt_color_e;

  // ==========================================================================
  // Ingress side
  // ==========================================================================

  // Ingress tuser, most significant field first
  typedef struct packed {
    logic [TS_W-1:0]    timestamp;
    logic [COLOR_W-1:0] color;
    logic [PRIO_W-1:0]  prio;
    logic [PORT_W-1:0]  port;
    logic [QID_W-1:0]   qid;
  } bqt_tuser_in_t;

  // Egress tuser, most significant field first
  typedef struct packed {
    logic [TS_W-1:0] timestamp;
    logic            express;
    logic            error;
  } bqt_tuser_out_t;

  // Per-packet attributes, written at enqueue and read at pop
  typedef struct packed {
    logic [CELLS_W-1:0] cells;
    logic [LAST_W-1:0]  last_bytes;
    logic [PORT_W-1:0]  in_port;
    logic [PRIO_W-1:0]  prio;
    bqt_pool_e          pool;
    logic               error;
  } bqt_attr_t;

  localparam int unsigned ATTR_W = $bits(bqt_attr_t);

  // ==========================================================================
  // Cell path
  // ==========================================================================

  // Allocation grant, calloc to adm, same cycle as the request
  typedef struct packed {
    logic              valid;
    logic [CELL_W-1:0] cell_id;
  } bqt_alloc_rsp_t;

  // Bank of the read that reaches the buffer in the next cycle, deq to calloc
  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
  } bqt_read_bank_t;

  // Cell return, deq to calloc
  typedef struct packed {
    logic              valid;
    logic [CELL_W-1:0] cell_id;
  } bqt_free_t;

  // Cell write, adm to cbuf
  typedef struct packed {
    logic              valid;
    logic [CELL_W-1:0] cell_id;
    logic [DATA_W-1:0] data;
  } bqt_cell_wr_t;

  // Cell read request and data, deq and cbuf
  typedef struct packed {
    logic              valid;
    logic [CELL_W-1:0] cell_id;
  } bqt_cell_rd_req_t;

  typedef struct packed {
    logic              valid;
    logic [DATA_W-1:0] data;
  } bqt_cell_rd_rsp_t;

  // Next-cell link write, adm to qm
  typedef struct packed {
    logic              valid;
    logic [CELL_W-1:0] cell_id;
    logic [CELL_W-1:0] next;
  } bqt_link_wr_t;

  // Next-cell link read, deq and qm
  typedef struct packed {
    logic              valid;
    logic [CELL_W-1:0] cell_id;
  } bqt_link_rd_req_t;

  typedef struct packed {
    logic              valid;
    logic [CELL_W-1:0] next;
  } bqt_link_rd_rsp_t;

  // ==========================================================================
  // Packet path
  // ==========================================================================

  // Enqueue at EOP, adm to qm
  typedef struct packed {
    logic               valid;
    logic [QUEUE_W-1:0] queue;
    logic [CELL_W-1:0]  packet;
    logic [LEN_W-1:0]   length;
    bqt_attr_t          attr;
  } bqt_enq_req_t;

  // Enqueue notice, qm to sched
  typedef struct packed {
    logic               valid;
    logic [QUEUE_W-1:0] queue;
  } bqt_enq_note_t;

  // Pop at commit, sched to qm
  typedef struct packed {
    logic               valid;
    logic [QUEUE_W-1:0] queue;
    logic [PORT_W-1:0]  port;
    logic [PRIO_W-1:0]  prio;
  } bqt_pop_req_t;

  // Scheduled frame descriptor, qm to deq
  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  port;
    logic [PRIO_W-1:0]  prio;
    logic [QUEUE_W-1:0] queue;
    logic [CELL_W-1:0]  packet;
    bqt_attr_t          attr;
  } bqt_desc_t;

  // Express frame descriptor at EOP, adm to deq
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [CELL_W-1:0] packet;
    bqt_attr_t         attr;
    logic [TS_W-1:0]   timestamp;
  } bqt_xdesc_t;

  // Express entry freed at frame start, deq to adm
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
  } bqt_xfree_t;

  // Frame release after its last cell is read, deq to adm
  typedef struct packed {
    logic             valid;
    logic [QID_W-1:0] qid;
    bqt_attr_t        attr;
  } bqt_release_t;

  // Descriptor left a port FIFO at frame start, deq to sched
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [PRIO_W-1:0] prio;
    logic [LEN_W-1:0]  length;
  } bqt_desc_pop_t;

  // Per-service head lengths and more-than-one bits, qm to sched
  typedef struct packed {
    logic                 valid;
    logic [SERVICE_W-1:0] service;
  } bqt_head_req_t;

  typedef struct packed {
    logic [SVC_QUEUES-1:0][LEN_W-1:0] length;
    logic [SVC_QUEUES-1:0]            more;
  } bqt_head_rsp_t;

  // ==========================================================================
  // Shaping
  // ==========================================================================

  // Commit charge, sched to shp
  typedef struct packed {
    logic                 valid;
    logic [PORT_W-1:0]    port;
    logic [SITE_W-1:0]    site;
    logic [SERVICE_W-1:0] service;
    logic [LEN_W-1:0]     length;
    logic                 port_committed;
    logic                 site_committed;
    logic                 service_committed;
  } bqt_charge_t;

  // Express frame start charge, deq to shp
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [LEN_W-1:0]  length;
  } bqt_xcharge_t;

  // ==========================================================================
  // Statistics events
  // ==========================================================================

  // One per admission decision, adm to regs
  typedef struct packed {
    logic              valid;
    logic [QID_W-1:0]  qid;
    logic [PORT_W-1:0] in_port;
    logic              accepted;
    bqt_reason_e       reason;
  } bqt_in_stat_t;

  // One per transmitted frame, deq to regs
  typedef struct packed {
    logic              valid;
    logic [QID_W-1:0]  qid;
    logic [PORT_W-1:0] port;
    logic [LEN_W-1:0]  length;
    logic              express;
  } bqt_out_stat_t;

  // ==========================================================================
  // Core-side register access, regs to each unit
  // ==========================================================================

  // Held until the unit answers with done for one cycle
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [CSR_ADDR_W-1:0] addr;
    logic [CSR_DATA_W-1:0] wdata;
    logic [3:0]            strb;
  } bqt_csr_req_t;

  typedef struct packed {
    logic                  done;
    logic                  error;
    logic [CSR_DATA_W-1:0] rdata;
  } bqt_csr_rsp_t;

  // ==========================================================================
  // Register map, byte addresses
  // ==========================================================================

  // Unit windows, selected by address bits 19:16
  localparam logic [3:0] WIN_REGS     = 4'h0;
  localparam logic [3:0] WIN_ADM      = 4'h1;
  localparam logic [3:0] WIN_ADM_QCFG = 4'h2;
  localparam logic [3:0] WIN_SCHED    = 4'h3;
  localparam logic [3:0] WIN_SHP      = 4'h4;
  localparam logic [3:0] WIN_DEQ      = 4'h5;
  localparam logic [1:0] WIN_QSTAT    = 2'b10;

  // Registers and statistics window
  localparam logic [15:0] REG_ID          = 16'h0000;
  localparam logic [15:0] REG_STATUS      = 16'h0004;
  localparam logic [15:0] REG_SCRATCH     = 16'h0008;
  localparam logic [15:0] REG_FREE_CELLS  = 16'h000C;
  localparam logic [15:0] REG_DROP_BASE   = 16'h0100;
  localparam logic [15:0] REG_PSTAT_BASE  = 16'h0200;
  localparam logic [31:0] BQT_ID_VALUE    = 32'h4251_5415;

  // Admission window
  localparam logic [15:0] ADM_LOSSLESS    = 16'h0000;
  localparam logic [15:0] ADM_SHARED_LIM  = 16'h0004;
  localparam logic [15:0] ADM_EXPRESS_LIM = 16'h0008;
  localparam logic [15:0] ADM_EXPRESS_MAX = 16'h000C;
  localparam logic [15:0] ADM_SHARED_USED = 16'h0010;
  localparam logic [15:0] ADM_HEAD_USED   = 16'h0014;
  localparam logic [15:0] ADM_EXPR_USED   = 16'h0018;
  localparam logic [15:0] ADM_LFSR        = 16'h001C;
  localparam logic [15:0] ADM_PORT_MAX    = 16'h0040;
  localparam logic [15:0] ADM_XPORT_USED  = 16'h0080;
  localparam logic [15:0] ADM_PAIR_BASE   = 16'h0100;
  localparam logic [15:0] ADM_PSTAT_BASE  = 16'h0300;
  localparam logic [15:0] ADM_WRED_BASE   = 16'h0400;

  // Admission per-queue window
  localparam logic [15:0] ADM_QCFG_BASE   = 16'h0000;

  // Scheduler window
  localparam logic [15:0] SCH_PRIO_MAP    = 16'h0000;
  localparam logic [15:0] SCH_VMISS       = 16'h0004;
  localparam logic [15:0] SCH_PORT_SITES  = 16'h0040;
  localparam logic [15:0] SCH_SITE_SVCS   = 16'h0400;
  localparam logic [15:0] SCH_SITE_QUANT  = 16'h0800;
  localparam logic [15:0] SCH_SVC_PARENT  = 16'h1000;
  localparam logic [15:0] SCH_SVC_QUANT   = 16'h2000;
  localparam logic [15:0] SCH_QUEUE_QUANT = 16'h8000;

  // Shaper window
  localparam logic [15:0] SHP_NODE_BASE   = 16'h0000;
  localparam logic [15:0] SHP_XCAP_BASE   = 16'h6000;
  localparam logic [15:0] SHP_OVERHEAD    = 16'h7000;
  localparam logic [15:0] SHP_LEVEL_BASE  = 16'h8000;

  // Dequeue window
  localparam logic [15:0] DEQ_PORT_CTRL   = 16'h0000;
  localparam logic [15:0] DEQ_CREDITS     = 16'h0040;
  localparam logic [15:0] DEQ_CREDIT_ERR  = 16'h0080;

endpackage
