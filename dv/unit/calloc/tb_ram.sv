// ============================================================================
// tb_ram.sv
// RAM wrapper testbench against a reference array
// ============================================================================

// ============================================================================
// Single-port checker
// ============================================================================

module tb_ram_sp_check #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HOT = 8;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  bqt_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic        [WIDTH-1:0] model          [DEPTH];
  logic        [DEPTH-1:0] written;
  logic        [WIDTH-1:0] expected;
  logic                    expected_known;
  int unsigned             hot            [  HOT];
  int unsigned             cycle;
  int unsigned             reads;

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH+31:0] value;
    for (int unsigned i = 0; i < WIDTH; i += 32) value[i+:32] = $urandom();
    return value[WIDTH-1:0];
  endfunction

  function automatic int unsigned random_addr();
    if ($urandom_range(1, 0) == 0) return hot[$urandom_range(HOT-1, 0)];
    return $urandom_range(DEPTH - 1, 0);
  endfunction

  // The written map is one wide constant at the largest depth, as intended
  /* verilator lint_off WIDTHCONCAT */
  initial begin
    for (int unsigned i = 0; i < HOT; i++) hot[i] = $urandom_range(DEPTH - 1, 0);
    written        = '0;
    expected_known = 1'b0;
    errors         = 0;
    done           = 1'b0;
    cycle          = 0;
    reads          = 0;
    en             = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    $display("sp %0d x %0d: layout %0d", DEPTH, WIDTH, u_dut.KIND);
  end
  /* verilator lint_on WIDTHCONCAT */

  // Reference update at the edge
  always @(posedge clk) begin
    if (en && !we) begin
      expected_known <= written[addr];
      expected       <= model[addr];
      reads          <= reads + 1;
    end
    if (en && we) begin
      model[addr]   <= wdata;
      written[addr] <= 1'b1;
    end
  end

  // Check the held data, then drive the next access
  always @(negedge clk) begin
    if (expected_known && rdata !== expected) begin
      errors <= errors + 1;
      $error("sp %0d x %0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
    end
    cycle <= cycle + 1;
    if (cycle >= CYCLES) begin
      en   <= 1'b0;
      done <= 1'b1;
    end else begin
      en    <= ($urandom_range(3, 0) != 0);
      we    <= ($urandom_range(1, 0) == 0);
      addr  <= ADDR_W'(random_addr());
      wdata <= random_data();
    end
  end

endmodule

// ============================================================================
// One-read one-write checker
// ============================================================================

module tb_ram_1r1w_check #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HOT = 8;

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;

  bqt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .wmask(wmask)
  );

  logic        [WIDTH-1:0] model              [DEPTH];
  logic        [WIDTH-1:0] known              [DEPTH];
  logic        [WIDTH-1:0] expected;
  logic        [WIDTH-1:0] expected_known;
  logic                    expected_collision;
  int unsigned             hot                [  HOT];
  int unsigned             cycle;

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH+31:0] value;
    for (int unsigned i = 0; i < WIDTH; i += 32) value[i+:32] = $urandom();
    return value[WIDTH-1:0];
  endfunction

  function automatic int unsigned random_addr();
    if ($urandom_range(1, 0) == 0) return hot[$urandom_range(HOT-1, 0)];
    return $urandom_range(DEPTH - 1, 0);
  endfunction

  initial begin
    for (int unsigned i = 0; i < HOT; i++) hot[i] = $urandom_range(DEPTH - 1, 0);
    for (int unsigned i = 0; i < DEPTH; i++) known[i] = '0;
    expected_collision = 1'b0;
    expected_known     = '0;
    errors             = 0;
    done               = 1'b0;
    cycle              = 0;
    re                 = 1'b0;
    we                 = 1'b0;
    raddr              = '0;
    waddr              = '0;
    wdata              = '0;
    wmask              = '0;
    $display("1r1w %0d x %0d: layout %0d packing %0d", DEPTH, WIDTH, u_dut.KIND, u_dut.PACK);
  end

  // Reference update at the edge. A read of the entry being written is
  // undefined and not checked.
  always @(posedge clk) begin
    if (re) begin
      expected           <= model[raddr];
      expected_known     <= (we && waddr == raddr) ? '0 : known[raddr];
      expected_collision <= we && waddr == raddr;
    end
    if (we) begin
      model[waddr] <= (model[waddr] & ~wmask) | (wdata & wmask);
      known[waddr] <= known[waddr] | wmask;
    end
  end

  // Check the held data, then drive the next access
  always @(negedge clk) begin
    if (((rdata ^ expected) & expected_known) !== '0) begin
      errors <= errors + 1;
      $error("1r1w %0d x %0d: read %h, expected %h (known %h)", DEPTH, WIDTH, rdata, expected,
             expected_known);
    end
`ifndef VERILATOR
    // Four-state simulators must show the collision as unknown data
    if (expected_collision && rdata !== {WIDTH{1'bx}}) begin
      errors <= errors + 1;
      $error("1r1w %0d x %0d: collision read %h, expected unknown", DEPTH, WIDTH, rdata);
    end
`endif
    cycle <= cycle + 1;
    if (cycle >= CYCLES) begin
      re   <= 1'b0;
      we   <= 1'b0;
      done <= 1'b1;
    end else begin
      re    <= ($urandom_range(3, 0) != 0);
      we    <= ($urandom_range(3, 0) != 0);
      raddr <= ADDR_W'(random_addr());
      waddr <= ADDR_W'(random_addr());
      wdata <= random_data();
      wmask <= ($urandom_range(1, 0) == 0) ? '1 : random_data();
    end
  end

endmodule

// ============================================================================
// Configurations of the expected users
// ============================================================================

module tb_ram;

  localparam int unsigned SP_CONFIGS = 15;
  localparam int unsigned RF_CONFIGS = 17;

  // Depth and width of the expected users, then shapes that select the
  // remaining macros
  localparam int unsigned SP_DEPTH[SP_CONFIGS] = '{
      2048,
      16384,
      16384,
      8192,
      8192,
      1024,
      1024,
      64,
      1000,
      100,
      64,
      256,
      192,
      192,
      64
  };
  localparam int unsigned SP_WIDTH[SP_CONFIGS] = '{
      512,
      28,
      25,
      23,
      10,
      20,
      128,
      64,
      20,
      41,
      256,
      34,
      28,
      25,
      105
  };
  localparam int unsigned RF_DEPTH[RF_CONFIGS] = '{
      2048,
      16384,
      8192,
      8192,
      8192,
      8192,
      1024,
      32,
      1024,
      1024,
      16,
      256,
      64,
      1296,
      8,
      16384,
      64
  };
  localparam int unsigned RF_WIDTH[RF_CONFIGS] = '{
      11,
      14,
      56,
      15,
      64,
      80,
      120,
      800,
      20,
      128,
      800,
      110,
      32,
      30,
      3,
      28,
      128
  };

  logic                  clk;
  logic [SP_CONFIGS-1:0] sp_done;
  logic [RF_CONFIGS-1:0] rf_done;
  int                    sp_errors[SP_CONFIGS];
  int                    rf_errors[RF_CONFIGS];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  for (genvar i = 0; i < SP_CONFIGS; i++) begin : g_sp
    tb_ram_sp_check #(
        .DEPTH(SP_DEPTH[i]),
        .WIDTH(SP_WIDTH[i])
    ) u_check (
        .clk   (clk),
        .done  (sp_done[i]),
        .errors(sp_errors[i])
    );
  end

  for (genvar i = 0; i < RF_CONFIGS; i++) begin : g_rf
    tb_ram_1r1w_check #(
        .DEPTH(RF_DEPTH[i]),
        .WIDTH(RF_WIDTH[i])
    ) u_check (
        .clk   (clk),
        .done  (rf_done[i]),
        .errors(rf_errors[i])
    );
  end

  initial begin
    int total;
    wait (&sp_done && &rf_done);
    @(negedge clk);
    total = 0;
    foreach (sp_errors[i]) total += sp_errors[i];
    foreach (rf_errors[i]) total += rf_errors[i];
    if (total != 0) $error("tb_ram: %0d mismatches", total);
    $display("%0d passed, %0d failed", (total == 0) ? 1 : 0, (total == 0) ? 0 : 1);
    $finish;
  end

endmodule
