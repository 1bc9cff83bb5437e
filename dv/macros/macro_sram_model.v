// ============================================================================
// macro_sram_model.v
// Behavioural core of the single-port SRAM macros
// ============================================================================

module macro_sram_model #(
    parameter NAME   = "fakeram7",
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [ WIDTH-1:0] wd_in,
    output reg [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer i;

  // The output holds through writes and idle cycles, which the RAM wrapper
  // relies on to keep its read data until the next read.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      if (^addr_in === 1'bx) begin
        $error("%m %0s: read with unknown address", NAME);
        rd_out <= {WIDTH{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end else if (ce_in === 1'b1 && we_in === 1'b1) begin
      if (^addr_in === 1'bx) begin
        $error("%m %0s: write with unknown address", NAME);
        for (i = 0; i < DEPTH; i = i + 1) mem[i] <= {WIDTH{1'bx}};
      end else begin
        mem[addr_in] <= wd_in;
      end
    end else if (ce_in !== 1'b0) begin
      // Unknown enables may have written anything, so the whole array is lost
      $error("%m %0s: unknown ce_in or we_in (ce %b, we %b)", NAME, ce_in, we_in);
      for (i = 0; i < DEPTH; i = i + 1) mem[i] <= {WIDTH{1'bx}};
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
