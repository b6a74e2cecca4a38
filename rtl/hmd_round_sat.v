// Rounding shift with saturation

module hmd_round_sat #(
    parameter IN_WIDTH = 40,
    parameter SHIFT_WIDTH = 6,
    parameter MAX_LEFT = 6,
    parameter OUT_WIDTH = 16,
    parameter OUT_SIGNED = 1,
    parameter SYMMETRIC = 0
) (
    input  wire                          clk,
    input  wire signed [   IN_WIDTH-1:0] value,
    input  wire signed [SHIFT_WIDTH-1:0] shift,
    output wire        [  OUT_WIDTH-1:0] result,
    output wire                          saturated
);

  // The value is first shifted to one bit more than the result, so that the
  // rounding is a small increment: rnd(x, s) = (t + 1) >> 1 with
  // t = x >> (s - 1) for s > 0 and t = x << (1 - s) otherwise.
  localparam T_WIDTH = IN_WIDTH + MAX_LEFT + 2;
  localparam R_WIDTH = OUT_WIDTH + 3;

  // Set the result range and the range of t
  localparam [T_WIDTH-1:0] T_ONE = {{(T_WIDTH - 1) {1'b0}}, 1'b1};
  localparam [T_WIDTH-1:0] OUT_MAX = OUT_SIGNED ? (T_ONE << (OUT_WIDTH - 1)) - T_ONE
                                                : (T_ONE << OUT_WIDTH) - T_ONE;
  localparam [T_WIDTH-1:0] OUT_MIN = !OUT_SIGNED ? {T_WIDTH{1'b0}}
                                   : SYMMETRIC ? T_ONE - (T_ONE << (OUT_WIDTH - 1))
                                   : {T_WIDTH{1'b0}} - (T_ONE << (OUT_WIDTH - 1));
  localparam signed [T_WIDTH-1:0] T_HIGH = OUT_MAX << 1;
  localparam signed [T_WIDTH-1:0] T_LOW = (OUT_MIN << 1) - T_ONE;

  wire signed [    T_WIDTH-1:0] value_wide;
  wire                          shift_left;
  wire        [SHIFT_WIDTH-1:0] left_amount;
  wire        [SHIFT_WIDTH-1:0] right_amount;
  wire signed [    T_WIDTH-1:0] shifted;
  wire        [    R_WIDTH-1:0] rounded;
  wire                          above;
  wire                          below;

  reg         [  OUT_WIDTH-1:0] result_reg;
  reg                           saturated_reg;

  // Shift to one extra bit
  assign value_wide   = {{(T_WIDTH - IN_WIDTH) {value[IN_WIDTH-1]}}, value};
  assign shift_left   = shift[SHIFT_WIDTH-1] || (shift == {SHIFT_WIDTH{1'b0}});
  assign left_amount  = {{(SHIFT_WIDTH - 1) {1'b0}}, 1'b1} - shift;
  assign right_amount = shift - {{(SHIFT_WIDTH - 1) {1'b0}}, 1'b1};
  assign shifted      = shift_left ? (value_wide <<< left_amount) : (value_wide >>> right_amount);

  // Round and clamp
  assign above        = shifted > T_HIGH;
  assign below        = shifted < T_LOW;
  assign rounded      = shifted[R_WIDTH-1:0] + {{(R_WIDTH - 1) {1'b0}}, 1'b1};

  always @(posedge clk) begin
    if (above) begin
      result_reg <= OUT_MAX[OUT_WIDTH-1:0];
    end else if (below) begin
      result_reg <= OUT_MIN[OUT_WIDTH-1:0];
    end else begin
      result_reg <= rounded[OUT_WIDTH:1];
    end
    saturated_reg <= above || below;
  end

  assign result    = result_reg;
  assign saturated = saturated_reg;

  wire unused_rounded;
  assign unused_rounded = ^{rounded[R_WIDTH-1:OUT_WIDTH+1], rounded[0]};

endmodule
