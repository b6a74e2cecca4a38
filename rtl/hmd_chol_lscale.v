// Cholesky column scaling lane

`include "hmd_defs.vh"

module hmd_chol_lscale (
    input  wire                              clk,
    input  wire signed [    `HMD_WORK_W-1:0] x_re,
    input  wire signed [    `HMD_WORK_W-1:0] x_im,
    input  wire        [`HMD_RCP_MANT_W-1:0] ms,
    input  wire        [ `HMD_RCP_EXP_W-1:0] k,
    output wire signed [    `HMD_CHOL_W-1:0] l_re,
    output wire signed [    `HMD_CHOL_W-1:0] l_im
);

  // L = sat18(rnd(ar * ms, 10 + k)), three cycles from x to l
  localparam IN_W = `HMD_WORK_W;
  localparam OUT_W = `HMD_CHOL_W;
  localparam MANT_W = `HMD_RCP_MANT_W;
  localparam EXP_W = `HMD_RCP_EXP_W;
  localparam INTEGER_W = 32;
  localparam SHIFT_BASE = 10;
  localparam HALF_W = MANT_W / 2;
  localparam PART_W = IN_W + HALF_W + 1;
  localparam PRODUCT_W = IN_W + MANT_W + 1;
  localparam QUOTIENT_W = PRODUCT_W - SHIFT_BASE;

  genvar part;

  reg [EXP_W-1:0] k1_reg;
  reg [EXP_W-1:0] k2_reg;

  wire [PRODUCT_W-1:0] bias;
  wire [2*OUT_W-1:0] result;

  always @(posedge clk) begin
    k1_reg <= k;
    k2_reg <= k1_reg;
  end

  // Rounding bias 2^(9 + k)
  assign bias = {{(PRODUCT_W - 1) {1'b0}}, 1'b1} << (SHIFT_BASE - 1 + {{(INTEGER_W - EXP_W) {1'b0}}, k1_reg});

  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire signed [IN_W-1:0] x;
      wire [PRODUCT_W-1:0] high;
      wire [PRODUCT_W-1:0] low;
      wire [PRODUCT_W-1:0] sum;
      wire signed [QUOTIENT_W-1:0] quotient;
      wire [OUT_W-1:0] saturated;

      reg signed [PART_W-1:0] high_reg;
      reg signed [PART_W-1:0] low_reg;
      reg [QUOTIENT_W-1:0] product_reg;
      reg [OUT_W-1:0] out_reg;

      assign x = (part == 0) ? x_re : x_im;

      // Multiply by the two mantissa halves
      always @(posedge clk) begin
        high_reg <= x * $signed({1'b0, ms[MANT_W-1:HALF_W]});
        low_reg  <= x * $signed({1'b0, ms[HALF_W-1:0]});
      end

      // Combine and add the bias
      assign high = {high_reg, {HALF_W{1'b0}}};
      assign low  = {{(PRODUCT_W - PART_W) {low_reg[PART_W-1]}}, low_reg};
      assign sum  = high + low + bias;

      always @(posedge clk) begin
        product_reg <= sum[PRODUCT_W-1:SHIFT_BASE];
      end

      // Shift and saturate
      assign quotient = $signed(product_reg) >>> k2_reg;

      hmd_chol_sat #(
          .IN_W (QUOTIENT_W),
          .OUT_W(OUT_W)
      ) u_sat (
          .value (quotient),
          .result(saturated)
      );

      always @(posedge clk) begin
        out_reg <= saturated;
      end

      assign result[part*OUT_W+:OUT_W] = out_reg;

      wire unused_sum;

      assign unused_sum = &{1'b0, sum[SHIFT_BASE-1:0]};
    end
  endgenerate

  assign l_re = result[0+:OUT_W];
  assign l_im = result[OUT_W+:OUT_W];

endmodule
