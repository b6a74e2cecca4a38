// K-best survivor target and estimate

`include "hmd_defs.vh"

module hmd_kbest_child_target #(
    parameter LEVEL = 1,
    // Derived, leave at default
    parameter PAIRS_W = (LEVEL > 0 ? LEVEL : 1) * `HMD_KB_SV_LEV_W,
    parameter MULTIPLE_W = `HMD_KB_RS_W + 4,
    parameter MULTIPLES_W = (LEVEL > 0 ? LEVEL : 1) * 2 * 8 * MULTIPLE_W,
    parameter SQUARE_W = 34,
    parameter HALF_W = `HMD_KB_T_W + 11
) (
    input  wire                       clk,
    input  wire [        PAIRS_W-1:0] pairs,
    input  wire [    2*`HMD_IQ_W-1:0] y,
    input  wire [    MULTIPLES_W-1:0] multiples,
    input  wire [   `HMD_KB_GI_W-1:0] gain,
    input  wire [         HALF_W-1:0] half,
    input  wire [                4:0] gain_shift,
    input  wire [                1:0] mod,
    output wire [`HMD_KB_LEVEL_W-1:0] near_i,
    output wire [`HMD_KB_LEVEL_W-1:0] near_q,
    output wire [`HMD_KB_LEVEL_W-1:0] neighbour_i,
    output wire [`HMD_KB_LEVEL_W-1:0] neighbour_q,
    output wire                       pick_i,
    output wire                       pick_i_late,
    output wire [       SQUARE_W-1:0] near_square_i,
    output wire [       SQUARE_W-1:0] near_square_q,
    output wire [       SQUARE_W-1:0] neighbour_square_i,
    output wire [       SQUARE_W-1:0] neighbour_square_q
);

  localparam IQ_W = `HMD_IQ_W;
  localparam LEVEL_W = `HMD_KB_LEVEL_W;
  localparam PAIR_W = `HMD_KB_SV_LEV_W;
  localparam T_W = `HMD_KB_T_W;
  localparam GI_W = `HMD_KB_GI_W;
  localparam B_W = `HMD_KB_B_W;
  localparam E_W = `HMD_KB_E_W;
  localparam DIMS = 2;
  localparam TERMS = 2 * LEVEL + 1;
  localparam TREE_LATENCY = $clog2(TERMS);
  localparam SUM_W = MULTIPLE_W + TREE_LATENCY;
  localparam WIDE_W = MULTIPLE_W + 4;
  localparam COUNT_W = 4;
  localparam GAIN_LOW_W = 9;
  localparam GAIN_HIGH_W = GI_W - GAIN_LOW_W;
  localparam LOW_PRODUCT_W = HALF_W;
  localparam HIGH_PRODUCT_W = T_W + GAIN_HIGH_W + 1;
  localparam PRODUCT_W = 42;
  localparam FLOOR_W = B_W - 11;
  localparam SQUARE_LOW_W = 9;
  localparam SQUARE_HIGH_W = E_W - SQUARE_LOW_W;
  localparam SQUARE_LOW_PRODUCT_W = E_W + SQUARE_LOW_W + 1;
  localparam SQUARE_HIGH_PRODUCT_W = E_W + SQUARE_HIGH_W;
  localparam SQUARE_SUM_W = SQUARE_HIGH_PRODUCT_W + SQUARE_LOW_W + 1;

  localparam signed [WIDE_W-1:0] TARGET_MAX = (1 <<< (T_W - 1)) - 1;
  localparam signed [WIDE_W-1:0] TARGET_MIN = -(1 <<< (T_W - 1));
  localparam signed [PRODUCT_W-1:0] ESTIMATE_MAX = 1 <<< 16;
  localparam signed [PRODUCT_W-1:0] ESTIMATE_MIN = -(1 <<< 16);
  localparam [SQUARE_LOW_PRODUCT_W-1:0] SQUARE_HALF = 1 << 11;

  genvar dim;
  genvar level;
  genvar value;

  // Form the product terms
  // A negative term enters the tree inverted, and its +1 goes into the low
  // bits of ỹ * 2^4, which are zero, so no stage carries a negation. The
  // terms are registered before the tree because they start from the ports.
  wire [           TERMS*MULTIPLE_W-1:0] terms_i;
  wire [           TERMS*MULTIPLE_W-1:0] terms_q;
  wire [(TERMS-1 > 0 ? TERMS-1 : 1)-1:0] flips_i;
  wire [(TERMS-1 > 0 ? TERMS-1 : 1)-1:0] flips_q;
  wire [                    COUNT_W-1:0] count_i;
  wire [                    COUNT_W-1:0] count_q;

  generate
    for (level = 0; level < LEVEL; level = level + 1) begin : g_level
      wire [   LEVEL_W-1:0] level_i;
      wire [   LEVEL_W-1:0] level_q;
      wire [           2:0] index_i;
      wire [           2:0] index_q;
      wire [MULTIPLE_W-1:0] real_by_i;
      wire [MULTIPLE_W-1:0] real_by_q;
      wire [MULTIPLE_W-1:0] imag_by_i;
      wire [MULTIPLE_W-1:0] imag_by_q;

      assign level_i = pairs[level*PAIR_W+:LEVEL_W];
      assign level_q = pairs[level*PAIR_W+LEVEL_W+:LEVEL_W];

      // Index the odd multiple |n| = 2 * index + 1
      assign index_i = level_i[LEVEL_W-1] ? ~level_i[3:1] : level_i[3:1];
      assign index_q = level_q[LEVEL_W-1] ? ~level_q[3:1] : level_q[3:1];

      assign real_by_i = multiples[(16*level)*MULTIPLE_W+index_i*MULTIPLE_W+:MULTIPLE_W];
      assign real_by_q = multiples[(16*level)*MULTIPLE_W+index_q*MULTIPLE_W+:MULTIPLE_W];
      assign imag_by_i = multiples[(16*level+8)*MULTIPLE_W+index_i*MULTIPLE_W+:MULTIPLE_W];
      assign imag_by_q = multiples[(16*level+8)*MULTIPLE_W+index_q*MULTIPLE_W+:MULTIPLE_W];

      // Subtract Rs * (nI + i nQ)
      assign flips_i[2*level] = !level_i[LEVEL_W-1];
      assign flips_i[2*level+1] = level_q[LEVEL_W-1];
      assign flips_q[2*level] = !level_q[LEVEL_W-1];
      assign flips_q[2*level+1] = !level_i[LEVEL_W-1];

      assign terms_i[(2*level+1)*MULTIPLE_W+:MULTIPLE_W] = real_by_i ^ {MULTIPLE_W{flips_i[2*level]}};
      assign terms_i[(2*level+2)*MULTIPLE_W+:MULTIPLE_W] = imag_by_q ^ {MULTIPLE_W{flips_i[2*level+1]}};
      assign terms_q[(2*level+1)*MULTIPLE_W+:MULTIPLE_W] = real_by_q ^ {MULTIPLE_W{flips_q[2*level]}};
      assign terms_q[(2*level+2)*MULTIPLE_W+:MULTIPLE_W] = imag_by_i ^ {MULTIPLE_W{flips_q[2*level+1]}};
    end

    if (LEVEL == 0) begin : g_root
      wire unused_root;

      assign flips_i     = 1'b0;
      assign flips_q     = 1'b0;
      assign unused_root = ^{pairs, multiples, flips_i, flips_q};
      assign count_i     = {COUNT_W{1'b0}};
      assign count_q     = {COUNT_W{1'b0}};
    end else begin : g_count
      reg [COUNT_W-1:0] total_i;
      reg [COUNT_W-1:0] total_q;
      integer flip;

      // Count the inverted terms
      always @(*) begin
        total_i = {COUNT_W{1'b0}};
        total_q = {COUNT_W{1'b0}};
        for (flip = 0; flip < TERMS - 1; flip = flip + 1) begin
          total_i = total_i + {{(COUNT_W - 1) {1'b0}}, flips_i[flip]};
          total_q = total_q + {{(COUNT_W - 1) {1'b0}}, flips_q[flip]};
        end
      end

      assign count_i = total_i;
      assign count_q = total_q;
    end
  endgenerate

  assign terms_i[MULTIPLE_W-1:0] = {
    {(MULTIPLE_W - IQ_W - COUNT_W) {y[IQ_W-1]}}, y[IQ_W-1:0], count_i
  };
  assign terms_q[MULTIPLE_W-1:0] = {
    {(MULTIPLE_W - IQ_W - COUNT_W) {y[2*IQ_W-1]}}, y[2*IQ_W-1:IQ_W], count_q
  };

  // Sum the terms
  reg [TERMS*MULTIPLE_W-1:0] terms_i_reg;
  reg [TERMS*MULTIPLE_W-1:0] terms_q_reg;
  wire [SUM_W-1:0] sum_i;
  wire [SUM_W-1:0] sum_q;

  always @(posedge clk) begin
    terms_i_reg <= terms_i;
    terms_q_reg <= terms_q;
  end

  hmd_add_tree #(
      .N    (TERMS),
      .WIDTH(MULTIPLE_W)
  ) u_tree_i (
      .clk  (clk),
      .en   (1'b1),
      .terms(terms_i_reg),
      .sum  (sum_i)
  );

  hmd_add_tree #(
      .N    (TERMS),
      .WIDTH(MULTIPLE_W)
  ) u_tree_q (
      .clk  (clk),
      .en   (1'b1),
      .terms(terms_q_reg),
      .sum  (sum_q)
  );

  // Saturate the target and scale it by gi
  // The rounding half of rnd(t * gi, k), formed by the level, is added with
  // the low partial product.
  wire [    DIMS*E_W-1:0] near_error_bus;
  wire [    DIMS*E_W-1:0] neighbour_error_bus;
  wire [DIMS*LEVEL_W-1:0] near_bus;
  wire [DIMS*LEVEL_W-1:0] neighbour_bus;
  wire [        DIMS-1:0] up_bus;

  // Split the modulation into its level range
  reg  [     LEVEL_W-1:0] top_level;
  reg  [     FLOOR_W-1:0] half_count;

  always @(*) begin
    case (mod)
      `HMD_MOD_QPSK: begin
        top_level  = 5'd1;
        half_count = 7'd1;
      end
      `HMD_MOD_QAM16: begin
        top_level  = 5'd3;
        half_count = 7'd2;
      end
      `HMD_MOD_QAM64: begin
        top_level  = 5'd7;
        half_count = 7'd4;
      end
      default: begin
        top_level  = 5'd15;
        half_count = 7'd8;
      end
    endcase
  end

  generate
    for (dim = 0; dim < DIMS; dim = dim + 1) begin : g_dim
      wire signed [         SUM_W-1:0] sum;
      wire signed [        WIDE_W-1:0] sum_wide;
      wire signed [           T_W-1:0] target;
      reg signed  [ LOW_PRODUCT_W-1:0] low_reg;
      reg signed  [HIGH_PRODUCT_W-1:0] high_reg;
      wire signed [     PRODUCT_W-1:0] product_next;
      reg signed  [     PRODUCT_W-1:0] product_reg;

      assign sum = (dim == 0) ? sum_i : sum_q;
      assign sum_wide = {{(WIDE_W - SUM_W) {sum[SUM_W-1]}}, sum};
      assign target   = (sum_wide > TARGET_MAX) ? TARGET_MAX[T_W-1:0]
                      : (sum_wide < TARGET_MIN) ? TARGET_MIN[T_W-1:0] : sum_wide[T_W-1:0];

      always @(posedge clk) begin
        low_reg  <= target * $signed({1'b0, gain[GAIN_LOW_W-1:0]}) + $signed(half);
        high_reg <= target * $signed({1'b0, gain[GI_W-1:GAIN_LOW_W]});
      end

      assign product_next = {{(PRODUCT_W - LOW_PRODUCT_W) {low_reg[LOW_PRODUCT_W-1]}}, low_reg}
                          + ({{(PRODUCT_W - HIGH_PRODUCT_W) {high_reg[HIGH_PRODUCT_W-1]}}, high_reg}
                             <<< GAIN_LOW_W);

      always @(posedge clk) begin
        product_reg <= product_next;
      end

      // Round and clip the estimate
      wire signed [PRODUCT_W-1:0] shifted;
      wire signed [      B_W-1:0] estimate;

      assign shifted = product_reg >>> gain_shift;
      assign estimate = (shifted > ESTIMATE_MAX) ? ESTIMATE_MAX[B_W-1:0]
                      : (shifted < ESTIMATE_MIN) ? ESTIMATE_MIN[B_W-1:0] : shifted[B_W-1:0];

      // Find the nearest level and its neighbour
      // Inside the range, c = 2 * floor(b / 2^11) + 1 gives b - c * 2^10 from
      // the low bits of b, and b >= c * 2^10 is bit 10. Past the outer level
      // both distances are b minus a constant.
      wire signed [FLOOR_W-1:0] floor_value;
      wire                      above;
      wire                      below;
      wire        [LEVEL_W-1:0] inner_near;
      wire                      inner_up;
      wire signed [    E_W-1:0] inner_error;
      wire signed [    E_W-1:0] top_error;
      wire signed [    E_W-1:0] top_neighbour_error;
      wire signed [    E_W-1:0] bottom_error;
      wire signed [    E_W-1:0] bottom_neighbour_error;
      wire        [        7:0] top_high;
      wire        [        7:0] top_neighbour_high;
      wire        [        7:0] bottom_high;
      wire        [        7:0] bottom_neighbour_high;
      wire        [LEVEL_W-1:0] near;
      wire                      up;
      wire signed [    E_W-1:0] near_error;
      wire signed [    E_W-1:0] neighbour_error;

      assign floor_value = estimate[B_W-1:11];
      assign above = floor_value >= $signed(half_count);
      assign below = floor_value < -$signed(half_count);
      assign inner_near = {floor_value[3:0], 1'b1};
      assign inner_up = estimate[10] ? (inner_near != top_level) : (inner_near == -top_level);
      assign inner_error = {{(E_W - 11) {!estimate[10]}}, !estimate[10], estimate[9:0]};

      assign top_high = estimate[B_W-1:10] - {3'b000, top_level};
      assign top_neighbour_high = estimate[B_W-1:10] - {3'b000, top_level} + 8'd2;
      assign bottom_high = estimate[B_W-1:10] + {3'b000, top_level};
      assign bottom_neighbour_high = estimate[B_W-1:10] + {3'b000, top_level} - 8'd2;
      assign top_error = {top_high, estimate[9:0]};
      assign top_neighbour_error = {top_neighbour_high, estimate[9:0]};
      assign bottom_error = {bottom_high, estimate[9:0]};
      assign bottom_neighbour_error = {bottom_neighbour_high, estimate[9:0]};

      assign near = above ? top_level : below ? -top_level : inner_near;
      assign up = above ? 1'b0 : below ? 1'b1 : inner_up;
      assign near_error = above ? top_error : below ? bottom_error : inner_error;
      assign neighbour_error = above ? top_neighbour_error
                             : below ? bottom_neighbour_error
                             : inner_up ? inner_error - 18'sd2048 : inner_error + 18'sd2048;

      assign near_bus[dim*LEVEL_W+:LEVEL_W] = near;
      assign neighbour_bus[dim*LEVEL_W+:LEVEL_W] = up ? near + 5'd2 : near - 5'd2;
      assign up_bus[dim] = up;
      assign near_error_bus[dim*E_W+:E_W] = near_error;
      assign neighbour_error_bus[dim*E_W+:E_W] = neighbour_error;
    end
  endgenerate

  reg [DIMS*LEVEL_W-1:0] near_reg;
  reg [DIMS*LEVEL_W-1:0] neighbour_reg;
  reg [        DIMS-1:0] up_reg;
  reg [    DIMS*E_W-1:0] near_error_reg;
  reg [    DIMS*E_W-1:0] neighbour_error_reg;

  always @(posedge clk) begin
    near_reg            <= near_bus;
    neighbour_reg       <= neighbour_bus;
    up_reg              <= up_bus;
    near_error_reg      <= near_error_bus;
    neighbour_error_reg <= neighbour_error_bus;
  end

  // Choose the nearer one-axis neighbour
  // With s = (c' - c) / 2 and e = b - c * 2^10, the growth of the squared
  // distance on an axis is 2^12 * (2^10 - s * e), so the I neighbour is the
  // nearer one when sI * eI >= sQ * eQ.
  wire signed [         E_W-1:0] error_i;
  wire signed [         E_W-1:0] error_q;
  wire signed [           E_W:0] error_sum;
  wire signed [           E_W:0] error_difference;
  wire                           pick_next;
  reg                            pick_reg;
  reg                            pick_late_reg;
  reg         [DIMS*LEVEL_W-1:0] near_late_reg;
  reg         [DIMS*LEVEL_W-1:0] neighbour_late_reg;

  assign error_i = near_error_reg[E_W-1:0];
  assign error_q = near_error_reg[2*E_W-1:E_W];
  assign error_sum = {error_i[E_W-1], error_i} + {error_q[E_W-1], error_q};
  assign error_difference = {error_i[E_W-1], error_i} - {error_q[E_W-1], error_q};
  assign pick_next = up_reg[0] ? (up_reg[1] ? !error_difference[E_W] : !error_sum[E_W])
                               : (up_reg[1] ? (error_sum[E_W] || error_sum == 0)
                                            : (error_difference[E_W] || error_difference == 0));

  always @(posedge clk) begin
    pick_reg           <= pick_next;
    pick_late_reg      <= pick_reg;
    near_late_reg      <= near_reg;
    neighbour_late_reg <= neighbour_reg;
  end

  assign near_i      = near_late_reg[LEVEL_W-1:0];
  assign near_q      = near_late_reg[2*LEVEL_W-1:LEVEL_W];
  assign neighbour_i = neighbour_late_reg[LEVEL_W-1:0];
  assign neighbour_q = neighbour_late_reg[2*LEVEL_W-1:LEVEL_W];
  assign pick_i      = pick_reg;
  assign pick_i_late = pick_late_reg;

  // Square the four distances
  // The rounding half of q8 rides on both I squares, because every child
  // takes exactly one of them.
  wire [4*SQUARE_W-1:0] square_bus;

  generate
    for (value = 0; value < 4; value = value + 1) begin : g_square
      wire signed [                  E_W-1:0] error;
      reg signed  [ SQUARE_LOW_PRODUCT_W-1:0] low_reg;
      reg signed  [SQUARE_HIGH_PRODUCT_W-1:0] high_reg;
      wire signed [         SQUARE_SUM_W-1:0] square_next;
      reg         [             SQUARE_W-1:0] square_reg;

      // Values 0 to 3 are eI, eQ, e'I and e'Q
      if (value < 2) begin : g_near
        assign error = near_error_reg[value*E_W+:E_W];
      end else begin : g_neighbour
        assign error = neighbour_error_reg[(value-2)*E_W+:E_W];
      end

      always @(posedge clk) begin
        low_reg <= error * $signed(
            {1'b0, error[SQUARE_LOW_W-1:0]}
        ) + $signed(
            (value % 2 == 0) ? SQUARE_HALF : {SQUARE_LOW_PRODUCT_W{1'b0}}
        );
        high_reg <= error * $signed(error[E_W-1:SQUARE_LOW_W]);
      end

      assign square_next = {{(SQUARE_SUM_W - SQUARE_LOW_PRODUCT_W) {low_reg[SQUARE_LOW_PRODUCT_W-1]}}, low_reg}
                         + ({{(SQUARE_SUM_W - SQUARE_HIGH_PRODUCT_W) {high_reg[SQUARE_HIGH_PRODUCT_W-1]}},
                             high_reg} <<< SQUARE_LOW_W);

      always @(posedge clk) begin
        square_reg <= square_next[SQUARE_W-1:0];
      end

      assign square_bus[value*SQUARE_W+:SQUARE_W] = square_reg;

      wire unused_square;
      assign unused_square = ^square_next[SQUARE_SUM_W-1:SQUARE_W];
    end
  endgenerate

  assign near_square_i      = square_bus[SQUARE_W-1:0];
  assign near_square_q      = square_bus[2*SQUARE_W-1:SQUARE_W];
  assign neighbour_square_i = square_bus[3*SQUARE_W-1:2*SQUARE_W];
  assign neighbour_square_q = square_bus[4*SQUARE_W-1:3*SQUARE_W];

endmodule
