// ============================================================================
// macro_regfile_model.v
// Behavioural core of the one-read one-write register files
// ============================================================================

module macro_regfile_model #(
    parameter NAME   = "fakeregfile",
    parameter DEPTH  = 128,
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input                   rclk,
    input                   wclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [ WIDTH-1:0] rdata_out,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [ WIDTH-1:0] wdata_in,
    input      [ WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer i;

  // Write, one bit per mask bit
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      if (^waddr_in === 1'bx) begin
        $error("%m %0s: write with unknown address", NAME);
        for (i = 0; i < DEPTH; i = i + 1) mem[i] <= {WIDTH{1'bx}};
      end else begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end else if (wen_in !== 1'b0) begin
      $error("%m %0s: unknown wen_in", NAME);
      for (i = 0; i < DEPTH; i = i + 1) mem[i] <= {WIDTH{1'bx}};
    end
  end

  // Read of the word being written gives its old value in the bits whose
  // mask is clear and unknown values in the bits being written. The RAM
  // wrapper packs several entries to a word and relies on the clear bits.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if (^raddr_in === 1'bx) begin
        $error("%m %0s: read with unknown address", NAME);
        rdata_out <= {WIDTH{1'bx}};
      end else if (wen_in === 1'b1 && waddr_in === raddr_in) begin
        rdata_out <= (mem[raddr_in] & ~wmask_in) | ({WIDTH{1'bx}} & wmask_in);
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      $error("%m %0s: unknown ren_in", NAME);
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
