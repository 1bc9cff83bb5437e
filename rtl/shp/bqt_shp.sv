// ============================================================================
// bqt_shp.sv
// Dual-rate shaper buckets and express caps
// ============================================================================

module bqt_shp
  import bqt_pkg::*;
#(
    parameter bqt_cfg_t CFG       = BQT_CFG_FULL,
    parameter type      charge_t  = bqt_charge_t,
    parameter type      xcharge_t = bqt_xcharge_t,
    parameter type      csr_req_t = bqt_csr_req_t,
    parameter type      csr_rsp_t = bqt_csr_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Charges
    input charge_t  charge,
    input xcharge_t xcharge,

    // Conformance
    output logic [   CFG.ports-1:0] port_cir_ok,
    output logic [   CFG.ports-1:0] port_pir_ok,
    output logic [   CFG.sites-1:0] site_cir_ok,
    output logic [   CFG.sites-1:0] site_pir_ok,
    output logic [CFG.services-1:0] service_cir_ok,
    output logic [CFG.services-1:0] service_pir_ok,
    output logic [   CFG.ports-1:0] xcap_ok,

    // Register access
    input  csr_req_t csr_req,
    output csr_rsp_t csr_rsp
);

  // ==========================================================================
  // Sizes and formats
  // ==========================================================================

  localparam int unsigned PORTS = CFG.ports;
  localparam int unsigned SITES = CFG.sites;
  localparam int unsigned SERVICES = CFG.services;
  localparam int unsigned NODES = cfg_nodes(CFG);
  localparam int unsigned LANES = 8;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned KINDS = 3;
  localparam int unsigned CIR = 0;
  localparam int unsigned PIR = 1;
  localparam int unsigned XCAP = 2;

  localparam int unsigned INT_W = 22;
  localparam int unsigned RATE_W = 32;
  localparam int unsigned BURST_W = 20;
  localparam int unsigned OVH_W = 8;
  localparam int unsigned SHAPE_W = RATE_W + BURST_W;
  localparam int unsigned AMOUNT_W = LEN_W + 1;

  // A word of eight lanes sits in the bank that the low bits of its number
  // select. Fewer words than banks leave the high banks empty, so those are
  // not built, and every word keeps its bank and slot. Fewer than eight
  // nodes fill one word, which is then built with only the lanes they need.
  function automatic int unsigned bank_lanes(int unsigned nodes);
    int unsigned lanes;
    lanes = 2;
    while (lanes < nodes && lanes < LANES) lanes *= 2;
    return lanes;
  endfunction

  // Site buckets: up to two banks, each word every 16 slots
  localparam int unsigned SITE_BANK_W = 1;
  localparam int unsigned SITE_SLOTS = 16;
  localparam int unsigned SITE_SLOT_W = 4;
  localparam int unsigned SITE_SHIFT = 5;
  localparam int unsigned SITE_WORDS = (SITES + LANES - 1) / LANES;
  localparam int unsigned SITE_BANKS = (SITE_WORDS < 2 ** SITE_BANK_W) ? SITE_WORDS : 2 ** SITE_BANK_W;
  localparam int unsigned SITE_DEPTH = (SITE_WORDS + SITE_BANKS - 1) / SITE_BANKS;
  localparam int unsigned SITE_LANES = bank_lanes(SITES);

  // Service buckets: up to four banks, each word every 32 slots
  localparam int unsigned SERVICE_BANK_W = 2;
  localparam int unsigned SERVICE_SLOTS = 32;
  localparam int unsigned SERVICE_SLOT_W = 5;
  localparam int unsigned SERVICE_SHIFT = 6;
  localparam int unsigned SERVICE_WORDS = (SERVICES + LANES - 1) / LANES;
  localparam int unsigned SERVICE_BANKS = (SERVICE_WORDS < 2 ** SERVICE_BANK_W) ?
      SERVICE_WORDS : 2 ** SERVICE_BANK_W;
  localparam int unsigned SERVICE_DEPTH = (SERVICE_WORDS + SERVICE_BANKS - 1) / SERVICE_BANKS;
  localparam int unsigned SERVICE_LANES = bank_lanes(SERVICES);

  localparam logic [RATE_W-1:0] RATE_RESET = '1;
  localparam logic [BURST_W-1:0] BURST_RESET = BURST_W'(16383);
  localparam logic [OVH_W-1:0] OVERHEAD_RESET = OVH_W'(20);
  localparam logic [15:0] SHP_XLEVEL_BASE = 16'hE000;

  // ==========================================================================
  // Post-reset fill and sweep counter
  // ==========================================================================

  logic [SERVICE_SLOT_W-1:0] init_count;
  logic                      init_active;
  logic [               5:0] sweep_count;
  logic [               5:0] sweep_next;
  logic                      tick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      init_count <= init_count + 1'b1;
      if (init_count == SERVICE_SLOT_W'(SERVICE_SLOTS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  assign init_active = !init_done;

  assign sweep_next  = init_done ? sweep_count + 1'b1 : sweep_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_count <= '0;
    end else begin
      sweep_count <= sweep_next;
    end
  end

  // Site and service banks read one word each at every even count
  assign tick = init_done && !sweep_count[0];

  // ==========================================================================
  // Settings in flops
  // ==========================================================================

  logic [PORTS-1:0][KINDS-1:0][SHAPE_W-1:0] shape_q;
  logic [PORTS-1:0][OVH_W-1:0]              overhead_q;

  // Read by a port index, zero past the last port
  localparam int unsigned PORT_IDX_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned PORT_SLOTS = 2 ** PORT_IDX_W;

  logic [PORT_SLOTS-1:0][KINDS-1:0][SHAPE_W-1:0] shape_padded;
  logic [PORT_SLOTS-1:0][OVH_W-1:0]              overhead_padded;

  assign shape_padded    = (PORT_SLOTS * KINDS * SHAPE_W)'(shape_q);
  assign overhead_padded = (PORT_SLOTS * OVH_W)'(overhead_q);

  // ==========================================================================
  // Charge decode
  // ==========================================================================

  logic                charge_valid;
  logic                site_charge;
  logic                service_charge;
  logic [AMOUNT_W-1:0] charge_amount_q;
  logic                port_charge_q;
  logic [  PORT_W-1:0] port_charge_port_q;
  logic                port_charge_cir_q;

  assign charge_valid   = charge.valid && init_done;
  assign site_charge    = charge_valid && int'(charge.site) < SITES;
  assign service_charge = charge_valid && int'(charge.service) < SERVICES;

  always_ff @(posedge clk) begin
    if (charge_valid) begin
      charge_amount_q <= AMOUNT_W'(charge.length) + AMOUNT_W'(overhead_padded[PORT_IDX_W'(charge.port)]);
    end
  end

  // The port buckets take a charge a cycle after the commit, from the
  // registered amount that already holds the length plus the charged port's
  // overhead, because the path from the scheduler's decision through their
  // adders does not fit in one cycle. A port's next pick comes two cycles
  // after its commit at the earliest, so its readiness still sees the charge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_charge_q <= 1'b0;
    end else begin
      port_charge_q <= charge_valid && int'(charge.port) < PORTS;
    end
  end

  always_ff @(posedge clk) begin
    if (charge_valid) begin
      port_charge_port_q <= charge.port;
      port_charge_cir_q  <= charge.port_committed;
    end
  end

  // ==========================================================================
  // Port and express buckets
  // ==========================================================================

  logic [     PORTS-1:0][KINDS-1:0][INT_W-1:0] port_level;
  logic [PORT_SLOTS-1:0][KINDS-1:0][INT_W-1:0] level_padded;

  assign level_padded = (PORT_SLOTS * KINDS * INT_W)'(port_level);

  bqt_shp_port #(
      .CFG(CFG)
  ) u_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .refresh_valid (init_done),
      .refresh_port  (sweep_count[PORT_W-1:0]),
      .refresh_next  (sweep_next[PORT_W-1:0]),
      .charge_valid  (port_charge_q),
      .charge_port   (port_charge_port_q),
      .charge_amount (charge_amount_q),
      .charge_cir    (port_charge_cir_q),
      .xcharge_valid (xcharge.valid && int'(xcharge.port) < PORTS),
      .xcharge_port  (xcharge.port),
      .xcharge_length(xcharge.length),
      .shape         (shape_q),
      .overhead      (overhead_q),
      .level         (port_level),
      .cir_ok        (port_cir_ok),
      .pir_ok        (port_pir_ok),
      .xcap_ok       (xcap_ok)
  );

  // ==========================================================================
  // Register decode
  // ==========================================================================

  typedef enum logic [1:0] {
    CSR_IDLE,
    CSR_CONFIG,
    CSR_CONFIG_DATA,
    CSR_LEVEL
  } csr_state_e;

  csr_state_e                  csr_state;
  logic                        accept;
  logic       [          15:0] offset;
  logic                        in_window;
  logic       [           1:0] field;
  logic       [    NODE_W-1:0] node;
  logic       [    SITE_W-1:0] site_node;
  logic       [ SERVICE_W-1:0] service_node;
  logic                        node_valid;
  logic                        node_port;
  logic                        node_site;
  logic       [    PORT_W-1:0] node_port_index;
  logic       [           7:0] block_port;
  logic       [           9:0] word_port;
  logic                        hit_node;
  logic                        hit_level;
  logic                        hit_xcap;
  logic                        hit_overhead;
  logic                        hit_xlevel;
  logic                        flop_config;
  logic                        flop_level;
  logic                        bank_config;
  logic                        bank_level;
  logic                        bad_access;
  logic       [CSR_DATA_W-1:0] flop_rdata;
  logic                        unused_strb;

  // Byte strobes are ignored because every write writes the whole word
  assign unused_strb = ^csr_req.strb;

  assign offset = csr_req.addr[15:0];
  assign in_window = csr_req.addr[CSR_ADDR_W-1-:4] == WIN_SHP && offset[1:0] == 2'b00;
  assign field = offset[3:2];
  assign node = offset[14:4];
  assign node_valid = int'(node) < NODES;
  assign node_port = int'(node) < PORTS;
  assign node_site = int'(node) < PORTS + SITES;
  assign site_node = SITE_W'(node - NODE_W'(PORTS));
  assign service_node = SERVICE_W'(node - NODE_W'(PORTS + SITES));
  assign node_port_index = node[PORT_W-1:0];
  assign block_port = offset[11:4];
  assign word_port = offset[11:2];

  assign hit_node = in_window && offset < SHP_XCAP_BASE && node_valid;
  assign hit_level    = in_window && offset >= SHP_LEVEL_BASE && offset < SHP_XLEVEL_BASE &&
                        node_valid && !field[1];
  assign hit_xcap     = in_window && offset[15:12] == SHP_XCAP_BASE[15:12] &&
                        int'(block_port) < PORTS && !field[1];
  assign hit_overhead = in_window && offset[15:12] == SHP_OVERHEAD[15:12] &&
                        int'(word_port) < PORTS;
  assign hit_xlevel   = in_window && offset[15:12] == SHP_XLEVEL_BASE[15:12] &&
                        int'(block_port) < PORTS && field == 2'b00;

  assign flop_config = (hit_node && node_port) || hit_xcap || hit_overhead;
  assign flop_level = (hit_level && node_port) || hit_xlevel;
  assign bank_config = hit_node && !node_port;
  assign bank_level = hit_level && !node_port;
  assign bad_access  = !init_done || (csr_req.write && (flop_level || bank_level)) ||
                       !(flop_config || flop_level || bank_config || bank_level);

  // A request is held until done, so it is taken once
  assign accept = csr_req.valid && csr_state == CSR_IDLE && !csr_rsp.done;

  always_comb begin
    logic [SHAPE_W-1:0] setting;
    logic [  INT_W-1:0] bucket;
    flop_rdata = '0;
    setting    = '0;
    bucket     = '0;
    if (hit_overhead) begin
      flop_rdata = CSR_DATA_W'(overhead_padded[PORT_IDX_W'(word_port)]);
    end else if (hit_xcap || hit_node) begin
      setting = hit_xcap ? shape_padded[PORT_IDX_W'(block_port)][XCAP] :
                           shape_padded[PORT_IDX_W'(node_port_index)][field[1]];
      flop_rdata = field[0] ? CSR_DATA_W'(setting[BURST_W-1:0]) : setting[BURST_W+:RATE_W];
    end else begin
      bucket = hit_xlevel ? level_padded[PORT_IDX_W'(block_port)][XCAP] :
                            level_padded[PORT_IDX_W'(node_port_index)][field[0]];
      flop_rdata = CSR_DATA_W'($signed(bucket));
    end
  end

  // ==========================================================================
  // Settings write
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        shape_q[port][CIR]  <= '0;
        shape_q[port][PIR]  <= {RATE_RESET, BURST_RESET};
        shape_q[port][XCAP] <= {RATE_RESET, BURST_RESET};
        overhead_q[port]    <= OVERHEAD_RESET;
      end
    end else if (accept && csr_req.write && !bad_access && flop_config) begin
      if (hit_overhead) begin
        overhead_q[word_port[PORT_W-1:0]] <= csr_req.wdata[OVH_W-1:0];
      end else if (hit_xcap && field[0]) begin
        shape_q[block_port[PORT_W-1:0]][XCAP][BURST_W-1:0] <= csr_req.wdata[BURST_W-1:0];
      end else if (hit_xcap) begin
        shape_q[block_port[PORT_W-1:0]][XCAP][BURST_W+:RATE_W] <= csr_req.wdata;
      end else if (field[0]) begin
        shape_q[node_port_index][field[1]][BURST_W-1:0] <= csr_req.wdata[BURST_W-1:0];
      end else begin
        shape_q[node_port_index][field[1]][BURST_W+:RATE_W] <= csr_req.wdata;
      end
    end
  end

  // ==========================================================================
  // Register access sequence
  // ==========================================================================

  logic                                                 target_site;
  logic [SERVICE_BANK_W-1:0]                            target_bank;
  logic [SERVICE_SLOT_W-1:0]                            target_index;
  logic [        LANE_W-1:0]                            target_lane;
  logic [               1:0]                            target_field;
  logic                                                 target_write;
  logic [    CSR_DATA_W-1:0]                            target_wdata;

  logic [    SITE_BANKS-1:0]                            site_cfg_ack;
  logic [    SITE_BANKS-1:0][CSR_DATA_W-1:0]            site_cfg_rdata;
  logic [    SITE_BANKS-1:0]                            site_level_hit;
  logic [    SITE_BANKS-1:0][           1:0][INT_W-1:0] site_level;
  logic [ SERVICE_BANKS-1:0]                            service_cfg_ack;
  logic [ SERVICE_BANKS-1:0][CSR_DATA_W-1:0]            service_cfg_rdata;
  logic [ SERVICE_BANKS-1:0]                            service_level_hit;
  logic [ SERVICE_BANKS-1:0][           1:0][INT_W-1:0] service_level;

  logic                                                 target_ack;
  logic [    CSR_DATA_W-1:0]                            target_rdata;
  logic                                                 target_level_hit;
  logic [         INT_W-1:0]                            target_level;

  always_ff @(posedge clk) begin
    if (accept) begin
      target_site  <= node_site;
      target_field <= field;
      target_write <= csr_req.write;
      target_wdata <= csr_req.wdata;
      if (node_site) begin
        target_bank  <= SERVICE_BANK_W'(site_node[LANE_W+:SITE_BANK_W]);
        target_index <= SERVICE_SLOT_W'(site_node[LANE_W+SITE_BANK_W+:SITE_SLOT_W]);
        target_lane  <= site_node[LANE_W-1:0];
      end else begin
        target_bank  <= service_node[LANE_W+:SERVICE_BANK_W];
        target_index <= service_node[LANE_W+SERVICE_BANK_W+:SERVICE_SLOT_W];
        target_lane  <= service_node[LANE_W-1:0];
      end
    end
  end

  // Only built banks are looked at, and a valid node names one of them
  always_comb begin
    target_ack       = 1'b0;
    target_rdata     = '0;
    target_level_hit = 1'b0;
    target_level     = '0;
    if (target_site) begin
      for (int bank = 0; bank < SITE_BANKS; bank++) begin
        if (int'(target_bank[SITE_BANK_W-1:0]) == bank) begin
          target_ack       = site_cfg_ack[bank];
          target_rdata     = site_cfg_rdata[bank];
          target_level_hit = site_level_hit[bank];
          target_level     = site_level[bank][target_field[0]];
        end
      end
    end else begin
      for (int bank = 0; bank < SERVICE_BANKS; bank++) begin
        if (int'(target_bank) == bank) begin
          target_ack       = service_cfg_ack[bank];
          target_rdata     = service_cfg_rdata[bank];
          target_level_hit = service_level_hit[bank];
          target_level     = service_level[bank][target_field[0]];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_state     <= CSR_IDLE;
      csr_rsp.done  <= 1'b0;
      csr_rsp.error <= 1'b0;
      csr_rsp.rdata <= '0;
    end else begin
      csr_rsp.done <= 1'b0;
      unique case (csr_state)
        CSR_IDLE: begin
          if (accept) begin
            if (bad_access || flop_config || flop_level) begin
              csr_rsp.done  <= 1'b1;
              csr_rsp.error <= bad_access;
              csr_rsp.rdata <= (bad_access || csr_req.write) ? '0 : flop_rdata;
            end else if (bank_config) begin
              csr_state <= CSR_CONFIG;
            end else begin
              csr_state <= CSR_LEVEL;
            end
          end
        end
        CSR_CONFIG: begin
          if (target_ack) begin
            if (target_write) begin
              csr_state     <= CSR_IDLE;
              csr_rsp.done  <= 1'b1;
              csr_rsp.error <= 1'b0;
              csr_rsp.rdata <= '0;
            end else begin
              csr_state <= CSR_CONFIG_DATA;
            end
          end
        end
        CSR_CONFIG_DATA: begin
          csr_state     <= CSR_IDLE;
          csr_rsp.done  <= 1'b1;
          csr_rsp.error <= 1'b0;
          csr_rsp.rdata <= target_rdata;
        end
        CSR_LEVEL: begin
          if (target_level_hit) begin
            csr_state     <= CSR_IDLE;
            csr_rsp.done  <= 1'b1;
            csr_rsp.error <= 1'b0;
            csr_rsp.rdata <= CSR_DATA_W'($signed(target_level));
          end
        end
        default: csr_state <= CSR_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Site banks
  // ==========================================================================

  logic [SITE_BANKS-1:0][SITE_DEPTH*SITE_LANES-1:0] site_bank_cir_ok;
  logic [SITE_BANKS-1:0][SITE_DEPTH*SITE_LANES-1:0] site_bank_pir_ok;

  for (genvar bank = 0; bank < SITE_BANKS; bank++) begin : g_site_bank
    bqt_shp_bank #(
        .CFG  (CFG),
        .NODES(SITES),
        .BANKS(SITE_BANKS),
        .BANK (bank),
        .SLOTS(SITE_SLOTS),
        .SHIFT(SITE_SHIFT),
        .LANES(SITE_LANES)
    ) u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .init_active  (init_active),
        .init_index   (init_count[SITE_SLOT_W-1:0]),
        .tick         (tick),
        .sweep_index  (sweep_count[1+:SITE_SLOT_W]),
        .charge_hit   (site_charge && int'(charge.site[LANE_W+:SITE_BANK_W]) == bank),
        .charge_index (charge.site[LANE_W+SITE_BANK_W+:SITE_SLOT_W]),
        .charge_lane  (charge.site[LANE_W-1:0]),
        .charge_cir   (charge.site_committed),
        .charge_amount(charge_amount_q),
        .cfg_valid    (csr_state == CSR_CONFIG && target_site && int'(target_bank) == bank),
        .cfg_write    (target_write),
        .cfg_index    (target_index[SITE_SLOT_W-1:0]),
        .cfg_lane     (target_lane),
        .cfg_field    (target_field),
        .cfg_wdata    (target_wdata),
        .cfg_ack      (site_cfg_ack[bank]),
        .cfg_rdata    (site_cfg_rdata[bank]),
        .level_index  (target_index[SITE_SLOT_W-1:0]),
        .level_lane   (target_lane),
        .level_hit    (site_level_hit[bank]),
        .level        (site_level[bank]),
        .cir_ok       (site_bank_cir_ok[bank]),
        .pir_ok       (site_bank_pir_ok[bank])
    );
  end

  for (genvar site = 0; site < SITES; site++) begin : g_site_ok
    localparam int unsigned WORD = site / LANES;
    localparam int unsigned SLOT = (WORD / SITE_BANKS) * SITE_LANES + site % LANES;
    assign site_cir_ok[site] = site_bank_cir_ok[WORD%SITE_BANKS][SLOT];
    assign site_pir_ok[site] = site_bank_pir_ok[WORD%SITE_BANKS][SLOT];
  end

  // ==========================================================================
  // Service banks
  // ==========================================================================

  logic [SERVICE_BANKS-1:0][SERVICE_DEPTH*SERVICE_LANES-1:0] service_bank_cir_ok;
  logic [SERVICE_BANKS-1:0][SERVICE_DEPTH*SERVICE_LANES-1:0] service_bank_pir_ok;

  for (genvar bank = 0; bank < SERVICE_BANKS; bank++) begin : g_service_bank
    bqt_shp_bank #(
        .CFG  (CFG),
        .NODES(SERVICES),
        .BANKS(SERVICE_BANKS),
        .BANK (bank),
        .SLOTS(SERVICE_SLOTS),
        .SHIFT(SERVICE_SHIFT),
        .LANES(SERVICE_LANES)
    ) u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .init_active  (init_active),
        .init_index   (init_count),
        .tick         (tick),
        .sweep_index  (sweep_count[1+:SERVICE_SLOT_W]),
        .charge_hit   (service_charge && int'(charge.service[LANE_W+:SERVICE_BANK_W]) == bank),
        .charge_index (charge.service[LANE_W+SERVICE_BANK_W+:SERVICE_SLOT_W]),
        .charge_lane  (charge.service[LANE_W-1:0]),
        .charge_cir   (charge.service_committed),
        .charge_amount(charge_amount_q),
        .cfg_valid    (csr_state == CSR_CONFIG && !target_site && int'(target_bank) == bank),
        .cfg_write    (target_write),
        .cfg_index    (target_index),
        .cfg_lane     (target_lane),
        .cfg_field    (target_field),
        .cfg_wdata    (target_wdata),
        .cfg_ack      (service_cfg_ack[bank]),
        .cfg_rdata    (service_cfg_rdata[bank]),
        .level_index  (target_index),
        .level_lane   (target_lane),
        .level_hit    (service_level_hit[bank]),
        .level        (service_level[bank]),
        .cir_ok       (service_bank_cir_ok[bank]),
        .pir_ok       (service_bank_pir_ok[bank])
    );
  end

  for (genvar service = 0; service < SERVICES; service++) begin : g_service_ok
    localparam int unsigned WORD = service / LANES;
    localparam int unsigned SLOT = (WORD / SERVICE_BANKS) * SERVICE_LANES + service % LANES;
    assign service_cir_ok[service] = service_bank_cir_ok[WORD%SERVICE_BANKS][SLOT];
    assign service_pir_ok[service] = service_bank_pir_ok[WORD%SERVICE_BANKS][SLOT];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  logic [7:0] csr_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_wait <= '0;
    end else if (!csr_req.valid || csr_rsp.done) begin
      csr_wait <= '0;
    end else if (csr_wait != '1) begin
      csr_wait <= csr_wait + 1'b1;
    end
  end

  bqt_shp_charge_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) charge.valid |=> !charge.valid)
  else $error("bqt_shp: charges in consecutive cycles");

  bqt_shp_charge_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      charge.valid |-> int'(charge.port) < PORTS && int'(charge.site) < SITES &&
                       int'(charge.service) < SERVICES)
  else $error("bqt_shp: charge names a node beyond the configuration");

  bqt_shp_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !charge.valid && !xcharge.valid)
  else $error("bqt_shp: charge before the buckets are filled");

  bqt_shp_csr_bound :
  assert property (@(posedge clk) disable iff (!rst_n) csr_wait <= 8'd64)
  else $error("bqt_shp: register access open for more than 64 cycles");

  bqt_shp_csr_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rsp.done |=> !csr_rsp.done)
  else $error("bqt_shp: done held for two cycles");

  bqt_shp_csr_state :
  assert property (@(posedge clk) disable iff (!rst_n) csr_state != CSR_IDLE |-> csr_req.valid)
  else $error("bqt_shp: request dropped before done");

`endif

endmodule
