// ============================================================================
// bqt_ram_1r1w.sv
// One-read one-write RAM wrapper over the register-file macros
// ============================================================================

module bqt_ram_1r1w #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================

  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned MAX_PACK = 16;

  localparam int unsigned KIND_FLOPS = 0;
  localparam int unsigned KIND_128X64 = 1;
  localparam int unsigned KIND_64X64 = 2;
  localparam int unsigned KIND_32X46 = 3;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      KIND_128X64: return 128;
      KIND_64X64:  return 64;
      default:     return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      KIND_128X64: return 64;
      KIND_64X64:  return 64;
      default:     return 46;
    endcase
  endfunction

  // Footprint with the 2 um placement halo on every side, in 0.01 um2
  function automatic longint unsigned macro_area(int unsigned kind);
    case (kind)
      KIND_128X64: return 46474;
      KIND_64X64:  return 39552;
      default:     return 20966;
    endcase
  endfunction

  function automatic int unsigned ceil_div(int unsigned value, int unsigned step);
    return (value + step - 1) / step;
  endfunction

  // Entries packed to a macro word share it through the write mask
  function automatic longint unsigned tiling_area(int unsigned depth, int unsigned width,
                                                  int unsigned kind, int unsigned pack);
    return longint'(ceil_div(ceil_div(depth, pack), macro_depth(kind))) *
        longint'(ceil_div(width * pack, macro_width(kind))) * macro_area(kind);
  endfunction

  // Smallest total footprint, ties to the smaller packing, then to the
  // earlier macro in the list. Returned as kind * 256 + packing.
  function automatic int unsigned pick_layout(int unsigned depth, int unsigned width);
    int unsigned best_kind;
    int unsigned best_pack;
    if (depth * width <= FLOP_BITS) return KIND_FLOPS * 256 + 1;
    best_kind = KIND_128X64;
    best_pack = 1;
    for (int unsigned pack = 1; pack <= MAX_PACK && pack <= depth; pack *= 2) begin
      for (int unsigned kind = KIND_128X64; kind <= KIND_32X46; kind++) begin
        if (tiling_area(
                depth, width, kind, pack
            ) < tiling_area(
                depth, width, best_kind, best_pack
            )) begin
          best_kind = kind;
          best_pack = pack;
        end
      end
    end
    return best_kind * 256 + best_pack;
  endfunction

  localparam int unsigned LAYOUT = pick_layout(DEPTH, WIDTH);
  localparam int unsigned KIND = LAYOUT / 256;
  localparam int unsigned PACK = LAYOUT % 256;

  // ==========================================================================
  // Flop array
  // ==========================================================================

  logic [WIDTH-1:0] rdata_raw;

  if (KIND == KIND_FLOPS) begin : g_flops

    // A depth that is not a power of two leaves rows past its end, which are
    // never written and read as zero
    localparam int unsigned ROWS = 2 ** ADDR_W;
    localparam bit WHOLE = DEPTH == ROWS;

    logic [WIDTH-1:0] mem[ROWS];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (we && (WHOLE || int'(waddr) < DEPTH)) begin
        mem[waddr] <= (mem[waddr] & ~wmask) | (wdata & wmask);
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata_q <= (WHOLE || int'(raddr) < DEPTH) ? mem[raddr] : '0;
      end
    end

    assign rdata_raw = rdata_q;

  end else begin : g_macros

    // ========================================================================
    // Macro tiling
    // ========================================================================

    localparam int unsigned TILE_DEPTH = macro_depth(KIND);
    localparam int unsigned TILE_WIDTH = macro_width(KIND);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned SLOT_W = (PACK > 1) ? $clog2(PACK) : 1;
    localparam int unsigned WORDS = ceil_div(DEPTH, PACK);
    localparam int unsigned ROWS = ceil_div(WORDS, TILE_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_SLOTS = (ROWS > 1) ? 2 ** ROW_W : 1;
    localparam int unsigned PACKED_W = WIDTH * PACK;
    localparam int unsigned COLUMNS = ceil_div(PACKED_W, TILE_WIDTH);
    localparam int unsigned WIDE_W = COLUMNS * TILE_WIDTH;
    localparam int unsigned WORD_W = TILE_ADDR_W + ROW_W;
    localparam int unsigned SHIFT = (PACK > 1) ? $clog2(PACK) : 0;
    localparam int unsigned SPLIT_W = SHIFT + WORD_W;

    // Address split into slot, tile address and row
    logic [    SPLIT_W-1:0] waddr_wide;
    logic [    SPLIT_W-1:0] raddr_wide;
    logic [     WORD_W-1:0] wword;
    logic [     WORD_W-1:0] rword;
    logic [     SLOT_W-1:0] wslot;
    logic [TILE_ADDR_W-1:0] wtile_addr;
    logic [TILE_ADDR_W-1:0] rtile_addr;
    logic [      ROW_W-1:0] wrow;
    logic [      ROW_W-1:0] rrow;

    assign waddr_wide = SPLIT_W'(waddr);
    assign raddr_wide = SPLIT_W'(raddr);
    assign wword      = waddr_wide[SHIFT+:WORD_W];
    assign rword      = raddr_wide[SHIFT+:WORD_W];
    assign wslot      = SLOT_W'(waddr_wide & SPLIT_W'(PACK - 1));
    assign wtile_addr = wword[TILE_ADDR_W-1:0];
    assign rtile_addr = rword[TILE_ADDR_W-1:0];
    assign wrow       = wword[TILE_ADDR_W+:ROW_W];
    assign rrow       = rword[TILE_ADDR_W+:ROW_W];

    // Write data in every slot, mask only in the addressed one
    logic [WIDE_W-1:0] wdata_wide;
    logic [WIDE_W-1:0] wmask_wide;

    always_comb begin
      wdata_wide = '0;
      wmask_wide = '0;
      for (int unsigned slot = 0; slot < PACK; slot++) begin
        wdata_wide[slot*WIDTH+:WIDTH] = wdata;
        if (wslot == SLOT_W'(slot)) begin
          wmask_wide[slot*WIDTH+:WIDTH] = wmask;
        end
      end
    end

    // Read data of every row, selected by the row and slot of the latest read.
    // Row numbers past the last row read as zero.
    logic [ROW_SLOTS-1:0][WIDE_W-1:0] row_rdata;

    if (ROW_SLOTS > ROWS) begin : g_row_pad
      assign row_rdata[ROW_SLOTS-1:ROWS] = '0;
    end

    // The pad columns above the packed entries are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE_W-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] rrow_q;

      always_ff @(posedge clk) begin
        if (re) begin
          rrow_q <= rrow;
        end
      end

      assign rdata_wide = row_rdata[rrow_q];
    end else begin : g_row_single
      assign rdata_wide = row_rdata[0];
    end

    if (PACK > 1) begin : g_slot_mux
      logic [SLOT_W-1:0] rslot_q;

      always_ff @(posedge clk) begin
        if (re) begin
          rslot_q <= raddr_wide[SLOT_W-1:0];
        end
      end

      assign rdata_raw = rdata_wide[rslot_q*WIDTH+:WIDTH];
    end else begin : g_slot_single
      assign rdata_raw = rdata_wide[WIDTH-1:0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row

      logic ren;
      logic wen;

      assign ren = re && (rrow == ROW_W'(r));
      assign wen = we && (wrow == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column

        logic [TILE_WIDTH-1:0] wd;
        logic [TILE_WIDTH-1:0] wm;
        logic [TILE_WIDTH-1:0] rd;

        assign wd = wdata_wide[c*TILE_WIDTH+:TILE_WIDTH];
        assign wm = wmask_wide[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = rd;

        case (KIND)
          KIND_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ren),
                .raddr_in (rtile_addr),
                .rdata_out(rd),
                .wen_in   (wen),
                .waddr_in (wtile_addr),
                .wdata_in (wd),
                .wmask_in (wm)
            );
          end
          KIND_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ren),
                .raddr_in (rtile_addr),
                .rdata_out(rd),
                .wen_in   (wen),
                .waddr_in (wtile_addr),
                .wdata_in (wd),
                .wmask_in (wm)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ren),
                .raddr_in (rtile_addr),
                .rdata_out(rd),
                .wen_in   (wen),
                .waddr_in (wtile_addr),
                .wdata_in (wd),
                .wmask_in (wm)
            );
          end
        endcase

      end
    end

  end

  // ==========================================================================
  // Read data
  // ==========================================================================

`ifndef SYNTHESIS
  // A read of the entry being written returns unknown data in simulation,
  // so that a user who forgot to forward sees it.
  logic collide_q;

  always_ff @(posedge clk) begin
    if (re) begin
      collide_q <= we && (raddr == waddr);
    end
  end

  assign rdata = collide_q ? {WIDTH{1'bx}} : rdata_raw;
`else
  assign rdata = rdata_raw;
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  bqt_ram_1r1w_raddr_range :
  assert property (@(posedge clk) re |-> (int'(raddr) < DEPTH))
  else $error("bqt_ram_1r1w: read address %0d beyond depth %0d", raddr, DEPTH);

  bqt_ram_1r1w_waddr_range :
  assert property (@(posedge clk) we |-> (int'(waddr) < DEPTH))
  else $error("bqt_ram_1r1w: write address %0d beyond depth %0d", waddr, DEPTH);
`endif

endmodule
