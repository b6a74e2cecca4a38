// Jacobi iteration matrix rows

`include "hmd_defs.vh"

module hmd_jacobi_rows #(
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter UPPER = NUM_LAYERS * (NUM_LAYERS + 1) / 2,
    parameter A_WORD_W = 2 * `HMD_CHOL_W,
    parameter ROW_INDEX_W = 4,
    parameter STAGES = 6
) (
    input  wire                                  clk,
    input  wire                                  clear,
    input  wire                                  take,
    input  wire                                  run,
    input  wire                                  claimed,
    input  wire [           `HMD_D_LAYERS_W-1:0] layers,
    input  wire [            UPPER*A_WORD_W-1:0] a_words,
    // Diagonal reciprocals
    input  wire [                NUM_LAYERS-1:0] mr_valid,
    input  wire [NUM_LAYERS*`HMD_RCP_MANT_W-1:0] mr_vec,
    input  wire [ NUM_LAYERS*`HMD_RCP_EXP_W-1:0] k_vec,
    // Rows of R, one a cycle
    output wire [                      STAGES:1] row_stages,
    output wire [               ROW_INDEX_W-1:0] row_layer,
    output wire [              `HMD_SHIFT_W-1:0] row_shift,
    output wire [2*NUM_LAYERS*`HMD_W_MANT_W-1:0] row_mantissa
);

  localparam C_W = `HMD_CHOL_W;
  localparam A_W = C_W + 1;
  localparam MANT_W = `HMD_RCP_MANT_W;
  localparam HALF_W = MANT_W / 2;
  localparam EXP_W = `HMD_RCP_EXP_W;
  localparam PP_W = A_W + HALF_W + 1;
  localparam X_W = A_W + MANT_W;
  localparam MAG_W = X_W - 1;
  localparam M_W = `HMD_W_MANT_W;
  localparam ER_W = 5;
  localparam SH_W = `HMD_SHIFT_W;
  localparam ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;
  localparam PARTS = 2 * NUM_LAYERS;
  localparam ROUND_W = M_W + 2;
  localparam SHR_W = 7;

  localparam LAYERS_W = `HMD_D_LAYERS_W;
  localparam [LAYERS_W-1:0] LAYER_COUNT = NUM_LAYERS[LAYERS_W-1:0];
  localparam [SHR_W-1:0] SHR_BASE = 22;
  localparam [ER_W-1:0] EXPONENT_OFFSET = 14;

  genvar lane;
  genvar part;
  integer or_index;
  integer bit_index;

  // Upper-triangle entry (i, j), i <= j, of the hand-over
  function automatic integer upper_index;
    input integer i;
    input integer j;
    begin
      upper_index = i * NUM_LAYERS - i * (i - 1) / 2 + (j - i);
    end
  endfunction

  // Row pipeline valid bits, numbered by stage
  reg [STAGES:1] row_valid_reg;

  // Issue the rows of R in order, each once its mr is known
  // Rows at or above L need no result and carry zeros.
  reg [`HMD_D_LAYERS_W-1:0] row_next_reg;

  wire [ROW_W-1:0] row_select;
  wire row_go;

  assign row_select = row_next_reg[ROW_W-1:0];
  assign row_go = run && claimed && (row_next_reg < LAYER_COUNT) && ((row_next_reg >= layers) || mr_valid[row_select]);

  always @(posedge clk) begin
    if (take) begin
      row_next_reg <= {`HMD_D_LAYERS_W{1'b0}};
    end else if (row_go) begin
      row_next_reg <= row_next_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      row_valid_reg <= {STAGES{1'b0}};
    end else begin
      row_valid_reg <= {row_valid_reg[STAGES-1:1], row_go};
    end
  end

  // Select row i of A, the lower half conjugated from its mirror
  reg [ROW_INDEX_W-1:0] s1_row_reg;
  reg [EXP_W-1:0] s1_k_reg;
  reg [MANT_W-1:0] s1_mr_reg;
  reg [PARTS*A_W-1:0] s1_a_reg;

  wire row_live;

  assign row_live = (row_next_reg < layers);

  generate
    for (lane = 0; lane < NUM_LAYERS; lane = lane + 1) begin : g_select
      integer row_index;

      reg [A_WORD_W-1:0] entry;
      reg mirror;

      wire signed [A_W-1:0] entry_re;
      wire signed [A_W-1:0] entry_im;
      wire lane_live;

      always @(*) begin
        entry  = {A_WORD_W{1'b0}};
        mirror = 1'b0;
        for (row_index = 0; row_index < NUM_LAYERS; row_index = row_index + 1) begin
          if (row_select == row_index[ROW_W-1:0]) begin
            if (lane > row_index) begin
              entry = a_words[upper_index(row_index, lane)*A_WORD_W+:A_WORD_W];
            end else if (lane < row_index) begin
              entry  = a_words[upper_index(lane, row_index)*A_WORD_W+:A_WORD_W];
              mirror = 1'b1;
            end
          end
        end
      end

      assign lane_live = row_live && (lane < layers);
      assign entry_re  = {entry[C_W-1], entry[C_W-1:0]};
      assign entry_im  = {entry[2*C_W-1], entry[2*C_W-1:C_W]};

      always @(posedge clk) begin
        s1_a_reg[(2*lane)*A_W+:A_W] <= lane_live ? entry_re : {A_W{1'b0}};
        s1_a_reg[(2*lane+1)*A_W+:A_W] <= !lane_live ? {A_W{1'b0}} : (mirror ? -entry_im : entry_im);
      end
    end
  endgenerate

  always @(posedge clk) begin
    s1_row_reg <= row_next_reg[ROW_INDEX_W-1:0];
    s1_k_reg   <= k_vec[row_select*EXP_W+:EXP_W];
    s1_mr_reg  <= mr_vec[row_select*MANT_W+:MANT_W];
  end

  // X[i][j] = A[i][j] * mr[i], from the products with both halves of mr
  reg [ROW_INDEX_W-1:0] s2_row_reg;
  reg [EXP_W-1:0] s2_k_reg;
  reg [PARTS*PP_W-1:0] s2_high_reg;
  reg [PARTS*PP_W-1:0] s2_low_reg;
  reg [ROW_INDEX_W-1:0] s3_row_reg;
  reg [EXP_W-1:0] s3_k_reg;
  reg [PARTS*X_W-1:0] s3_x_reg;

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_product
      wire signed [ A_W-1:0] a;
      wire signed [PP_W-1:0] high;
      wire signed [PP_W-1:0] low;
      wire signed [ X_W-1:0] high_wide;
      wire signed [ X_W-1:0] low_wide;

      assign a = s1_a_reg[part*A_W+:A_W];

      always @(posedge clk) begin
        s2_high_reg[part*PP_W+:PP_W] <= a * $signed({1'b0, s1_mr_reg[MANT_W-1:HALF_W]});
        s2_low_reg[part*PP_W+:PP_W]  <= a * $signed({1'b0, s1_mr_reg[HALF_W-1:0]});
      end

      assign high = s2_high_reg[part*PP_W+:PP_W];
      assign low = s2_low_reg[part*PP_W+:PP_W];
      assign high_wide = {high[X_W-HALF_W-1:0], {HALF_W{1'b0}}};
      assign low_wide = {{(X_W - PP_W) {low[PP_W-1]}}, low};

      always @(posedge clk) begin
        s3_x_reg[part*X_W+:X_W] <= high_wide + low_wide;
      end

      wire unused_high;

      assign unused_high = &{1'b0, high[PP_W-1:X_W-HALF_W]};
    end
  endgenerate

  always @(posedge clk) begin
    s2_row_reg <= s1_row_reg;
    s2_k_reg   <= s1_k_reg;
    s3_row_reg <= s2_row_reg;
    s3_k_reg   <= s2_k_reg;
  end

  // Magnitudes of both parts
  reg [ROW_INDEX_W-1:0] s4_row_reg;
  reg [EXP_W-1:0] s4_k_reg;
  reg [PARTS*X_W-1:0] s4_x_reg;
  reg [PARTS*MAG_W-1:0] s4_mag_reg;

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_magnitude
      wire [X_W-1:0] x;
      wire [X_W-1:0] negated;

      assign x = s3_x_reg[part*X_W+:X_W];
      assign negated = -x;

      always @(posedge clk) begin
        s4_mag_reg[part*MAG_W+:MAG_W] <= x[X_W-1] ? negated[MAG_W-1:0] : x[MAG_W-1:0];
      end

      wire unused_sign;

      assign unused_sign = negated[X_W-1];
    end
  endgenerate

  always @(posedge clk) begin
    s4_row_reg <= s3_row_reg;
    s4_k_reg   <= s3_k_reg;
    s4_x_reg   <= s3_x_reg;
  end

  // Row exponent er = max(0, bitlen(M) - 15)
  // bitlen of the row maximum equals bitlen of the OR of the magnitudes.
  reg [ROW_INDEX_W-1:0] s5_row_reg;
  reg [EXP_W-1:0] s5_k_reg;
  reg [PARTS*X_W-1:0] s5_x_reg;
  reg [ER_W-1:0] s5_er_reg;
  reg s5_nonzero_reg;
  reg [MAG_W-1:0] row_or;
  reg [ER_W-1:0] row_exponent;

  always @(*) begin
    row_or = {MAG_W{1'b0}};
    for (or_index = 0; or_index < PARTS; or_index = or_index + 1) begin
      row_or = row_or | s4_mag_reg[or_index*MAG_W+:MAG_W];
    end

    row_exponent = {ER_W{1'b0}};
    for (bit_index = M_W - 1; bit_index < MAG_W; bit_index = bit_index + 1) begin
      if (row_or[bit_index]) begin
        row_exponent = bit_index[ER_W-1:0] - EXPONENT_OFFSET;
      end
    end
  end

  always @(posedge clk) begin
    s5_row_reg     <= s4_row_reg;
    s5_k_reg       <= s4_k_reg;
    s5_x_reg       <= s4_x_reg;
    s5_er_reg      <= row_exponent;
    s5_nonzero_reg <= (row_or != {MAG_W{1'b0}});
  end

  // Rm = sat16(rnd(X, er)) and shr = 22 + 2k - er
  // The rounded value lies within [-2^15, 2^15], so its low bits suffice.
  reg [ROW_INDEX_W-1:0] s6_row_reg;
  reg [SH_W-1:0] s6_shr_reg;
  reg [PARTS*M_W-1:0] s6_rm_reg;

  wire [PARTS*M_W-1:0] rm;
  wire [SHR_W-1:0] shr;

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_round
      wire signed [X_W:0] widened;
      wire signed [X_W:0] shifted;
      wire [ROUND_W-1:0] rounded;

      assign widened = {s5_x_reg[part*X_W+:X_W], 1'b0};
      assign shifted = widened >>> s5_er_reg;
      assign rounded = shifted[ROUND_W-1:0] + 1'b1;

      hmd_chol_sat #(
          .IN_W (ROUND_W - 1),
          .OUT_W(M_W)
      ) u_sat (
          .value (rounded[ROUND_W-1:1]),
          .result(rm[part*M_W+:M_W])
      );

      wire unused_round;

      assign unused_round = &{1'b0, rounded[0], shifted[X_W:ROUND_W]};
    end
  endgenerate

  assign shr = SHR_BASE + {1'b0, s5_k_reg, 1'b0} - {{(SHR_W - ER_W) {1'b0}}, s5_er_reg};

  always @(posedge clk) begin
    s6_row_reg <= s5_row_reg;
    s6_shr_reg <= s5_nonzero_reg ? shr[SH_W-1:0] : {SH_W{1'b0}};
    s6_rm_reg  <= rm;
  end

  assign row_stages   = row_valid_reg;
  assign row_layer    = s6_row_reg;
  assign row_shift    = s6_shr_reg;
  assign row_mantissa = s6_rm_reg;

  // Unused sideband
  wire unused_rows;

  assign unused_rows = &{1'b0, shr[SHR_W-1]};

endmodule
