// K-best level operands

`include "hmd_defs.vh"

module hmd_kbest_operands #(
    parameter LEVEL = 0,
    parameter SURVIVORS = 1,
    parameter LANES = 1,
    // Derived, leave at default
    parameter PAIRS_W = (LEVEL > 0 ? LEVEL : 1) * `HMD_KB_SV_LEV_W,
    parameter MULTIPLE_W = `HMD_KB_RS_W + 4,
    parameter MULTIPLES_W = (LEVEL > 0 ? LEVEL : 1) * 2 * 8 * MULTIPLE_W,
    parameter HALF_W = `HMD_KB_T_W + 11
) (
    input  wire                          clk,
    // Element in
    input  wire                          s_valid,
    input  wire                          s_entry,
    input  wire [`HMD_KB_LIST_BUS_W-1:0] s_list,
    input  wire [                 255:0] s_y,
    input  wire [     2*`HMD_KB_C_W-1:0] c_rows,
    // Phases and the entry of each step a cycle ahead of it
    input  wire                          launch_valid,
    input  wire                          entry_gain,
    input  wire                          entry_estimate,
    input  wire                          entry_square,
    input  wire                          entry_metric,
    input  wire                          entry_shift,
    input  wire                          bypass_square,
    input  wire                          bypass_metric,
    // Operands of the target lanes
    output wire [     LANES*PAIRS_W-1:0] lane_pairs,
    output wire [       2*`HMD_IQ_W-1:0] y,
    output wire [       MULTIPLES_W-1:0] multiples,
    output wire [      `HMD_KB_GI_W-1:0] gain,
    output wire [            HALF_W-1:0] half,
    output wire [                   4:0] gain_shift,
    output wire [                   1:0] mod,
    // Operands of the child units
    output wire [       `HMD_KB_M_W-1:0] noise_gain,
    output wire [       `HMD_KB_M_W-1:0] metric_gain,
    output wire [       `HMD_KB_X_W-1:0] noise_shift,
    output wire [       `HMD_KB_X_W-1:0] metric_shift
);

  localparam C_W = `HMD_KB_C_W;
  localparam SV_W = `HMD_KB_SV_W;
  localparam PAIR_W = `HMD_KB_SV_LEV_W;
  localparam RS_W = `HMD_KB_RS_W;
  localparam GI_W = `HMD_KB_GI_W;
  localparam M_W = `HMD_KB_M_W;
  localparam X_W = `HMD_KB_X_W;
  localparam IQ_W = `HMD_IQ_W;
  localparam PATH_W = LEVEL * PAIR_W;
  localparam K_W = 5;
  localparam SCALAR_W = C_W - `HMD_KB_C_GI_LSB;
  localparam SCALAR_GI_LSB = 0;
  localparam SCALAR_K_LSB = `HMD_KB_C_K_LSB - `HMD_KB_C_GI_LSB;
  localparam SCALAR_MD_LSB = `HMD_KB_C_MD_LSB - `HMD_KB_C_GI_LSB;
  localparam SCALAR_ED_LSB = `HMD_KB_C_ED_LSB - `HMD_KB_C_GI_LSB;
  localparam SCALAR_MV_LSB = `HMD_KB_C_MV_LSB - `HMD_KB_C_GI_LSB;
  localparam SCALAR_EV_LSB = `HMD_KB_C_EV_LSB - `HMD_KB_C_GI_LSB;
  localparam SCALAR_MOD_LSB = `HMD_KB_C_MOD_LSB - `HMD_KB_C_GI_LSB;
  localparam [X_W-1:0] SHIFT_TOP = 6'd39;

  genvar level;
  genvar part;
  genvar lane;
  genvar row;

  // Copy the scalar constants
  // An entry's constants hold still while its elements are in the search, so
  // a copy a cycle behind c_rows serves every step.
  reg [2*SCALAR_W-1:0] scalars_reg;

  always @(posedge clk) begin
    scalars_reg <= {c_rows[C_W+`HMD_KB_C_GI_LSB+:SCALAR_W], c_rows[`HMD_KB_C_GI_LSB+:SCALAR_W]};
  end

  // Select the constants of each step
  // A bypass element gets zero gains, so every child keeps its parent's PED.
  wire [SCALAR_W-1:0] row_gain;
  wire [SCALAR_W-1:0] row_estimate;
  wire [SCALAR_W-1:0] row_square;
  wire [SCALAR_W-1:0] row_metric;
  wire [SCALAR_W-1:0] row_shift;

  assign row_gain     = scalars_reg[entry_gain*SCALAR_W+:SCALAR_W];
  assign row_estimate = scalars_reg[entry_estimate*SCALAR_W+:SCALAR_W];
  assign row_square   = scalars_reg[entry_square*SCALAR_W+:SCALAR_W];
  assign row_metric   = scalars_reg[entry_metric*SCALAR_W+:SCALAR_W];
  assign row_shift    = scalars_reg[entry_shift*SCALAR_W+:SCALAR_W];

  wire [   K_W-1:0] gain_round;
  reg  [  GI_W-1:0] gain_reg;
  reg  [HALF_W-1:0] half_reg;
  reg  [   K_W-1:0] gain_shift_reg;
  reg  [       1:0] mod_reg;
  reg  [   M_W-1:0] noise_gain_reg;
  reg  [   M_W-1:0] metric_gain_reg;
  reg  [   X_W-1:0] noise_shift_reg;
  reg  [   X_W-1:0] metric_shift_reg;

  assign gain_round = row_gain[SCALAR_K_LSB+:K_W];

  always @(posedge clk) begin
    gain_reg <= row_gain[SCALAR_GI_LSB+:GI_W];
    half_reg         <= (gain_round == {K_W{1'b0}}) ? {HALF_W{1'b0}}
                                                    : ({{(HALF_W - 1) {1'b0}}, 1'b1} << (gain_round - 1'b1));
    gain_shift_reg <= row_estimate[SCALAR_K_LSB+:K_W];
    mod_reg <= row_estimate[SCALAR_MOD_LSB+:2];
    noise_gain_reg <= bypass_square ? {M_W{1'b0}} : row_square[SCALAR_MV_LSB+:M_W];
    metric_gain_reg <= bypass_metric ? {M_W{1'b0}} : row_metric[SCALAR_MD_LSB+:M_W];
    noise_shift_reg <= SHIFT_TOP - row_metric[SCALAR_EV_LSB+:X_W];
    metric_shift_reg <= SHIFT_TOP - row_shift[SCALAR_ED_LSB+:X_W];
  end

  assign gain         = gain_reg;
  assign half         = half_reg;
  assign gain_shift   = gain_shift_reg;
  assign mod          = mod_reg;
  assign noise_gain   = noise_gain_reg;
  assign metric_gain  = metric_gain_reg;
  assign noise_shift  = noise_shift_reg;
  assign metric_shift = metric_shift_reg;

  // Form the odd multiples of Rs
  generate
    if (LEVEL > 0) begin : g_tables
      for (level = 0; level < LEVEL; level = level + 1) begin : g_level
        for (part = 0; part < 2; part = part + 1) begin : g_part
          localparam RS_LSB = `HMD_KB_C_RS_LSB + (2 * level + part) * RS_W;

          reg         [      RS_W-1:0] rs_reg;
          wire signed [MULTIPLE_W-1:0] one;
          wire signed [MULTIPLE_W-1:0] two;
          wire signed [MULTIPLE_W-1:0] four;
          wire signed [MULTIPLE_W-1:0] eight;
          wire signed [MULTIPLE_W-1:0] sixteen;

          always @(posedge clk) begin
            if (s_valid) begin
              rs_reg <= s_entry ? c_rows[C_W+RS_LSB+:RS_W] : c_rows[RS_LSB+:RS_W];
            end
          end

          assign one = {{(MULTIPLE_W - RS_W) {rs_reg[RS_W-1]}}, rs_reg};
          assign two = one <<< 1;
          assign four = one <<< 2;
          assign eight = one <<< 3;
          assign sixteen = one <<< 4;

          assign multiples[(2*level+part)*8*MULTIPLE_W+:8*MULTIPLE_W] = {
            sixteen - one,
            eight + four + one,
            eight + two + one,
            eight + one,
            eight - one,
            four + one,
            two + one,
            one
          };
        end
      end
    end else begin : g_no_tables
      assign multiples = {MULTIPLES_W{1'b0}};
    end
  endgenerate

  // Hold the paths and ỹ
  // The paths shift down by LANES survivors a phase, so lane k always reads
  // held survivor k.
  reg [2*IQ_W-1:0] y_hold_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      y_hold_reg <= s_y[LEVEL*2*IQ_W+:2*IQ_W];
    end
  end

  assign y = y_hold_reg;

  generate
    if (LEVEL > 0) begin : g_held
      localparam HOLD_W = SURVIVORS * PATH_W;

      reg  [HOLD_W-1:0] paths_hold_reg;
      wire [HOLD_W-1:0] paths_in;

      for (row = 0; row < SURVIVORS; row = row + 1) begin : g_held_row
        assign paths_in[row*PATH_W+:PATH_W] = s_list[row*SV_W+`HMD_KB_SV_LEV_LSB+:PATH_W];
      end

      always @(posedge clk) begin
        if (s_valid) begin
          paths_hold_reg <= paths_in;
        end else if (launch_valid) begin
          paths_hold_reg <= {{(LANES * PATH_W) {1'b0}}, paths_hold_reg[HOLD_W-1:LANES*PATH_W]};
        end
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        if (lane < SURVIVORS) begin : g_some
          assign lane_pairs[lane*PAIRS_W+:PAIRS_W] = paths_hold_reg[lane*PATH_W+:PATH_W];
        end else begin : g_none
          assign lane_pairs[lane*PAIRS_W+:PAIRS_W] = {PAIRS_W{1'b0}};
        end
      end
    end else begin : g_root_lane
      wire [PAIRS_W-1:0] pairs;
      wire               unused_held;

      assign pairs = {PAIRS_W{1'b0}};
      assign lane_pairs = pairs;
      assign unused_held = ^{s_list, launch_valid};
    end
  endgenerate

  // Tie off the unread fields
  wire unused_operands;
  assign unused_operands = ^{s_entry, s_list, s_y, c_rows, row_gain, row_estimate, row_square, row_metric,
                             row_shift};

endmodule
