// ============================================================================
// bqt_cls_police_csr.sv
// Policer register window: profiles, policers and levels
// ============================================================================

module bqt_cls_police_csr
  import bqt_pkg::CSR_ADDR_W;
  import bqt_pkg::CSR_DATA_W;
  import bqt_cls_pkg::*;
#(
    parameter  bqt_cls_cfg_t CFG             = BQT_CLS_CFG_FULL,
    parameter  type          csr_req_t       = bqt_pkg::bqt_csr_req_t,
    parameter  type          csr_rsp_t       = bqt_pkg::bqt_csr_rsp_t,
    parameter  type          profile_t       = logic,
    parameter  type          policer_t       = logic,
    localparam int unsigned  CLASS_INDEX_W   = index_w(cfg_policers(CFG)),
    localparam int unsigned  SERVICE_INDEX_W = index_w(CFG.services),
    localparam int unsigned  PROFILE_INDEX_W = index_w(CFG.profiles)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic slot_start,

    // Stamp of a policer write
    input logic [TIME_W-1:0] bound,

    // Register access
    input  csr_req_t csr_req,
    output csr_rsp_t csr_rsp,

    // Policer state, second cycle of a slot, data two cycles later
    output logic                           class_read,
    output logic                           class_write,
    output logic     [  CLASS_INDEX_W-1:0] class_index,
    input  policer_t                       class_rdata,
    output logic                           service_read,
    output logic                           service_write,
    output logic     [SERVICE_INDEX_W-1:0] service_index,
    input  policer_t                       service_rdata,
    output policer_t                       policer_wdata,

    // Profiles, same timing
    output logic                           profile_read,
    output logic                           profile_write,
    output logic     [PROFILE_INDEX_W-1:0] profile_index,
    output profile_t                       profile_wdata,
    input  profile_t                       profile_rdata
);

  // ==========================================================================
  // Sizes and map
  // ==========================================================================

  localparam int unsigned POLICERS = cfg_policers(CFG);
  localparam int unsigned SERVICES = CFG.services;
  localparam int unsigned PROFILES = CFG.profiles;
  localparam int unsigned INDEX_W = (CLASS_INDEX_W > SERVICE_INDEX_W) ? CLASS_INDEX_W :
      SERVICE_INDEX_W;

  localparam logic [1:0] FIELD_CIR = 2'd0;
  localparam logic [1:0] FIELD_PIR = 2'd1;
  localparam logic [1:0] FIELD_CBS = 2'd2;
  localparam logic [1:0] FIELD_PBS = 2'd3;

  // ==========================================================================
  // Decode
  // ==========================================================================

  typedef enum logic [2:0] {
    ACCESS_NONE,
    ACCESS_STAGE,
    ACCESS_LEVEL,
    ACCESS_PROFILE_READ,
    ACCESS_PROFILE_COMMIT,
    ACCESS_POLICER_READ,
    ACCESS_POLICER_WRITE
  } access_e;

  logic    [15:0] offset;
  logic           in_window;
  logic    [ 1:0] field;
  logic    [ 7:0] profile_number;
  logic    [ 9:0] service_number;
  logic    [12:0] class_number;
  logic           hit_profile;
  logic           hit_service;
  logic           hit_class;
  logic           hit_level;
  access_e        access;
  logic           accept;

  // Every RAM step falls in the second cycle of a slot, which frames and
  // sweeps leave free: the first read or write, then two cycles later the
  // read data and, for a policer write, the state write with the bursts.
  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_WAIT,
    STATE_READ,
    STATE_DATA
  } state_e;

  state_e state;
  logic   unused_req;
  logic   unused_read;

  // Byte strobes are ignored because every write writes the whole word
  assign unused_req = ^csr_req.strb;

  assign offset = csr_req.addr[15:0];
  assign in_window = csr_req.addr[CSR_ADDR_W-1-:4] == CLS_WIN_POLICE && offset[1:0] == 2'b00;
  assign field = offset[3:2];
  assign profile_number = offset[11:4];
  assign service_number = offset[11:2];
  assign class_number = offset[14:2];

  assign hit_profile    = in_window && offset[15:12] == CLS_PROF_BASE[15:12] &&
                          int'(profile_number) < PROFILES;
  assign hit_service    = in_window && offset[15:12] == CLS_SPOL_BASE[15:12] &&
                          int'(service_number) < SERVICES;
  assign hit_class = in_window && offset[15] == CLS_CPOL_BASE[15] && int'(class_number) < POLICERS;
  assign hit_level = in_window && (offset == CLS_LEVEL_C || offset == CLS_LEVEL_P);

  always_comb begin
    access = ACCESS_NONE;
    if (!init_done) begin
      access = ACCESS_NONE;
    end else if (hit_profile && csr_req.write) begin
      access = (field == FIELD_PBS) ? ACCESS_PROFILE_COMMIT : ACCESS_STAGE;
    end else if (hit_profile) begin
      access = ACCESS_PROFILE_READ;
    end else if ((hit_service || hit_class) && csr_req.write) begin
      access = ACCESS_POLICER_WRITE;
    end else if (hit_service || hit_class) begin
      access = ACCESS_POLICER_READ;
    end else if (hit_level && !csr_req.write) begin
      access = ACCESS_LEVEL;
    end
  end

  // ==========================================================================
  // Staged profile words and captured levels
  // ==========================================================================

  logic [ RATE_W-1:0] staged_cir;
  logic [ RATE_W-1:0] staged_pir;
  logic [BURST_W-1:0] staged_cbs;
  logic [BURST_W-1:0] level_c;
  logic [BURST_W-1:0] level_p;

  assign accept = csr_req.valid && !csr_rsp.done && state == STATE_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_cir <= '0;
      staged_pir <= '0;
      staged_cbs <= '0;
    end else if (accept && access == ACCESS_STAGE) begin
      unique case (field)
        FIELD_CIR: staged_cir <= csr_req.wdata;
        FIELD_PIR: staged_pir <= csr_req.wdata;
        default:   staged_cbs <= csr_req.wdata[BURST_W-1:0];
      endcase
    end
  end

  // ==========================================================================
  // Access sequence
  // ==========================================================================

  access_e                   target_access;
  logic                      target_class;
  logic     [   INDEX_W-1:0] target_index;
  logic     [           1:0] target_field;
  logic     [CSR_DATA_W-1:0] target_wdata;
  logic                      first_step;
  logic                      data_step;
  policer_t                  read_state;
  logic     [CSR_DATA_W-1:0] profile_field;

  always_ff @(posedge clk) begin
    if (accept) begin
      target_access <= access;
      target_class  <= offset[15];
      target_index  <= offset[15] ? INDEX_W'(class_number) : INDEX_W'(service_number);
      target_field  <= field;
      target_wdata  <= csr_req.wdata;
      if (hit_profile) begin
        target_index <= INDEX_W'(profile_number);
      end
    end
  end

  assign first_step = state == STATE_WAIT && !slot_start;
  assign data_step  = state == STATE_DATA;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
    end else begin
      unique case (state)
        STATE_IDLE: begin
          if (accept && (access == ACCESS_PROFILE_READ || access == ACCESS_PROFILE_COMMIT ||
                         access == ACCESS_POLICER_READ || access == ACCESS_POLICER_WRITE)) begin
            state <= STATE_WAIT;
          end
        end
        STATE_WAIT: begin
          if (first_step) begin
            state <= (target_access == ACCESS_PROFILE_COMMIT) ? STATE_IDLE : STATE_READ;
          end
        end
        STATE_READ: state <= STATE_DATA;
        default:    state <= STATE_IDLE;
      endcase
    end
  end

  // RAM steps
  assign profile_read = first_step && (target_access == ACCESS_PROFILE_READ ||
                                       target_access == ACCESS_POLICER_WRITE);
  assign profile_write = first_step && target_access == ACCESS_PROFILE_COMMIT;
  assign profile_index = (target_access == ACCESS_POLICER_WRITE) ?
      target_wdata[PROFILE_INDEX_W-1:0] : PROFILE_INDEX_W'(target_index);
  assign profile_wdata = '{
          adjust: target_wdata[31:24],
          pbs: target_wdata[BURST_W-1:0],
          cbs: staged_cbs,
          pir: staged_pir,
          cir: staged_cir
      };

  assign class_read = first_step && target_access == ACCESS_POLICER_READ && target_class;
  assign service_read = first_step && target_access == ACCESS_POLICER_READ && !target_class;
  assign class_write = data_step && target_access == ACCESS_POLICER_WRITE && target_class;
  assign service_write = data_step && target_access == ACCESS_POLICER_WRITE && !target_class;
  assign class_index = CLASS_INDEX_W'(target_index);
  assign service_index = SERVICE_INDEX_W'(target_index);

  // A written policer starts full at the bursts of its new profile. Profile 0
  // counts as all zero, so its policers start empty.
  logic pass_profile;

  assign pass_profile = target_wdata[PROFILE_INDEX_W-1:0] == '0;

  assign policer_wdata = '{
          profile: target_wdata[PROFILE_INDEX_W-1:0],
          stamp: bound,
          peak: pass_profile ? '0 : {profile_rdata.pbs, {RATE_FRAC_W{1'b0}}},
          committed: pass_profile ? '0 : {profile_rdata.cbs, {RATE_FRAC_W{1'b0}}}
      };

  assign read_state = target_class ? class_rdata : service_rdata;

  // Stamps are not readable, and PBS words have no bits 23:21
  assign unused_read = ^{read_state.stamp, target_wdata[CSR_DATA_W-ADJUST_W-1:BURST_W]};

  always_comb begin
    unique case (target_field)
      FIELD_CIR: profile_field = profile_rdata.cir;
      FIELD_PIR: profile_field = profile_rdata.pir;
      FIELD_CBS: profile_field = CSR_DATA_W'(profile_rdata.cbs);
      default:
      profile_field = {
        profile_rdata.adjust, {(CSR_DATA_W - ADJUST_W - BURST_W) {1'b0}}, profile_rdata.pbs
      };
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_c <= '0;
      level_p <= '0;
    end else if (data_step && target_access == ACCESS_POLICER_READ) begin
      level_c <= read_state.committed[TOKEN_W-1-:BURST_W];
      level_p <= read_state.peak[TOKEN_W-1-:BURST_W];
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rsp <= '0;
    end else begin
      csr_rsp.done <= 1'b0;
      if (accept && access == ACCESS_NONE) begin
        csr_rsp.done  <= 1'b1;
        csr_rsp.error <= 1'b1;
        csr_rsp.rdata <= '0;
      end else if (accept && (access == ACCESS_STAGE || access == ACCESS_LEVEL)) begin
        csr_rsp.done <= 1'b1;
        csr_rsp.error <= 1'b0;
        csr_rsp.rdata <= (access == ACCESS_LEVEL) ? CSR_DATA_W'(offset[2] ? level_p : level_c) : '0;
      end else if ((first_step && target_access == ACCESS_PROFILE_COMMIT) || data_step) begin
        csr_rsp.done  <= 1'b1;
        csr_rsp.error <= 1'b0;
        csr_rsp.rdata <= '0;
        if (data_step && target_access == ACCESS_PROFILE_READ) begin
          csr_rsp.rdata <= profile_field;
        end else if (data_step && target_access == ACCESS_POLICER_READ) begin
          csr_rsp.rdata <= CSR_DATA_W'(read_state.profile);
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  logic [3:0] csr_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_wait <= '0;
    end else if (!csr_req.valid || csr_rsp.done) begin
      csr_wait <= '0;
    end else if (csr_wait != '1) begin
      csr_wait <= csr_wait + 1'b1;
    end
  end

  // A request first seen in the IDLE state is answered within five cycles
  bqt_cls_police_csr_bound :
  assert property (@(posedge clk) disable iff (!rst_n) csr_wait <= 4'd5)
  else $error("bqt_cls_police_csr: register access open for more than five cycles");

  bqt_cls_police_csr_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rsp.done |=> !csr_rsp.done)
  else $error("bqt_cls_police_csr: done held for two cycles");

  bqt_cls_police_csr_held :
  assert property (@(posedge clk) disable iff (!rst_n) state != STATE_IDLE |-> csr_req.valid)
  else $error("bqt_cls_police_csr: request dropped before done");

  bqt_cls_police_csr_phase :
  assert property (@(posedge clk) disable iff (!rst_n) state == STATE_DATA |-> !slot_start)
  else $error("bqt_cls_police_csr: data step in the first cycle of a slot");

`endif

endmodule
