// ============================================================================
// bqt_sched_tables.sv
// Scheduler registers, table RAMs and reset sweep
// ============================================================================

module bqt_sched_tables
  import bqt_pkg::*;
  import bqt_sched_pkg::*;
#(
    parameter  bqt_cfg_t    CFG       = BQT_CFG_FULL,
    parameter  type         csr_req_t = bqt_csr_req_t,
    parameter  type         csr_rsp_t = bqt_csr_rsp_t,
    localparam int unsigned LANES     = sweep_lanes(CFG),
    localparam int unsigned WORDS     = sweep_words(CFG),
    localparam int unsigned WORD_W    = index_width(WORDS)
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Register access. Strobes are ignored because every write writes the
    // whole word.
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_req_t csr_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output csr_rsp_t csr_rsp,

    // Registers in flops
    output logic [SVC_QUEUES-1:0][PRIO_W-1:0] prio_map,
    output logic [ CFG.ports-1:0][SITE_W-1:0] port_first,
    output logic [ CFG.ports-1:0][SITE_W-1:0] port_last,
    input  logic                              vmiss,

    // Site tables
    input  logic                     site_read,
    input  logic        [SITE_W-1:0] site_read_index,
    output site_cfg_t                site_cfg,
    output site_state_t              site_state,
    input  logic                     site_state_we,
    input  logic        [SITE_W-1:0] site_state_addr,
    input  site_state_t              site_state_wdata,

    // Service tables
    input  logic                           service_read,
    input  logic           [SERVICE_W-1:0] service_read_index,
    output service_cfg_t                   service_cfg,
    output service_state_t                 service_state,
    input  logic                           service_state_we,
    input  logic           [SERVICE_W-1:0] service_state_addr,
    input  service_state_t                 service_state_wdata,
    input  service_state_t                 service_state_wmask,

    // Service parents
    input  logic                             parent_read,
    input  logic [SERVICE_W-1:0]             parent_read_addr,
    output logic [   SITE_W-1:0]             parent_rdata,
    input  logic [   WORD_W-1:0]             sweep_addr,
    output logic                             sweep_stall,
    output logic [    LANES-1:0][SITE_W-1:0] sweep_rdata
);

  localparam int unsigned PIDX_W = index_width(CFG.ports);
  localparam int unsigned SIDX_W = index_width(CFG.sites);
  localparam int unsigned VIDX_W = index_width(CFG.services);
  localparam int unsigned LANE_W = index_width(LANES);
  localparam int unsigned INIT_COUNT = (CFG.services > CFG.sites) ? CFG.services : CFG.sites;
  localparam int unsigned INIT_W = index_width(INIT_COUNT);
  localparam int unsigned STEP_W = 16;
  localparam int unsigned SWEEP_W = LANES * SITE_W;
  localparam int unsigned OFFSET_W = 17;
  localparam int unsigned WDATA_W = 26;

  // ==========================================================================
  // Reset values
  // ==========================================================================

  function automatic logic [CFG.ports-1:0][SITE_W-1:0] port_bound_reset(input logic last);
    logic [CFG.ports-1:0][SITE_W-1:0] bounds;
    for (int unsigned p = 0; p < CFG.ports; p++) begin
      if (last) begin
        bounds[p] = SITE_W'((p + 1) * CFG.sites / CFG.ports - 1);
      end else begin
        bounds[p] = SITE_W'(p * CFG.sites / CFG.ports);
      end
    end
    return bounds;
  endfunction

  function automatic logic [SVC_QUEUES-1:0][PRIO_W-1:0] prio_map_reset();
    logic [SVC_QUEUES-1:0][PRIO_W-1:0] map;
    for (int unsigned k = 0; k < SVC_QUEUES; k++) begin
      map[k] = PRIO_W'(k);
    end
    return map;
  endfunction

  localparam logic [CFG.ports-1:0][SITE_W-1:0] PORT_FIRST_RESET = port_bound_reset(1'b0);
  localparam logic [CFG.ports-1:0][SITE_W-1:0] PORT_LAST_RESET = port_bound_reset(1'b1);
  localparam logic [SVC_QUEUES-1:0][PRIO_W-1:0] PRIO_MAP_RESET = prio_map_reset();

  // ==========================================================================
  // Reset sweep
  // ==========================================================================

  // Site ranges and parents are walked with running quotients, so that
  // s * services / sites needs no divider.
  localparam int unsigned SITE_STEP = CFG.services / CFG.sites;
  localparam int unsigned SITE_FRACTION = CFG.services % CFG.sites;
  localparam int unsigned PARENT_STEP = CFG.sites / CFG.services;
  localparam int unsigned PARENT_FRACTION = CFG.sites % CFG.services;

  logic [INIT_W-1:0] init_index;
  logic [STEP_W-1:0] site_first;
  logic [STEP_W-1:0] site_remainder;
  logic [STEP_W-1:0] parent;
  logic [STEP_W-1:0] parent_remainder;
  logic [STEP_W-1:0] site_sum;
  logic              site_carry;
  logic [STEP_W-1:0] site_next_first;
  logic [STEP_W-1:0] parent_sum;
  logic              parent_carry;
  logic              init_site;
  logic              init_service;

  always_comb begin
    site_sum        = site_remainder + STEP_W'(SITE_FRACTION);
    site_carry      = site_sum >= STEP_W'(CFG.sites);
    site_next_first = site_first + STEP_W'(SITE_STEP) + STEP_W'(site_carry);
    parent_sum      = parent_remainder + STEP_W'(PARENT_FRACTION);
    parent_carry    = parent_sum >= STEP_W'(CFG.services);
    init_site       = !init_done && 32'(init_index) < CFG.sites;
    init_service    = !init_done && 32'(init_index) < CFG.services;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done        <= 1'b0;
      init_index       <= '0;
      site_first       <= '0;
      site_remainder   <= '0;
      parent           <= '0;
      parent_remainder <= '0;
    end else if (!init_done) begin
      init_index       <= init_index + 1'b1;
      init_done        <= 32'(init_index) == INIT_COUNT - 1;
      site_first       <= site_next_first;
      site_remainder   <= site_carry ? site_sum - STEP_W'(CFG.sites) : site_sum;
      parent           <= parent + STEP_W'(PARENT_STEP) + STEP_W'(parent_carry);
      parent_remainder <= parent_carry ? parent_sum - STEP_W'(CFG.services) : parent_sum;
    end
  end

  site_cfg_t      site_cfg_reset;
  site_state_t    site_state_reset;
  service_cfg_t   service_cfg_reset;
  service_state_t service_state_reset;

  always_comb begin
    site_cfg_reset.first              = SERVICE_W'(site_first);
    site_cfg_reset.last               = SERVICE_W'(site_next_first - 1'b1);
    site_cfg_reset.quantum            = QUANTUM_RESET;
    site_state_reset.committed_ptr    = '0;
    site_state_reset.excess_ptr       = '0;
    site_state_reset.deficit          = DEFICIT_RESET;
    service_cfg_reset.queue_quantum   = {DWRR_QUEUES{QUANTUM_RESET}};
    service_cfg_reset.quantum         = QUANTUM_RESET;
    service_state_reset.queue_deficit = {DWRR_QUEUES{DEFICIT_RESET}};
    service_state_reset.queue_ptr     = DWRR_FIRST;
    service_state_reset.deficit       = DEFICIT_RESET;
  end

  // ==========================================================================
  // Register decode
  // ==========================================================================

  typedef enum logic [2:0] {
    CSR_IDLE,
    CSR_WAIT,
    CSR_READ,
    CSR_RESP
  } csr_state_e;

  typedef enum logic [3:0] {
    TARGET_NONE,
    TARGET_PRIO_MAP,
    TARGET_VMISS,
    TARGET_PORT_SITES,
    TARGET_SITE_RANGE,
    TARGET_SITE_QUANTUM,
    TARGET_PARENT,
    TARGET_SERVICE_QUANTUM,
    TARGET_QUEUE_QUANTUM,
    TARGET_QUEUE_STRICT
  } csr_target_e;

  function automatic logic in_table(input logic [OFFSET_W-1:0] offset, input logic [15:0] base,
                                    input int unsigned entries);
    return offset >= OFFSET_W'(base) && offset < OFFSET_W'(base) + OFFSET_W'(4 * entries);
  endfunction

  logic        [OFFSET_W-1:0] offset;
  csr_target_e                decode_target;
  logic        [ QUEUE_W-1:0] decode_index;

  always_comb begin
    offset        = OFFSET_W'(csr_req.addr[15:0]);
    decode_target = TARGET_NONE;
    decode_index  = '0;
    if (csr_req.addr[19:16] == WIN_SCHED) begin
      if (offset[15:2] == SCH_PRIO_MAP[15:2]) begin
        decode_target = TARGET_PRIO_MAP;
      end else if (offset[15:2] == SCH_VMISS[15:2]) begin
        decode_target = TARGET_VMISS;
      end else if (in_table(offset, SCH_PORT_SITES, CFG.ports)) begin
        decode_target = TARGET_PORT_SITES;
        decode_index  = QUEUE_W'((offset - OFFSET_W'(SCH_PORT_SITES)) >> 2);
      end else if (in_table(offset, SCH_SITE_SVCS, CFG.sites)) begin
        decode_target = TARGET_SITE_RANGE;
        decode_index  = QUEUE_W'((offset - OFFSET_W'(SCH_SITE_SVCS)) >> 2);
      end else if (in_table(offset, SCH_SITE_QUANT, CFG.sites)) begin
        decode_target = TARGET_SITE_QUANTUM;
        decode_index  = QUEUE_W'((offset - OFFSET_W'(SCH_SITE_QUANT)) >> 2);
      end else if (in_table(offset, SCH_SVC_PARENT, CFG.services)) begin
        decode_target = TARGET_PARENT;
        decode_index  = QUEUE_W'((offset - OFFSET_W'(SCH_SVC_PARENT)) >> 2);
      end else if (in_table(offset, SCH_SVC_QUANT, CFG.services)) begin
        decode_target = TARGET_SERVICE_QUANTUM;
        decode_index  = QUEUE_W'((offset - OFFSET_W'(SCH_SVC_QUANT)) >> 2);
      end else if (in_table(offset, SCH_QUEUE_QUANT, cfg_queues(CFG))) begin
        decode_index = QUEUE_W'((offset - OFFSET_W'(SCH_QUEUE_QUANT)) >> 2);
        decode_target = (decode_index[KIDX_W-1:0] >= DWRR_FIRST) ? TARGET_QUEUE_QUANTUM :
            TARGET_QUEUE_STRICT;
      end
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  csr_state_e                    csr_state;
  csr_target_e                   csr_target;
  logic         [   QUEUE_W-1:0] csr_index;
  logic                          csr_write;
  logic         [   WDATA_W-1:0] csr_wdata;
  logic                          csr_error;
  logic         [CSR_DATA_W-1:0] csr_rdata;
  logic         [   VMISS_W-1:0] vmiss_count;
  logic         [ SERVICE_W-1:0] csr_service;
  logic         [    KIDX_W-1:0] csr_lane;
  logic         [    WORD_W-1:0] csr_word;
  logic         [    LANE_W-1:0] csr_word_lane;
  logic                          csr_free;
  logic                          csr_issue;
  logic                          site_cfg_csr_read;
  logic                          service_cfg_csr_read;
  logic                          parent_csr_read;
  logic                          site_cfg_csr_write;
  logic                          service_cfg_csr_write;
  logic                          parent_csr_write;
  site_cfg_t                     site_cfg_csr_wdata;
  site_cfg_t                     site_cfg_csr_wmask;
  service_cfg_t                  service_cfg_csr_wdata;
  service_cfg_t                  service_cfg_csr_wmask;

  always_comb begin
    csr_service = SERVICE_W
        '(csr_target == TARGET_QUEUE_QUANTUM ? csr_index >> $clog2(SVC_QUEUES) : csr_index);
    csr_lane = csr_index[KIDX_W-1:0] - DWRR_FIRST;
    csr_word = WORD_W'(32'(csr_index) >> $clog2(LANES));
    csr_word_lane = LANE_W'(csr_index);

    // Tables wait for a cycle in which the pipeline leaves their read port
    // idle, so that no address is read and written in the same cycle.
    unique case (csr_target)
      TARGET_SITE_RANGE, TARGET_SITE_QUANTUM: csr_free = !site_read;
      TARGET_SERVICE_QUANTUM, TARGET_QUEUE_QUANTUM: csr_free = !service_read;
      TARGET_PARENT: csr_free = !csr_write || !parent_read || parent_read_addr != csr_service;
      default: csr_free = 1'b1;
    endcase
    csr_issue = csr_state == CSR_WAIT && csr_free;

    // Parent accesses take the sweep's read port for one cycle. A read uses it
    // for the register, and a write keeps it idle because the sweep may be on
    // the word being written.
    sweep_stall = csr_issue && csr_target == TARGET_PARENT;

    site_cfg_csr_read = csr_issue && !csr_write &&
        (csr_target == TARGET_SITE_RANGE || csr_target == TARGET_SITE_QUANTUM);
    service_cfg_csr_read = csr_issue && !csr_write &&
        (csr_target == TARGET_SERVICE_QUANTUM || csr_target == TARGET_QUEUE_QUANTUM);
    parent_csr_read = csr_issue && !csr_write && csr_target == TARGET_PARENT;
    site_cfg_csr_write = csr_issue && csr_write &&
        (csr_target == TARGET_SITE_RANGE || csr_target == TARGET_SITE_QUANTUM);
    service_cfg_csr_write = csr_issue && csr_write &&
        (csr_target == TARGET_SERVICE_QUANTUM || csr_target == TARGET_QUEUE_QUANTUM);
    parent_csr_write = csr_issue && csr_write && csr_target == TARGET_PARENT;

    site_cfg_csr_wdata = '0;
    site_cfg_csr_wmask = '0;
    site_cfg_csr_wdata.first = csr_wdata[SERVICE_W-1:0];
    site_cfg_csr_wdata.last = csr_wdata[16+:SERVICE_W];
    site_cfg_csr_wdata.quantum = csr_wdata[QUANTUM_W-1:0];
    if (csr_target == TARGET_SITE_RANGE) begin
      site_cfg_csr_wmask.first = '1;
      site_cfg_csr_wmask.last  = '1;
    end else begin
      site_cfg_csr_wmask.quantum = '1;
    end

    service_cfg_csr_wdata.quantum       = csr_wdata[QUANTUM_W-1:0];
    service_cfg_csr_wdata.queue_quantum = {DWRR_QUEUES{csr_wdata[QUANTUM_W-1:0]}};
    service_cfg_csr_wmask               = '0;
    if (csr_target == TARGET_QUEUE_QUANTUM) begin
      for (int unsigned i = 0; i < DWRR_QUEUES; i++) begin
        service_cfg_csr_wmask.queue_quantum[i] = {QUANTUM_W{csr_lane == KIDX_W'(i)}};
      end
    end else begin
      service_cfg_csr_wmask.quantum = '1;
    end
  end

  // Arrays read by a register index, zero past the last entry
  logic [2**PIDX_W-1:0][SITE_W-1:0] first_padded;
  logic [2**PIDX_W-1:0][SITE_W-1:0] last_padded;
  logic [2**LANE_W-1:0][SITE_W-1:0] sweep_padded;

  assign first_padded = (2 ** PIDX_W * SITE_W)'(port_first);
  assign last_padded  = (2 ** PIDX_W * SITE_W)'(port_last);
  assign sweep_padded = (2 ** LANE_W * SITE_W)'(sweep_rdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_state   <= CSR_IDLE;
      csr_target  <= TARGET_NONE;
      csr_index   <= '0;
      csr_write   <= 1'b0;
      csr_wdata   <= '0;
      csr_error   <= 1'b0;
      csr_rdata   <= '0;
      prio_map    <= PRIO_MAP_RESET;
      port_first  <= PORT_FIRST_RESET;
      port_last   <= PORT_LAST_RESET;
      vmiss_count <= '0;
    end else begin
      if (vmiss) begin
        vmiss_count <= vmiss_count + 1'b1;
      end
      unique case (csr_state)
        CSR_IDLE: begin
          csr_target <= decode_target;
          csr_index  <= decode_index;
          csr_write  <= csr_req.write;
          csr_wdata  <= csr_req.wdata[WDATA_W-1:0];
          csr_error  <= 1'b0;
          csr_rdata  <= '0;
          if (csr_req.valid) begin
            csr_state <= CSR_RESP;
            if (!init_done || decode_target == TARGET_NONE ||
                (decode_target == TARGET_VMISS && csr_req.write)) begin
              csr_error <= 1'b1;
            end else begin
              unique case (decode_target)
                TARGET_PRIO_MAP: begin
                  if (csr_req.write) begin
                    prio_map <= csr_req.wdata[SVC_QUEUES*PRIO_W-1:0];
                  end
                  csr_rdata <= CSR_DATA_W'(prio_map);
                end
                TARGET_VMISS: csr_rdata <= CSR_DATA_W'(vmiss_count);
                TARGET_PORT_SITES: begin
                  if (csr_req.write) begin
                    port_first[PIDX_W'(decode_index)] <= csr_req.wdata[SITE_W-1:0];
                    port_last[PIDX_W'(decode_index)]  <= csr_req.wdata[8+:SITE_W];
                  end
                  csr_rdata <= CSR_DATA_W'({
                    last_padded[PIDX_W'(decode_index)], first_padded[PIDX_W'(decode_index)]
                  });
                end
                TARGET_QUEUE_STRICT: csr_rdata <= '0;
                default: csr_state <= CSR_WAIT;
              endcase
            end
          end
        end
        CSR_WAIT: begin
          if (csr_issue) begin
            csr_state <= csr_write ? CSR_RESP : CSR_READ;
          end
        end
        CSR_READ: begin
          csr_state <= CSR_RESP;
          unique case (csr_target)
            TARGET_SITE_RANGE: begin
              csr_rdata <= CSR_DATA_W'({6'd0, site_cfg.last, 6'd0, site_cfg.first});
            end
            TARGET_SITE_QUANTUM: csr_rdata <= CSR_DATA_W'(site_cfg.quantum);
            TARGET_PARENT: csr_rdata <= CSR_DATA_W'(sweep_padded[csr_word_lane]);
            TARGET_SERVICE_QUANTUM: csr_rdata <= CSR_DATA_W'(service_cfg.quantum);
            default: csr_rdata <= CSR_DATA_W'(lane_quantum(service_cfg.queue_quantum, csr_lane));
          endcase
        end
        default: csr_state <= CSR_IDLE;
      endcase
    end
  end

  always_comb begin
    csr_rsp       = '0;
    csr_rsp.done  = csr_state == CSR_RESP;
    csr_rsp.error = csr_error;
    csr_rsp.rdata = csr_rdata;
  end

  // ==========================================================================
  // Site tables
  // ==========================================================================

  logic                     site_cfg_re;
  logic        [SIDX_W-1:0] site_cfg_raddr;
  logic                     site_cfg_we;
  logic        [SIDX_W-1:0] site_cfg_waddr;
  site_cfg_t                site_cfg_wdata;
  site_cfg_t                site_cfg_wmask;
  logic                     site_state_ram_we;
  logic        [SIDX_W-1:0] site_state_waddr;
  site_state_t              site_state_ram_wdata;

  always_comb begin
    site_cfg_re          = site_read || site_cfg_csr_read;
    site_cfg_raddr       = SIDX_W'(site_read ? site_read_index : SITE_W'(csr_index));
    site_cfg_we          = init_site || site_cfg_csr_write;
    site_cfg_waddr       = SIDX_W'(init_done ? csr_index : QUEUE_W'(init_index));
    site_cfg_wdata       = init_done ? site_cfg_csr_wdata : site_cfg_reset;
    site_cfg_wmask       = init_done ? site_cfg_csr_wmask : '1;
    site_state_ram_we    = init_site || site_state_we;
    site_state_waddr     = SIDX_W'(init_done ? site_state_addr : SITE_W'(init_index));
    site_state_ram_wdata = init_done ? site_state_wdata : site_state_reset;
  end

  bqt_ram_1r1w #(
      .DEPTH(CFG.sites),
      .WIDTH(SITE_CFG_W)
  ) u_site_cfg (
      .clk  (clk),
      .re   (site_cfg_re),
      .raddr(site_cfg_raddr),
      .rdata(site_cfg),
      .we   (site_cfg_we),
      .waddr(site_cfg_waddr),
      .wdata(site_cfg_wdata),
      .wmask(site_cfg_wmask)
  );

  bqt_ram_1r1w #(
      .DEPTH(CFG.sites),
      .WIDTH(SITE_STATE_W)
  ) u_site_state (
      .clk  (clk),
      .re   (site_read),
      .raddr(SIDX_W'(site_read_index)),
      .rdata(site_state),
      .we   (site_state_ram_we),
      .waddr(site_state_waddr),
      .wdata(site_state_ram_wdata),
      .wmask({SITE_STATE_W{1'b1}})
  );

  // ==========================================================================
  // Service tables
  // ==========================================================================

  logic                        service_cfg_re;
  logic           [VIDX_W-1:0] service_cfg_raddr;
  logic                        service_cfg_we;
  logic           [VIDX_W-1:0] service_cfg_waddr;
  service_cfg_t                service_cfg_wdata;
  service_cfg_t                service_cfg_wmask;
  logic                        service_state_ram_we;
  logic           [VIDX_W-1:0] service_state_waddr;
  service_state_t              service_state_ram_wdata;
  service_state_t              service_state_ram_wmask;

  always_comb begin
    service_cfg_re          = service_read || service_cfg_csr_read;
    service_cfg_raddr       = VIDX_W'(service_read ? service_read_index : csr_service);
    service_cfg_we          = init_service || service_cfg_csr_write;
    service_cfg_waddr       = VIDX_W'(init_done ? csr_service : SERVICE_W'(init_index));
    service_cfg_wdata       = init_done ? service_cfg_csr_wdata : service_cfg_reset;
    service_cfg_wmask       = init_done ? service_cfg_csr_wmask : '1;
    service_state_ram_we    = init_service || service_state_we;
    service_state_waddr     = VIDX_W'(init_done ? service_state_addr : SERVICE_W'(init_index));
    service_state_ram_wdata = init_done ? service_state_wdata : service_state_reset;
    service_state_ram_wmask = init_done ? service_state_wmask : '1;
  end

  bqt_ram_1r1w #(
      .DEPTH(CFG.services),
      .WIDTH(SERVICE_CFG_W)
  ) u_service_cfg (
      .clk  (clk),
      .re   (service_cfg_re),
      .raddr(service_cfg_raddr),
      .rdata(service_cfg),
      .we   (service_cfg_we),
      .waddr(service_cfg_waddr),
      .wdata(service_cfg_wdata),
      .wmask(service_cfg_wmask)
  );

  bqt_ram_1r1w #(
      .DEPTH(CFG.services),
      .WIDTH(SERVICE_STATE_W)
  ) u_service_state (
      .clk  (clk),
      .re   (service_read),
      .raddr(VIDX_W'(service_read_index)),
      .rdata(service_state),
      .we   (service_state_ram_we),
      .waddr(service_state_waddr),
      .wdata(service_state_ram_wdata),
      .wmask(service_state_ram_wmask)
  );

  // ==========================================================================
  // Parent tables
  // ==========================================================================

  // The enqueue lookups read a copy with one service an entry. The sweep and
  // register reads use a copy with LANES services a word.
  logic               parent_we;
  logic [ VIDX_W-1:0] parent_waddr;
  logic [ SITE_W-1:0] parent_wdata;
  logic               sweep_re;
  logic [ WORD_W-1:0] sweep_raddr;
  logic               sweep_we;
  logic [ WORD_W-1:0] sweep_waddr;
  logic [SWEEP_W-1:0] sweep_wdata;
  logic [SWEEP_W-1:0] sweep_wmask;
  logic [ LANE_W-1:0] sweep_lane;

  always_comb begin
    parent_we = init_service || parent_csr_write;
    parent_waddr = VIDX_W'(init_done ? csr_service : SERVICE_W'(init_index));
    parent_wdata = init_done ? csr_wdata[SITE_W-1:0] : SITE_W'(parent);
    sweep_re = init_done && !parent_csr_write;
    sweep_raddr = parent_csr_read ? csr_word : sweep_addr;
    sweep_we = init_service || parent_csr_write;
    sweep_waddr = init_done ? csr_word : WORD_W'(32'(init_index) >> $clog2(LANES));
    sweep_lane = init_done ? csr_word_lane : LANE_W'(init_index);
    sweep_wdata = {LANES{parent_wdata}};
    sweep_wmask = '0;
    sweep_wmask[32'(sweep_lane)*SITE_W+:SITE_W] = '1;
  end

  bqt_ram_1r1w #(
      .DEPTH(CFG.services),
      .WIDTH(SITE_W)
  ) u_parent (
      .clk  (clk),
      .re   (parent_read),
      .raddr(VIDX_W'(parent_read_addr)),
      .rdata(parent_rdata),
      .we   (parent_we),
      .waddr(parent_waddr),
      .wdata(parent_wdata),
      .wmask({SITE_W{1'b1}})
  );

  bqt_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(SWEEP_W)
  ) u_sweep (
      .clk  (clk),
      .re   (sweep_re),
      .raddr(sweep_raddr),
      .rdata(sweep_rdata),
      .we   (sweep_we),
      .waddr(sweep_waddr),
      .wdata(sweep_wdata),
      .wmask(sweep_wmask)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert ((LANES & (LANES - 1)) == 0 && CFG.services % LANES == 0)
    else $fatal(1, "services must fill whole sweep words");
  end

  bqt_sched_csr_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rsp.done |=> !csr_rsp.done)
  else $error("register response longer than one cycle");

  bqt_sched_csr_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   csr_req.valid && csr_state == CSR_IDLE |-> ##[1:64] csr_rsp.done)
  else $error("register access not answered within 64 cycles");

  bqt_sched_site_cfg_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(site_cfg_re && site_cfg_we && site_cfg_raddr == site_cfg_waddr))
  else $error("site table read and written at one address");

  bqt_sched_site_state_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(site_read && site_state_ram_we &&
                     SIDX_W'(site_read_index) == site_state_waddr))
  else $error("site state read and written at one address");

  bqt_sched_service_cfg_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(service_cfg_re && service_cfg_we && service_cfg_raddr == service_cfg_waddr))
  else $error("service table read and written at one address");

  bqt_sched_service_state_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(service_read && service_state_ram_we &&
                     VIDX_W'(service_read_index) == service_state_waddr))
  else $error("service state read and written at one address");

  bqt_sched_parent_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(parent_read && parent_we && VIDX_W'(parent_read_addr) == parent_waddr) &&
                   !(sweep_re && sweep_we && sweep_raddr == sweep_waddr))
  else $error("parent table read and written at one address");

  bqt_sched_pipeline_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
                   site_read || service_read || site_state_we || service_state_we |-> init_done)
  else $error("pipeline used a table during the reset sweep");
`endif

endmodule
