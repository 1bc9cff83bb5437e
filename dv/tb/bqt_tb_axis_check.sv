// ============================================================================
// bqt_tb_axis_check.sv
// AXI4-Stream protocol checks for one stream
// ============================================================================

module bqt_tb_axis_check #(
    parameter string NAME   = "axis",
    parameter int    DATA_W = 512,
    parameter int    USER_W = 1,
    parameter int    DEST_W = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [DATA_W/8-1:0] tkeep,
    input logic              tlast,
    input logic [USER_W-1:0] tuser,
    input logic [DEST_W-1:0] tdest
);

  logic [DATA_W/8+USER_W+DEST_W:0] control;

  assign control = {tkeep, tlast, tuser, tdest};

  // ==========================================================================
  // Handshake rules
  // ==========================================================================

  bqt_tb_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("%s: tvalid unknown", NAME);

  bqt_tb_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tready))
  else $error("%s: tready unknown", NAME);

  bqt_tb_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(control))
  else $error("%s: tkeep, tlast, tuser or tdest unknown with tvalid", NAME);

  bqt_tb_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(tdata))
  else $error("%s: tdata unknown with tvalid", NAME);

  bqt_tb_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("%s: tvalid dropped before tready", NAME);

  bqt_tb_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tready |=> $stable(tdata) && $stable(control))
  else $error("%s: beat changed while stalled", NAME);

endmodule
