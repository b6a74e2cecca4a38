// AXI4-Lite checker

module hmd_axil_chk #(
    parameter int ADDR_W  = 12,
    parameter int DATA_W  = 32,
    parameter int STRB_W  = DATA_W / 8,
    parameter int COUNT_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              awvalid,
    input logic              awready,
    input logic [ADDR_W-1:0] awaddr,
    input logic [       2:0] awprot,
    input logic              wvalid,
    input logic              wready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,
    input logic              bvalid,
    input logic              bready,
    input logic [       1:0] bresp,
    input logic              arvalid,
    input logic              arready,
    input logic [ADDR_W-1:0] araddr,
    input logic [       2:0] arprot,
    input logic              rvalid,
    input logic              rready,
    input logic [DATA_W-1:0] rdata,
    input logic [       1:0] rresp
);

  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  logic               aw_fire;
  logic               w_fire;
  logic               b_fire;
  logic               ar_fire;
  logic               r_fire;
  logic [COUNT_W-1:0] aw_open_reg;
  logic [COUNT_W-1:0] w_open_reg;
  logic [COUNT_W-1:0] ar_open_reg;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // Count requests accepted and not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_reg <= '0;
      w_open_reg  <= '0;
      ar_open_reg <= '0;
    end else begin
      aw_open_reg <= aw_open_reg + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      w_open_reg  <= w_open_reg + COUNT_W'(w_fire) - COUNT_W'(b_fire);
      ar_open_reg <= ar_open_reg + COUNT_W'(ar_fire) - COUNT_W'(r_fire);
    end
  end

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Check valids are known
  a_valid_known :
  assert property (!$isunknown({awvalid, wvalid, bvalid, arvalid, rvalid}));

  // Hold each channel until ready
  a_aw_held :
  assert property (awvalid && !awready |=> awvalid && $stable({awaddr, awprot}));

  a_w_held :
  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb}));

  a_b_held :
  assert property (bvalid && !bready |=> bvalid && $stable(bresp));

  a_ar_held :
  assert property (arvalid && !arready |=> arvalid && $stable({araddr, arprot}));

  a_r_held :
  assert property (rvalid && !rready |=> rvalid && $stable({rdata, rresp}));

  // Answer only accepted requests
  // The write response needs both the address and the data handshake to have
  // completed in an earlier cycle.
  a_b_after_request :
  assert property (bvalid |-> aw_open_reg != '0 && w_open_reg != '0);

  a_r_after_request :
  assert property (rvalid |-> ar_open_reg != '0);

  // Check response codes
  // EXOKAY is not defined for AXI4-Lite.
  a_bresp_code :
  assert property (bvalid |-> bresp != RESP_EXOKAY);

  a_rresp_code :
  assert property (rvalid |-> rresp != RESP_EXOKAY);

  // Keep counters in range
  a_open_range :
  assert property (!(&aw_open_reg) && !(&w_open_reg) && !(&ar_open_reg));

endmodule
