// AXI4-Stream checker

module hmd_axis_chk #(
    parameter int DATA_W = 512,
    parameter int USER_W = 32,
    parameter int KEEP_W = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [USER_W-1:0] tuser,
    input logic              tlast,
    input logic [KEEP_W-1:0] tkeep
);

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Check valid is known
  a_valid_known :
  assert property (!$isunknown(tvalid));

  // Hold the beat until accepted
  a_valid_held :
  assert property (tvalid && !tready |=> tvalid);

  a_payload_stable :
  assert property (tvalid && !tready |=> $stable({tdata, tuser, tlast, tkeep}));

endmodule
