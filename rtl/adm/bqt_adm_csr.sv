// ============================================================================
// bqt_adm_csr.sv
// Admission registers and queue configuration access
// ============================================================================

module bqt_adm_csr
  import bqt_pkg::*;
#(
    parameter  bqt_cfg_t    CFG         = BQT_CFG_FULL,
    parameter  type         csr_req_t   = bqt_csr_req_t,
    parameter  type         csr_rsp_t   = bqt_csr_rsp_t,
    parameter  int unsigned PAIR_W      = 5,
    localparam int unsigned PAIRS       = cfg_pairs(CFG),
    localparam int unsigned PROFILES    = CFG.wred_profiles,
    localparam int unsigned WRED_COLORS = 3,
    localparam int unsigned QUEUES      = cfg_queues(CFG),
    localparam int unsigned QADDR_W     = $clog2(QUEUES),
    localparam int unsigned QCFG_W      = 10
) (
    input logic clk,
    input logic rst_n,
    input logic core_ready,

    // Register access
    input  csr_req_t csr_req,
    output csr_rsp_t csr_rsp,

    // Configuration
    output logic [          7:0]                               lossless_cfg,
    output logic [  COUNT_W-1:0]                               shared_limit,
    output logic [  COUNT_W-1:0]                               express_limit,
    output logic [    LEN_W-1:0]                               express_max_len,
    output logic [CFG.ports-1:0][      LEN_W-1:0]              port_max_len,
    output logic [    PAIRS-1:0][    COUNT_W-1:0]              xoff_thresh,
    output logic [    PAIRS-1:0][    COUNT_W-1:0]              xon_thresh,
    output logic [    PAIRS-1:0][    COUNT_W-1:0]              headroom_limit,
    output logic [ PROFILES-1:0][WRED_COLORS-1:0][COUNT_W-1:0] wred_min,
    output logic [ PROFILES-1:0][WRED_COLORS-1:0][COUNT_W-1:0] wred_max,
    output logic [ PROFILES-1:0][WRED_COLORS-1:0][       31:0] wred_slope,
    output logic [ PROFILES-1:0][            3:0]              wred_weight,

    // Status
    input logic [  COUNT_W-1:0]              shared_used,
    input logic [  COUNT_W-1:0]              headroom_used,
    input logic [  COUNT_W-1:0]              express_used,
    input logic [CFG.ports-1:0][COUNT_W-1:0] express_port_used,
    input logic [    PAIRS-1:0][COUNT_W-1:0] pair_shared,
    input logic [    PAIRS-1:0][COUNT_W-1:0] pair_headroom,
    input logic [    PAIRS-1:0]              pair_xoff,
    input logic [    PAIRS-1:0][       31:0] xoff_count,
    input logic [    PAIRS-1:0][COUNT_W-1:0] headroom_hwm,

    // Side effects of writes
    output logic              lfsr_write,
    output logic [      31:0] lfsr_wdata,
    input  logic [      31:0] lfsr_value,
    output logic              hwm_clear,
    output logic [PAIR_W-1:0] hwm_clear_pair,

    // Queue configuration table
    input  logic               qcfg_slot,
    output logic               qcfg_valid,
    output logic               qcfg_write,
    output logic [QADDR_W-1:0] qcfg_index,
    output logic [ QCFG_W-1:0] qcfg_wdata,
    input  logic [ QCFG_W-1:0] qcfg_rdata
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam int unsigned PROFILE_W = (PROFILES > 1) ? $clog2(PROFILES) : 1;
  localparam int unsigned PORT_SEL_W = (CFG.ports > 1) ? $clog2(CFG.ports) : 1;

  // The pair statistics use an 8-byte stride so that 32 pairs end below the
  // WRED profiles at 0x0400.
  localparam int unsigned PAIR_STRIDE = 16;
  localparam int unsigned PSTAT_STRIDE = 8;
  localparam int unsigned PROFILE_STRIDE = 64;

  localparam logic [COUNT_W-1:0] SHARED_LIMIT_RESET = 15'd14336;
  localparam logic [COUNT_W-1:0] EXPRESS_LIMIT_RESET = 15'd2048;
  localparam logic [LEN_W-1:0] EXPRESS_MAX_RESET = 14'd2048;
  localparam logic [LEN_W-1:0] PORT_MAX_RESET = 14'd9216;
  localparam logic [COUNT_W-1:0] THRESH_RESET = '1;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_LOSSLESS,
    SEL_SHARED_LIMIT,
    SEL_EXPRESS_LIMIT,
    SEL_EXPRESS_MAX,
    SEL_SHARED_USED,
    SEL_HEADROOM_USED,
    SEL_EXPRESS_USED,
    SEL_LFSR,
    SEL_PORT_MAX,
    SEL_XPORT_USED,
    SEL_XOFF,
    SEL_XON,
    SEL_HEADROOM,
    SEL_PAIR_STATUS,
    SEL_XOFF_COUNT,
    SEL_HWM,
    SEL_WRED_MIN,
    SEL_WRED_MAX,
    SEL_WRED_SLOPE,
    SEL_WRED_WEIGHT,
    SEL_QCFG
  } select_e;

  logic    [           3:0] window;
  logic    [          15:0] offset;
  select_e                  sel;
  logic    [PORT_SEL_W-1:0] port_sel;
  logic    [    PAIR_W-1:0] pair_sel;
  logic    [ PROFILE_W-1:0] profile_sel;
  logic    [           1:0] color_sel;
  logic    [           1:0] word_sel;
  logic                     read_only;

  // Every base below is aligned to the size of its block, so the index
  // fields are plain bit fields of the offset.
  assign window = csr_req.addr[CSR_ADDR_W-1:16];
  assign offset = csr_req.addr[15:0];
  assign color_sel = offset[5:4];
  assign word_sel = offset[3:2];

  always_comb begin
    sel         = SEL_NONE;
    port_sel    = offset[2+:PORT_SEL_W];
    pair_sel    = PAIR_W'(offset[9:4] - 6'(ADM_PAIR_BASE >> 4));
    profile_sel = offset[6+:PROFILE_W];
    if (offset[1:0] == 2'b00) begin
      if (window == WIN_ADM) begin
        case (offset)
          ADM_LOSSLESS:    sel = SEL_LOSSLESS;
          ADM_SHARED_LIM:  sel = SEL_SHARED_LIMIT;
          ADM_EXPRESS_LIM: sel = SEL_EXPRESS_LIMIT;
          ADM_EXPRESS_MAX: sel = SEL_EXPRESS_MAX;
          ADM_SHARED_USED: sel = SEL_SHARED_USED;
          ADM_HEAD_USED:   sel = SEL_HEADROOM_USED;
          ADM_EXPR_USED:   sel = SEL_EXPRESS_USED;
          ADM_LFSR:        sel = SEL_LFSR;
          default:         sel = SEL_NONE;
        endcase
        if ((offset >= ADM_PORT_MAX) && (offset < ADM_PORT_MAX + 16'(4 * CFG.ports))) begin
          sel = SEL_PORT_MAX;
        end
        if ((offset >= ADM_XPORT_USED) && (offset < ADM_XPORT_USED + 16'(4 * CFG.ports))) begin
          sel = SEL_XPORT_USED;
        end
        if ((offset >= ADM_PAIR_BASE) && (offset < ADM_PAIR_BASE + 16'(PAIR_STRIDE * PAIRS))) begin
          case (word_sel)
            2'd0:    sel = SEL_XOFF;
            2'd1:    sel = SEL_XON;
            2'd2:    sel = SEL_HEADROOM;
            default: sel = SEL_PAIR_STATUS;
          endcase
        end
        if ((offset >= ADM_PSTAT_BASE) && (offset < ADM_PSTAT_BASE + 16'(PSTAT_STRIDE * PAIRS)))
        begin
          pair_sel = offset[3+:PAIR_W];
          sel = offset[2] ? SEL_HWM : SEL_XOFF_COUNT;
        end
        if ((offset >= ADM_WRED_BASE)
            && (offset < ADM_WRED_BASE + 16'(PROFILE_STRIDE * PROFILES))) begin
          if (color_sel != 2'd3) begin
            case (word_sel)
              2'd0:    sel = SEL_WRED_MIN;
              2'd1:    sel = SEL_WRED_MAX;
              2'd2:    sel = SEL_WRED_SLOPE;
              default: sel = SEL_NONE;
            endcase
          end else begin
            sel = (word_sel == 2'd0) ? SEL_WRED_WEIGHT : SEL_NONE;
          end
        end
      end else if (window == WIN_ADM_QCFG) begin
        if (offset[15:2] < 14'(QUEUES)) sel = SEL_QCFG;
      end
    end
  end

  assign read_only = (sel == SEL_SHARED_USED) || (sel == SEL_HEADROOM_USED)
      || (sel == SEL_EXPRESS_USED) || (sel == SEL_XPORT_USED) || (sel == SEL_PAIR_STATUS)
      || (sel == SEL_XOFF_COUNT);

  // ==========================================================================
  // Read data
  // ==========================================================================

  // The decode is registered before the read mux, which keeps the address
  // decode and the wide select out of one cycle. Reads have no rate target.
  logic                     start;
  select_e                  sel_q;
  logic    [PORT_SEL_W-1:0] port_sel_q;
  logic    [    PAIR_W-1:0] pair_sel_q;
  logic    [ PROFILE_W-1:0] profile_sel_q;
  logic    [           1:0] color_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q         <= SEL_NONE;
      port_sel_q    <= '0;
      pair_sel_q    <= '0;
      profile_sel_q <= '0;
      color_sel_q   <= '0;
    end else if (start) begin
      sel_q         <= sel;
      port_sel_q    <= port_sel;
      pair_sel_q    <= pair_sel;
      profile_sel_q <= profile_sel;
      color_sel_q   <= color_sel;
    end
  end

  // Tables widened to every value of their index, zero past the last entry.
  // The WRED colors take a fourth entry for the same reason.
  localparam int unsigned PORT_SLOTS = 2 ** PORT_SEL_W;
  localparam int unsigned PAIR_SLOTS = 2 ** PAIR_W;
  localparam int unsigned PROFILE_SLOTS = 2 ** PROFILE_W;
  localparam int unsigned COLOR_SLOTS = 4;

  logic [   PORT_SLOTS-1:0][      LEN_W-1:0]              port_max_padded;
  logic [   PORT_SLOTS-1:0][    COUNT_W-1:0]              xport_used_padded;
  logic [   PAIR_SLOTS-1:0][    COUNT_W-1:0]              xoff_padded;
  logic [   PAIR_SLOTS-1:0][    COUNT_W-1:0]              xon_padded;
  logic [   PAIR_SLOTS-1:0][    COUNT_W-1:0]              headroom_padded;
  logic [   PAIR_SLOTS-1:0]                               pair_xoff_padded;
  logic [   PAIR_SLOTS-1:0][    COUNT_W-1:0]              pair_headroom_padded;
  logic [   PAIR_SLOTS-1:0][    COUNT_W-1:0]              pair_shared_padded;
  logic [   PAIR_SLOTS-1:0][           31:0]              xoff_count_padded;
  logic [   PAIR_SLOTS-1:0][    COUNT_W-1:0]              hwm_padded;
  logic [PROFILE_SLOTS-1:0][COLOR_SLOTS-1:0][COUNT_W-1:0] wred_min_padded;
  logic [PROFILE_SLOTS-1:0][COLOR_SLOTS-1:0][COUNT_W-1:0] wred_max_padded;
  logic [PROFILE_SLOTS-1:0][COLOR_SLOTS-1:0][       31:0] wred_slope_padded;
  logic [PROFILE_SLOTS-1:0][            3:0]              wred_weight_padded;

  assign port_max_padded      = (PORT_SLOTS * LEN_W)'(port_max_len);
  assign xport_used_padded    = (PORT_SLOTS * COUNT_W)'(express_port_used);
  assign xoff_padded          = (PAIR_SLOTS * COUNT_W)'(xoff_thresh);
  assign xon_padded           = (PAIR_SLOTS * COUNT_W)'(xon_thresh);
  assign headroom_padded      = (PAIR_SLOTS * COUNT_W)'(headroom_limit);
  assign pair_xoff_padded     = PAIR_SLOTS'(pair_xoff);
  assign pair_headroom_padded = (PAIR_SLOTS * COUNT_W)'(pair_headroom);
  assign pair_shared_padded   = (PAIR_SLOTS * COUNT_W)'(pair_shared);
  assign xoff_count_padded    = (PAIR_SLOTS * 32)'(xoff_count);
  assign hwm_padded           = (PAIR_SLOTS * COUNT_W)'(headroom_hwm);
  assign wred_weight_padded   = (PROFILE_SLOTS * 4)'(wred_weight);

  always_comb begin
    wred_min_padded   = '0;
    wred_max_padded   = '0;
    wred_slope_padded = '0;
    for (int f = 0; f < PROFILES; f++) begin
      for (int k = 0; k < WRED_COLORS; k++) begin
        wred_min_padded[f][k]   = wred_min[f][k];
        wred_max_padded[f][k]   = wred_max[f][k];
        wred_slope_padded[f][k] = wred_slope[f][k];
      end
    end
  end

  logic [CSR_DATA_W-1:0] read_data;

  // Each table is read by its index rather than by a loop of compares, which
  // built a priority chain through every entry. The decode only selects an
  // index inside its table.
  always_comb begin
    read_data = '0;
    case (sel_q)
      SEL_LOSSLESS:      read_data = 32'(lossless_cfg);
      SEL_SHARED_LIMIT:  read_data = 32'(shared_limit);
      SEL_EXPRESS_LIMIT: read_data = 32'(express_limit);
      SEL_EXPRESS_MAX:   read_data = 32'(express_max_len);
      SEL_SHARED_USED:   read_data = 32'(shared_used);
      SEL_HEADROOM_USED: read_data = 32'(headroom_used);
      SEL_EXPRESS_USED:  read_data = 32'(express_used);
      SEL_LFSR:          read_data = lfsr_value;
      SEL_PORT_MAX:      read_data = 32'(port_max_padded[port_sel_q]);
      SEL_XPORT_USED:    read_data = 32'(xport_used_padded[port_sel_q]);
      SEL_XOFF:          read_data = 32'(xoff_padded[pair_sel_q]);
      SEL_XON:           read_data = 32'(xon_padded[pair_sel_q]);
      SEL_HEADROOM:      read_data = 32'(headroom_padded[pair_sel_q]);
      SEL_PAIR_STATUS: begin
        read_data = {
          pair_xoff_padded[pair_sel_q],
          pair_headroom_padded[pair_sel_q],
          1'b0,
          pair_shared_padded[pair_sel_q]
        };
      end
      SEL_XOFF_COUNT:    read_data = xoff_count_padded[pair_sel_q];
      SEL_HWM:           read_data = 32'(hwm_padded[pair_sel_q]);
      SEL_WRED_MIN:      read_data = 32'(wred_min_padded[profile_sel_q][color_sel_q]);
      SEL_WRED_MAX:      read_data = 32'(wred_max_padded[profile_sel_q][color_sel_q]);
      SEL_WRED_SLOPE:    read_data = wred_slope_padded[profile_sel_q][color_sel_q];
      SEL_WRED_WEIGHT:   read_data = 32'(wred_weight_padded[profile_sel_q]);
      default:           read_data = '0;
    endcase
  end

  // ==========================================================================
  // Access sequence
  // ==========================================================================

  typedef enum logic [2:0] {
    ACCESS_IDLE,
    ACCESS_DECODE,
    ACCESS_SLOT,
    ACCESS_READ,
    ACCESS_DONE
  } access_e;

  access_e                  state_q;
  logic                     error_q;
  logic    [CSR_DATA_W-1:0] rdata_q;
  logic                     refuse;
  logic                     flop_write;

  assign start = (state_q == ACCESS_IDLE) && csr_req.valid;
  assign refuse = !core_ready || (sel == SEL_NONE) || (csr_req.write && read_only);
  assign flop_write = start && !refuse && csr_req.write && (sel != SEL_QCFG);

  assign qcfg_valid = (state_q == ACCESS_SLOT) && qcfg_slot;
  assign qcfg_write = csr_req.write;
  assign qcfg_index = offset[2+:QADDR_W];
  assign qcfg_wdata = csr_req.wdata[QCFG_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ACCESS_IDLE;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      case (state_q)
        ACCESS_IDLE: begin
          if (csr_req.valid) begin
            error_q <= refuse;
            rdata_q <= '0;
            state_q <= (!refuse && (sel == SEL_QCFG)) ? ACCESS_SLOT : ACCESS_DECODE;
          end
        end
        ACCESS_DECODE: begin
          rdata_q <= (error_q || csr_req.write) ? '0 : read_data;
          state_q <= ACCESS_DONE;
        end
        ACCESS_SLOT: begin
          if (qcfg_slot) state_q <= csr_req.write ? ACCESS_DONE : ACCESS_READ;
        end
        ACCESS_READ: begin
          rdata_q <= 32'(qcfg_rdata);
          state_q <= ACCESS_DONE;
        end
        default: state_q <= ACCESS_IDLE;
      endcase
    end
  end

  always_comb begin
    csr_rsp       = '0;
    csr_rsp.done  = (state_q == ACCESS_DONE);
    csr_rsp.error = error_q;
    csr_rsp.rdata = rdata_q;
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lossless_cfg    <= '0;
      shared_limit    <= SHARED_LIMIT_RESET;
      express_limit   <= EXPRESS_LIMIT_RESET;
      express_max_len <= EXPRESS_MAX_RESET;
      port_max_len    <= {CFG.ports{PORT_MAX_RESET}};
      xoff_thresh     <= {PAIRS{THRESH_RESET}};
      xon_thresh      <= '0;
      headroom_limit  <= '0;
      wred_min        <= {(PROFILES * WRED_COLORS) {THRESH_RESET}};
      wred_max        <= {(PROFILES * WRED_COLORS) {THRESH_RESET}};
      wred_slope      <= '0;
      wred_weight     <= '0;
    end else if (flop_write) begin
      case (sel)
        SEL_LOSSLESS:      lossless_cfg <= csr_req.wdata[7:0];
        SEL_SHARED_LIMIT:  shared_limit <= csr_req.wdata[COUNT_W-1:0];
        SEL_EXPRESS_LIMIT: express_limit <= csr_req.wdata[COUNT_W-1:0];
        SEL_EXPRESS_MAX:   express_max_len <= csr_req.wdata[LEN_W-1:0];
        SEL_PORT_MAX: begin
          for (int p = 0; p < CFG.ports; p++) begin
            if (port_sel == PORT_SEL_W'(p)) port_max_len[p] <= csr_req.wdata[LEN_W-1:0];
          end
        end
        SEL_XOFF, SEL_XON, SEL_HEADROOM: begin
          for (int i = 0; i < PAIRS; i++) begin
            if (pair_sel == PAIR_W'(i)) begin
              if (sel == SEL_XOFF) xoff_thresh[i] <= csr_req.wdata[COUNT_W-1:0];
              if (sel == SEL_XON) xon_thresh[i] <= csr_req.wdata[COUNT_W-1:0];
              if (sel == SEL_HEADROOM) headroom_limit[i] <= csr_req.wdata[COUNT_W-1:0];
            end
          end
        end
        SEL_WRED_MIN, SEL_WRED_MAX, SEL_WRED_SLOPE, SEL_WRED_WEIGHT: begin
          for (int f = 0; f < PROFILES; f++) begin
            if (profile_sel == PROFILE_W'(f)) begin
              if (sel == SEL_WRED_WEIGHT) wred_weight[f] <= csr_req.wdata[3:0];
              for (int k = 0; k < WRED_COLORS; k++) begin
                if (color_sel == 2'(k)) begin
                  if (sel == SEL_WRED_MIN) wred_min[f][k] <= csr_req.wdata[COUNT_W-1:0];
                  if (sel == SEL_WRED_MAX) wred_max[f][k] <= csr_req.wdata[COUNT_W-1:0];
                  if (sel == SEL_WRED_SLOPE) wred_slope[f][k] <= csr_req.wdata;
                end
              end
            end
          end
        end
        default:           ;
      endcase
    end
  end

  assign lfsr_write = flop_write && (sel == SEL_LFSR);
  assign lfsr_wdata = csr_req.wdata;
  assign hwm_clear = flop_write && (sel == SEL_HWM);
  assign hwm_clear_pair = pair_sel;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_adm_csr_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rsp.done |=> !csr_rsp.done)
  else $error("register answer longer than one cycle");

  bqt_adm_csr_done_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rsp.done |-> csr_req.valid)
  else $error("register answer without a request");

  bqt_adm_csr_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
        csr_req.valid && !csr_rsp.done |=> csr_req.valid && $stable(
      csr_req
  ))
  else $error("register request changed before its answer");

  // The decode keeps every table read inside its table, so no padded entry
  // is read
  logic port_read;
  logic pair_read;
  logic profile_read;

  assign port_read = sel_q == SEL_PORT_MAX || sel_q == SEL_XPORT_USED;
  assign pair_read = sel_q == SEL_XOFF || sel_q == SEL_XON || sel_q == SEL_HEADROOM ||
      sel_q == SEL_PAIR_STATUS || sel_q == SEL_XOFF_COUNT || sel_q == SEL_HWM;
  assign profile_read = sel_q == SEL_WRED_MIN || sel_q == SEL_WRED_MAX ||
      sel_q == SEL_WRED_SLOPE || sel_q == SEL_WRED_WEIGHT;

  bqt_adm_csr_read_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ACCESS_DECODE |-> (!port_read || 32'(port_sel_q) < CFG.ports) &&
      (!pair_read || 32'(pair_sel_q) < PAIRS) && (!profile_read || 32'(profile_sel_q) < PROFILES) &&
      (sel_q == SEL_WRED_WEIGHT || !profile_read || 32'(color_sel_q) < WRED_COLORS))
  else $error("register read past the end of its table");

  bqt_adm_qcfg_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) qcfg_valid |-> qcfg_slot)
  else $error("queue configuration access outside the spare slot");
`endif

endmodule
