// K-best child metric

`include "hmd_defs.vh"

module hmd_kbest_child #(
    // Derived, leave at default
    parameter SQUARE_W = 34
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        sum_valid,
    input  wire [`HMD_KB_SV_LEV_W-1:0] pair,
    input  wire [        SQUARE_W-1:0] square_i,
    input  wire [        SQUARE_W-1:0] square_q,
    input  wire [     `HMD_KB_M_W-1:0] noise_gain,
    input  wire [     `HMD_KB_M_W-1:0] metric_gain,
    input  wire [     `HMD_KB_X_W-1:0] noise_shift,
    input  wire [     `HMD_KB_X_W-1:0] metric_shift,
    input  wire [   `HMD_KB_PED_W-1:0] parent_ped,
    output wire [   `HMD_KB_PED_W-1:0] ped
);

  localparam LEVEL_W = `HMD_KB_LEVEL_W;
  localparam Q8_W = `HMD_KB_Q8_W;
  localparam M_W = `HMD_KB_M_W;
  localparam PED_W = `HMD_KB_PED_W;
  localparam ENERGY_W = 9;
  localparam ENERGY_LOW_W = 5;
  localparam NOISE_LOW_W = M_W + ENERGY_LOW_W;
  localparam NOISE_HIGH_W = M_W + ENERGY_W - ENERGY_LOW_W;
  localparam NOISE_W = M_W + ENERGY_W;
  localparam NOISE_WIDE_W = NOISE_W + 8;
  localparam Q8_LOW_W = 11;
  localparam METRIC_LOW_W = M_W + Q8_LOW_W;
  localparam METRIC_HIGH_W = M_W + Q8_W - Q8_LOW_W;
  localparam METRIC_W = M_W + Q8_W;
  localparam BASE_W = PED_W + 1;
  localparam TOTAL_W = BASE_W + 2;

  // Square of an odd level
  function automatic [7:0] level_square;
    input [LEVEL_W-1:0] level;
    reg [2:0] index;
    begin
      index = level[LEVEL_W-1] ? ~level[3:1] : level[3:1];
      case (index)
        3'd0:    level_square = 8'd1;
        3'd1:    level_square = 8'd9;
        3'd2:    level_square = 8'd25;
        3'd3:    level_square = 8'd49;
        3'd4:    level_square = 8'd81;
        3'd5:    level_square = 8'd121;
        3'd6:    level_square = 8'd169;
        default: level_square = 8'd225;
      endcase
    end
  endfunction

  // Form nI^2 + nQ^2
  reg [ENERGY_W-1:0] energy_reg;

  always @(posedge clk) begin
    energy_reg <= {1'b0, level_square(pair[LEVEL_W-1:0])} +
        {1'b0, level_square(pair[2*LEVEL_W-1:LEVEL_W])};
  end

  // Round the distance to q8 and scale the level energy by mv
  wire [    SQUARE_W-1:0] distance;
  reg  [        Q8_W-1:0] q8_reg;
  reg  [ NOISE_LOW_W-1:0] noise_low_reg;
  reg  [NOISE_HIGH_W-1:0] noise_high_reg;

  assign distance = square_i + square_q;

  always @(posedge clk) begin
    q8_reg         <= distance[SQUARE_W-1:12];
    noise_low_reg  <= noise_gain * energy_reg[ENERGY_LOW_W-1:0];
    noise_high_reg <= noise_gain * energy_reg[ENERGY_W-1:ENERGY_LOW_W];
  end

  // Scale q8 by md, and sum and round the noise term
  // rnd(x, 32 - ev) is taken as rnd(x * 2^8, 40 - ev), so that the shift
  // 39 - ev, formed by the level, is a right shift of at least one bit for
  // every ev up to 39.
  wire [      NOISE_W-1:0] noise;
  wire [ NOISE_WIDE_W-1:0] noise_shifted;
  reg  [ METRIC_LOW_W-1:0] metric_low_reg;
  reg  [METRIC_HIGH_W-1:0] metric_high_reg;
  reg  [ NOISE_WIDE_W-1:0] noise_round_reg;

  assign noise = {{(NOISE_W - NOISE_LOW_W) {1'b0}}, noise_low_reg}
               + ({{(NOISE_W - NOISE_HIGH_W) {1'b0}}, noise_high_reg} << ENERGY_LOW_W);
  assign noise_shifted = {noise, 8'd0} >> noise_shift;

  always @(posedge clk) begin
    metric_low_reg  <= metric_gain * q8_reg[Q8_LOW_W-1:0];
    metric_high_reg <= metric_gain * q8_reg[Q8_W-1:Q8_LOW_W];
    noise_round_reg <= (noise_shifted + {{(NOISE_WIDE_W - 1) {1'b0}}, 1'b1}) >> 1;
  end

  // Sum the metric and subtract the noise term from the parent
  reg        [METRIC_W-1:0] metric_reg;
  reg signed [  BASE_W-1:0] base_reg;

  always @(posedge clk) begin
    metric_reg <= {{(METRIC_W - METRIC_LOW_W) {1'b0}}, metric_low_reg}
                + ({{(METRIC_W - METRIC_HIGH_W) {1'b0}}, metric_high_reg} << Q8_LOW_W);
    base_reg <= $signed(
        {parent_ped[PED_W-1], parent_ped}
    ) - $signed(
        {{(BASE_W - NOISE_WIDE_W) {1'b0}}, noise_round_reg}
    );
  end

  // Add the rounded metric
  // base + rnd(m, s) is (2 * base + 1 + (m >> (s - 1))) >> 1, which leaves
  // one adder after the shift. The PED bounds of the search keep every child
  // of a legal list inside 40 bits, so the sum is not saturated.
  wire        [METRIC_W-1:0] metric_shifted;
  wire signed [ TOTAL_W-1:0] total;
  reg         [   PED_W-1:0] ped_reg;

  assign metric_shifted = metric_reg >> metric_shift;
  assign total = $signed(
      {base_reg[BASE_W-1], base_reg, 1'b1}
  ) + $signed(
      {{(TOTAL_W - METRIC_W) {1'b0}}, metric_shifted}
  );

  always @(posedge clk) begin
    ped_reg <= total[PED_W:1];
  end

  assign ped = ped_reg;

  wire unused_child;
  assign unused_child = ^{rst_n, sum_valid, distance[11:0], total[TOTAL_W-1:PED_W+1], total[0]};

endmodule
