// ============================================================================
// bqt_ram_sp.sv
// Single-port RAM wrapper over the SRAM macros
// ============================================================================

module bqt_ram_sp #(
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 512,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================

  localparam int unsigned FLOP_BITS = 4096;

  // The 64 x 256 macro is left out because a row of the narrower 64-deep
  // macros always takes less area.
  localparam int unsigned KIND_FLOPS = 0;
  localparam int unsigned KIND_2048X39 = 1;
  localparam int unsigned KIND_256X256 = 2;
  localparam int unsigned KIND_256X32 = 3;
  localparam int unsigned KIND_256X34 = 4;
  localparam int unsigned KIND_128X64 = 5;
  localparam int unsigned KIND_64X28 = 6;
  localparam int unsigned KIND_64X25 = 7;
  localparam int unsigned KIND_64X21 = 8;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      KIND_2048X39: return 2048;
      KIND_256X256: return 256;
      KIND_256X32:  return 256;
      KIND_256X34:  return 256;
      KIND_128X64:  return 128;
      default:      return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      KIND_2048X39: return 39;
      KIND_256X256: return 256;
      KIND_256X32:  return 32;
      KIND_256X34:  return 34;
      KIND_128X64:  return 64;
      KIND_64X28:   return 28;
      KIND_64X25:   return 25;
      default:      return 21;
    endcase
  endfunction

  // Footprint with the 2 um placement halo on every side, in 0.01 um2
  function automatic longint unsigned macro_area(int unsigned kind);
    case (kind)
      KIND_2048X39: return 415070;
      KIND_256X256: return 327800;
      KIND_256X32:  return 56856;
      KIND_256X34:  return 59478;
      KIND_128X64:  return 53043;
      KIND_64X28:   return 18630;
      KIND_64X25:   return 17110;
      default:      return 14455;
    endcase
  endfunction

  function automatic int unsigned ceil_div(int unsigned value, int unsigned step);
    return (value + step - 1) / step;
  endfunction

  function automatic longint unsigned tiling_area(int unsigned depth, int unsigned width,
                                                  int unsigned kind);
    return longint'(ceil_div(depth, macro_depth(kind))) *
        longint'(ceil_div(width, macro_width(kind))) * macro_area(kind);
  endfunction

  // Smallest total footprint, ties to the earlier macro in the list
  function automatic int unsigned pick_kind(int unsigned depth, int unsigned width);
    int unsigned best;
    if (depth * width <= FLOP_BITS) return KIND_FLOPS;
    best = KIND_2048X39;
    for (int unsigned kind = KIND_2048X39 + 1; kind <= KIND_64X21; kind++) begin
      if (tiling_area(depth, width, kind) < tiling_area(depth, width, best)) best = kind;
    end
    return best;
  endfunction

  localparam int unsigned KIND = pick_kind(DEPTH, WIDTH);

  // ==========================================================================
  // Flop array
  // ==========================================================================

  if (KIND == KIND_FLOPS) begin : g_flops

    // A depth that is not a power of two leaves rows past its end, which are
    // never written and read as zero
    localparam int unsigned ROWS = 2 ** ADDR_W;
    localparam bit WHOLE = DEPTH == ROWS;

    logic [WIDTH-1:0] mem[ROWS];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we && (WHOLE || int'(addr) < DEPTH)) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata_q <= (WHOLE || int'(addr) < DEPTH) ? mem[addr] : '0;
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macros

    // ========================================================================
    // Macro tiling
    // ========================================================================

    localparam int unsigned TILE_DEPTH = macro_depth(KIND);
    localparam int unsigned TILE_WIDTH = macro_width(KIND);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = ceil_div(DEPTH, TILE_DEPTH);
    localparam int unsigned COLUMNS = ceil_div(WIDTH, TILE_WIDTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_SLOTS = (ROWS > 1) ? 2 ** ROW_W : 1;
    localparam int unsigned WIDE_W = COLUMNS * TILE_WIDTH;

    localparam int unsigned SPLIT_W = TILE_ADDR_W + ROW_W;

    // Address split, zero-extended so that shallow arrays need no case
    logic [    SPLIT_W-1:0] addr_wide;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [      ROW_W-1:0] row;
    logic [     WIDE_W-1:0] wdata_wide;

    assign addr_wide  = SPLIT_W'(addr);
    assign tile_addr  = addr_wide[TILE_ADDR_W-1:0];
    assign row        = addr_wide[TILE_ADDR_W+:ROW_W];
    assign wdata_wide = {{(WIDE_W - WIDTH) {1'b0}}, wdata};

    // Read data of every row, selected by the row of the latest read. Row
    // numbers past the last row read as zero.
    logic [ROW_SLOTS-1:0][WIDE_W-1:0] row_rdata;

    if (ROW_SLOTS > ROWS) begin : g_row_pad
      assign row_rdata[ROW_SLOTS-1:ROWS] = '0;
    end

    // The pad columns above WIDTH are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE_W-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] row_q;

      always_ff @(posedge clk) begin
        if (en && !we) begin
          row_q <= row;
        end
      end

      assign rdata_wide = row_rdata[row_q];
    end else begin : g_row_single
      assign rdata_wide = row_rdata[0];
    end

    assign rdata = rdata_wide[WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row

      logic ce;

      assign ce = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column

        logic [TILE_WIDTH-1:0] wd;
        logic [TILE_WIDTH-1:0] rd;

        assign wd = wdata_wide[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = rd;

        case (KIND)
          KIND_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          KIND_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          KIND_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          KIND_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          KIND_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          KIND_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          KIND_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase

      end
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_ram_sp_addr_range :
  assert property (@(posedge clk) en |-> (int'(addr) < DEPTH))
  else $error("bqt_ram_sp: address %0d beyond depth %0d", addr, DEPTH);

  bqt_ram_sp_we_known :
  assert property (@(posedge clk) en |-> !$isunknown(we))
  else $error("bqt_ram_sp: unknown write enable");
`endif

endmodule
