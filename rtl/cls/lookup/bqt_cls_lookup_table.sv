// ============================================================================
// bqt_cls_lookup_table.sv
// One lookup table with its access and sweep ports
// ============================================================================

module bqt_cls_lookup_table #(
    parameter  int unsigned DEPTH   = 1024,
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned SWEEP_W = 11,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    // Lookup read
    input logic              lookup_read,
    input logic [ADDR_W-1:0] lookup_addr,

    // Register access, only in cycles without a lookup read
    input logic              access_read,
    input logic              access_write,
    input logic [ADDR_W-1:0] access_addr,
    input logic [ WIDTH-1:0] access_wdata,
    input logic [ WIDTH-1:0] access_wmask,

    // Post-reset clear, one word a cycle
    input logic               sweep,
    input logic [SWEEP_W-1:0] sweep_addr,

    // Read data, registered in the cycle after the read
    output logic [WIDTH-1:0] rdata_q
);

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;
  logic              read_q;

  assign re    = lookup_read || access_read;
  assign raddr = lookup_read ? lookup_addr : access_addr;
  assign we    = (sweep && int'(sweep_addr) < DEPTH) || access_write;
  assign waddr = sweep ? ADDR_W'(sweep_addr) : access_addr;
  assign wdata = sweep ? '0 : access_wdata;
  assign wmask = sweep ? '1 : access_wmask;

  bqt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .wmask(wmask)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= re;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      rdata_q <= rdata;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_cls_lookup_table_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(re && we))
  else $error("bqt_cls_lookup_table: read and write in one cycle");

  bqt_cls_lookup_table_access_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_read |-> !access_read && !access_write && !sweep)
  else $error("bqt_cls_lookup_table: register access or sweep in a lookup cycle");
`endif

endmodule
