// Substitution scaling lane

`include "hmd_defs.vh"

module hmd_chol_wscale #(
    parameter IN_W = 32
) (
    input  wire                              clk,
    input  wire signed [           IN_W-1:0] y_re,
    input  wire signed [           IN_W-1:0] y_im,
    input  wire        [`HMD_RCP_MANT_W-1:0] ms,
    input  wire        [ `HMD_RCP_EXP_W-1:0] k,
    output wire signed [    `HMD_WORK_W-1:0] w_re,
    output wire signed [    `HMD_WORK_W-1:0] w_im
);

  // W = sat24(rnd(y * ms, 13 + k)), four cycles from y to w
  localparam OUT_W = `HMD_WORK_W;
  localparam MANT_W = `HMD_RCP_MANT_W;
  localparam EXP_W = `HMD_RCP_EXP_W;
  localparam INTEGER_W = 32;
  localparam SHIFT_BASE = 13;

  // y is cut into bytes so that each product is 8 by 24 bits, which leaves
  // room for the fan-out of ms to every lane. The sum of the four products
  // is split over two stages.
  localparam PIECE_W = 8;
  localparam PIECE_PRODUCT_W = PIECE_W + MANT_W;
  localparam TOP_PRODUCT_W = PIECE_PRODUCT_W + 1;
  localparam LOW_W = PIECE_PRODUCT_W + PIECE_W + 1;
  localparam HIGH_W = TOP_PRODUCT_W + PIECE_W + 1;
  localparam CARRY_W = LOW_W - 2 * PIECE_W;
  localparam SUM_W = HIGH_W + 1;
  localparam PRODUCT_W = SUM_W + 2 * PIECE_W;
  localparam QUOTIENT_W = PRODUCT_W - SHIFT_BASE;

  genvar part;

  reg  [  EXP_W-1:0] k1_reg;
  reg  [  EXP_W-1:0] k2_reg;
  reg  [  EXP_W-1:0] k3_reg;

  wire [  LOW_W-1:0] bias;
  wire [2*OUT_W-1:0] result;

  always @(posedge clk) begin
    k1_reg <= k;
    k2_reg <= k1_reg;
    k3_reg <= k2_reg;
  end

  // Rounding bias 2^(12 + k)
  assign bias = {{(LOW_W - 1) {1'b0}}, 1'b1} << (SHIFT_BASE - 1 + {{(INTEGER_W - EXP_W) {1'b0}}, k1_reg});

  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire signed [IN_W-1:0] y;
      wire signed [PIECE_W-1:0] y_top;
      wire [LOW_W-1:0] low;
      wire [HIGH_W-1:0] high;
      wire [SUM_W-1:0] sum;
      wire signed [QUOTIENT_W-1:0] quotient;
      wire [OUT_W-1:0] saturated;

      reg signed [TOP_PRODUCT_W-1:0] top_reg;
      reg [PIECE_PRODUCT_W-1:0] upper_reg;
      reg [PIECE_PRODUCT_W-1:0] middle_reg;
      reg [PIECE_PRODUCT_W-1:0] bottom_reg;
      reg [HIGH_W-1:0] high_reg;
      reg [LOW_W-1:0] low_reg;
      reg [QUOTIENT_W-1:0] product_reg;
      reg [OUT_W-1:0] out_reg;

      assign y = (part == 0) ? y_re : y_im;
      assign y_top = y[IN_W-1:3*PIECE_W];

      // Byte products
      always @(posedge clk) begin
        top_reg    <= y_top * $signed({1'b0, ms});
        upper_reg  <= y[3*PIECE_W-1:2*PIECE_W] * ms;
        middle_reg <= y[2*PIECE_W-1:PIECE_W] * ms;
        bottom_reg <= y[PIECE_W-1:0] * ms;
      end

      // Pair the products, with the bias in the low pair
      assign low = {1'b0, middle_reg, {PIECE_W{1'b0}}} + {{(LOW_W - PIECE_PRODUCT_W) {1'b0}}, bottom_reg} + bias;
      assign high = {top_reg[TOP_PRODUCT_W-1], top_reg, {PIECE_W{1'b0}}}
          + {{(HIGH_W - PIECE_PRODUCT_W) {1'b0}}, upper_reg};

      always @(posedge clk) begin
        high_reg <= high;
        low_reg  <= low;
      end

      // Join the pairs
      assign sum = {high_reg[HIGH_W-1], high_reg} + {{(SUM_W - CARRY_W) {1'b0}}, low_reg[LOW_W-1:2*PIECE_W]};

      always @(posedge clk) begin
        product_reg <= {sum, low_reg[2*PIECE_W-1:SHIFT_BASE]};
      end

      // Shift and saturate
      assign quotient = $signed(product_reg) >>> k3_reg;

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

      wire unused_low;

      assign unused_low = &{1'b0, low_reg[SHIFT_BASE-1:0]};
    end
  endgenerate

  assign w_re = result[0+:OUT_W];
  assign w_im = result[OUT_W+:OUT_W];

endmodule
