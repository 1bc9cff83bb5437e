// ============================================================================
// bqt_cls_regs_svc.sv
// Per-service color counters in RAM
// ============================================================================

module bqt_cls_regs_svc
  import bqt_pkg::CSR_DATA_W;
  import bqt_pkg::COLOR_W;
  import bqt_cls_pkg::*;
#(
    parameter bqt_cls_cfg_t CFG        = BQT_CLS_CFG_FULL,
    parameter type          csr_req_t  = bqt_pkg::bqt_csr_req_t,
    parameter type          csr_rsp_t  = bqt_pkg::bqt_csr_rsp_t,
    parameter type          svc_stat_t = bqt_cls_svc_stat_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    input svc_stat_t svc_stat,

    input  csr_req_t csr_req,
    output csr_rsp_t csr_rsp
);

  // ==========================================================================
  // Sizes and formats
  // ==========================================================================

  localparam int unsigned SERVICES = CFG.services;
  localparam int unsigned SERVICE_IW = index_w(SERVICES);
  localparam int unsigned COLORS = 3;
  localparam int unsigned FRAMES_W = 32;
  localparam int unsigned BYTES_W = 48;

  typedef struct packed {
    logic [BYTES_W-1:0]  bytes;
    logic [FRAMES_W-1:0] frames;
  } pair_t;

  // One RAM word holds a service's three colors, green at index 0
  typedef pair_t [COLORS-1:0] counts_t;

  localparam int unsigned WORD_W = $bits(counts_t);

  typedef logic [1:0] color_t;

  localparam color_t GREEN = 2'd0;
  localparam color_t YELLOW = 2'd1;
  localparam color_t RED = 2'd2;

  typedef enum logic [1:0] {
    OP_COUNT,
    OP_READ,
    OP_CLEAR
  } op_kind_e;

  // A counter operation, in the order in which it reads the RAM
  typedef struct packed {
    logic                  valid;
    op_kind_e              kind;
    logic [SERVICE_IW-1:0] service;
    color_t                color;
    logic                  bytes;
    logic [LEN_W-1:0]      length;
  } op_t;

  // Reserved color 3 counts as red
  function automatic color_t color_index(logic [COLOR_W-1:0] color);
    return (color == YELLOW) ? YELLOW : (color == GREEN) ? GREEN : RED;
  endfunction

  // ==========================================================================
  // Post-reset sweep
  // ==========================================================================

  logic                  sweep_valid;
  logic [SERVICE_IW-1:0] sweep_service_q;
  logic                  init_done_q;

  assign sweep_valid = !init_done_q;
  assign init_done   = init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_service_q <= '0;
      init_done_q     <= 1'b0;
    end else if (sweep_valid) begin
      if (sweep_service_q == SERVICE_IW'(SERVICES - 1)) begin
        init_done_q <= 1'b1;
      end else begin
        sweep_service_q <= sweep_service_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Event stage
  // ==========================================================================

  // Counted by the low bits of the service
  op_t event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q.valid <= svc_stat.valid & init_done_q;
      if (svc_stat.valid) begin
        event_q.kind    <= OP_COUNT;
        event_q.service <= SERVICE_IW'(svc_stat.service);
        event_q.color   <= color_index(svc_stat.color);
        event_q.bytes   <= 1'b0;
        event_q.length  <= svc_stat.length;
      end
    end
  end

  // ==========================================================================
  // Read stage
  // ==========================================================================

  // Events take the RAM read port whenever they come, at most every other
  // cycle, and a register operation takes a cycle without one.
  op_t                      csr_op_q;
  logic                     csr_issue;
  op_t                      read_op;
  op_t                      fetch_q;
  op_t                      apply_q;
  logic                     write_valid_q;
  logic                     write_store_q;
  logic    [SERVICE_IW-1:0] write_service_q;
  logic                     last_valid_q;
  logic    [SERVICE_IW-1:0] last_service_q;
  counts_t                  ram_rdata;
  counts_t                  result;
  counts_t                  merged;
  counts_t                  fetched_q;
  counts_t                  write_q;
  counts_t                  last_q;
  logic                     ram_we;

  assign csr_issue = csr_op_q.valid & !event_q.valid;
  assign read_op   = event_q.valid ? event_q : csr_op_q;

  bqt_ram_1r1w #(
      .DEPTH(SERVICES),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .re   (read_op.valid),
      .raddr(read_op.service),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(sweep_valid ? sweep_service_q : write_service_q),
      .wdata(sweep_valid ? '0 : write_q),
      .wmask({WORD_W{1'b1}})
  );

  // ==========================================================================
  // Fetch stage
  // ==========================================================================

  // The word read in the previous cycle misses the results of the three
  // operations ahead: the one in the apply stage, the one being written and
  // the one whose write met this read in the RAM. The youngest of them on
  // the same service gives the word instead. A read operation passes its
  // word on unchanged, so it serves as well as a write.
  always_comb begin
    merged = ram_rdata;
    if (apply_q.valid && apply_q.service == fetch_q.service) begin
      merged = result;
    end else if (write_valid_q && write_service_q == fetch_q.service) begin
      merged = write_q;
    end else if (last_valid_q && last_service_q == fetch_q.service) begin
      merged = last_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q         <= '0;
      apply_q         <= '0;
      write_valid_q   <= 1'b0;
      write_store_q   <= 1'b0;
      write_service_q <= '0;
      last_valid_q    <= 1'b0;
      last_service_q  <= '0;
    end else begin
      fetch_q         <= read_op;
      apply_q         <= fetch_q;
      write_valid_q   <= apply_q.valid;
      write_store_q   <= apply_q.valid & (apply_q.kind != OP_READ);
      write_service_q <= apply_q.service;
      last_valid_q    <= write_valid_q;
      last_service_q  <= write_service_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_q.valid) begin
      fetched_q <= merged;
    end
  end

  // ==========================================================================
  // Apply stage
  // ==========================================================================

  pair_t old_pair;
  pair_t new_pair;

  always_comb begin
    unique case (apply_q.color)
      GREEN:   old_pair = fetched_q[GREEN];
      YELLOW:  old_pair = fetched_q[YELLOW];
      default: old_pair = fetched_q[RED];
    endcase
  end

  always_comb begin
    new_pair = old_pair;
    unique case (apply_q.kind)
      OP_COUNT: begin
        new_pair.frames = old_pair.frames + 1'b1;
        new_pair.bytes  = old_pair.bytes + BYTES_W'(apply_q.length);
      end
      OP_CLEAR: begin
        if (apply_q.bytes) begin
          new_pair.bytes = '0;
        end else begin
          new_pair.frames = '0;
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    for (int c = 0; c < COLORS; c++) begin
      result[c] = (apply_q.color == color_t'(c)) ? new_pair : fetched_q[c];
    end
  end

  // ==========================================================================
  // Write stage
  // ==========================================================================

  // The result is registered before the RAM, whose data pins spread over
  // every macro of the array
  assign ram_we = sweep_valid | write_store_q;

  always_ff @(posedge clk) begin
    if (apply_q.valid) begin
      write_q <= result;
    end
    if (write_valid_q) begin
      last_q <= write_q;
    end
  end

  // ==========================================================================
  // Register decode
  // ==========================================================================

  // Offset bits 15:6 name the service and bits 5:2 the word in its block
  localparam logic [3:0] WORD_FRAMES_LAST = 4'd2;
  localparam logic [3:0] WORD_BYTES_FIRST = 4'd4;
  localparam logic [3:0] WORD_BYTES_LAST = 4'd9;

  logic   [9:0] service_number;
  logic   [3:0] word;
  logic         is_frames;
  logic         is_bytes;
  logic         is_high;
  logic         mapped;
  logic   [3:0] bytes_word;
  color_t       word_color;
  logic         unused_request;

  assign service_number = csr_req.addr[15:6];
  assign word           = csr_req.addr[5:2];
  assign bytes_word     = word - WORD_BYTES_FIRST;
  assign is_frames      = (word <= WORD_FRAMES_LAST);
  assign is_bytes       = (word >= WORD_BYTES_FIRST) & (word <= WORD_BYTES_LAST);
  assign is_high        = is_bytes & bytes_word[0];
  assign word_color     = is_frames ? color_t'(word) : color_t'(bytes_word[3:1]);
  assign mapped         = (32'(service_number) < SERVICES) & (is_frames | is_bytes);

  // Any written value clears, and the crossing refuses unaligned addresses
  assign unused_request = ^{csr_req.wdata, csr_req.strb, csr_req.addr[1:0]};

  // ==========================================================================
  // Register access
  // ==========================================================================

  typedef enum logic [1:0] {
    SLAVE_IDLE,
    SLAVE_WAIT,
    SLAVE_DONE
  } slave_state_e;

  slave_state_e                  slave_q;
  logic                          start;
  logic                          csr_result;
  logic                          rsp_done_q;
  logic                          rsp_error_q;
  logic         [CSR_DATA_W-1:0] rsp_rdata_q;
  logic         [CSR_DATA_W-1:0] hold_q;

  assign start      = csr_req.valid & (slave_q == SLAVE_IDLE) & !rsp_done_q;
  assign csr_result = apply_q.valid & (apply_q.kind != OP_COUNT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_q     <= SLAVE_IDLE;
      csr_op_q    <= '0;
      rsp_done_q  <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
      hold_q      <= '0;
    end else begin
      rsp_done_q <= 1'b0;
      if (csr_issue) begin
        csr_op_q.valid <= 1'b0;
      end
      unique case (slave_q)
        SLAVE_IDLE: begin
          if (start) begin
            // Writes to a high word and unmapped words are refused, and a
            // high word is read from the copy its low word left
            if (!mapped || (is_high && csr_req.write)) begin
              rsp_done_q  <= 1'b1;
              rsp_error_q <= 1'b1;
              rsp_rdata_q <= '0;
            end else if (is_high) begin
              rsp_done_q  <= 1'b1;
              rsp_error_q <= 1'b0;
              rsp_rdata_q <= hold_q;
            end else begin
              csr_op_q.valid   <= 1'b1;
              csr_op_q.kind    <= csr_req.write ? OP_CLEAR : OP_READ;
              csr_op_q.service <= SERVICE_IW'(service_number);
              csr_op_q.color   <= word_color;
              csr_op_q.bytes   <= is_bytes;
              csr_op_q.length  <= '0;
              slave_q          <= SLAVE_WAIT;
            end
          end
        end
        SLAVE_WAIT: begin
          if (csr_result) begin
            rsp_done_q  <= 1'b1;
            rsp_error_q <= 1'b0;
            rsp_rdata_q <= '0;
            if (apply_q.kind == OP_READ) begin
              rsp_rdata_q <= apply_q.bytes ? old_pair.bytes[CSR_DATA_W-1:0] : old_pair.frames;
              if (apply_q.bytes) begin
                hold_q <= CSR_DATA_W'(old_pair.bytes[BYTES_W-1:CSR_DATA_W]);
              end
            end
            slave_q <= SLAVE_DONE;
          end
        end
        SLAVE_DONE: begin
          slave_q <= SLAVE_IDLE;
        end
        default: begin
          slave_q <= SLAVE_IDLE;
        end
      endcase
    end
  end

  always_comb begin
    csr_rsp       = '0;
    csr_rsp.done  = rsp_done_q;
    csr_rsp.error = rsp_error_q;
    csr_rsp.rdata = rsp_rdata_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int unsigned ACCESS_BOUND = 6;

  logic [2:0] access_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_age_q <= '0;
    end else if (!csr_req.valid || rsp_done_q) begin
      access_age_q <= '0;
    end else if (access_age_q != '1) begin
      access_age_q <= access_age_q + 1'b1;
    end
  end

  bqt_cls_svc_one_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) svc_stat.valid |=> !svc_stat.valid)
  else $error("two service statistics in consecutive cycles");

  bqt_cls_svc_quiet_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_q |-> !svc_stat.valid)
  else $error("service statistic before the counter sweep finished");

  bqt_cls_svc_no_request_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_q |-> !csr_req.valid)
  else $error("register access during the counter sweep");

  bqt_cls_svc_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done_q |=> init_done_q)
  else $error("init_done fell without a reset");

  bqt_cls_svc_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_valid |-> !read_op.valid && !write_valid_q)
  else $error("counter operation during the sweep");

  bqt_cls_svc_one_register_op :
  assert property (@(posedge clk) disable iff (!rst_n) csr_op_q.valid |-> slave_q == SLAVE_WAIT)
  else $error("register operation without a waiting access");

  // A read that meets a write of its own word is always given the word
  bqt_cls_svc_collision_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_op.valid && write_store_q && read_op.service == write_service_q
      |=> last_valid_q && last_service_q == fetch_q.service)
  else $error("counter read met a write without forwarding");

  bqt_cls_svc_event_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      svc_stat.valid |-> 32'(svc_stat.service) < SERVICES)
  else $error("service statistic beyond the configuration");

  bqt_cls_svc_color_known :
  assert property (@(posedge clk) disable iff (!rst_n) apply_q.valid |-> apply_q.color != 2'd3)
  else $error("counter operation on the reserved color");

  bqt_cls_svc_done_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_done_q |-> csr_req.valid)
  else $error("service counter done without a request");

  bqt_cls_svc_access_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(access_age_q) < ACCESS_BOUND)
  else $error("service counter access took more than %0d cycles", ACCESS_BOUND);
`endif

endmodule
