// Downlink precoder normalization

`include "hmd_defs.vh"

module hmd_precode #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter SLOTS = NUM_LAYERS / 2,
    parameter NUM_BLOCKS = NUM_ANT / `HMD_LANES,
    parameter ANT_W = $clog2(NUM_ANT),
    parameter WORD_W = 2 * `HMD_WORK_W,
    parameter ROW_INDEX_W = 4,
    parameter GEN_W = `HMD_RCP_TAG_W - ROW_INDEX_W,
    parameter ANT_INDEX_W = 6,
    parameter BLOCK_INDEX_W = 2
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               flush,
    // Group start and settings
    input  wire                               take,
    input  wire [                  GEN_W-1:0] gen,
    input  wire [        `HMD_D_LAYERS_W-1:0] layers,
    input  wire [             NUM_BLOCKS-1:0] blocks,
    input  wire [NUM_LAYERS*`HMD_POWER_W-1:0] power,
    // Rows of Wf from the backward substitution, one chunk per cycle
    input  wire                               row_valid,
    input  wire [            ROW_INDEX_W-1:0] row_index,
    input  wire                               row_last,
    input  wire [           SLOTS*WORD_W-1:0] row_data,
    // Inverse square root requests
    output wire                               req_valid,
    output wire [          `HMD_RCP_IN_W-1:0] req_value,
    output wire [         `HMD_RCP_TAG_W-1:0] req_tag,
    input  wire                               rsp_valid,
    input  wire [         `HMD_RCP_TAG_W-1:0] rsp_tag,
    input  wire [         `HMD_RCP_EXP_W-1:0] rsp_exp,
    input  wire [        `HMD_RCP_MANT_W-1:0] rsp_isqrt,
    // Columns of Wf, one antenna at a time
    output wire [                  ANT_W-1:0] col_index,
    input  wire [      NUM_LAYERS*WORD_W-1:0] col_data,
    // W slot writes
    output wire                               bld_we,
    output wire [            ROW_INDEX_W-1:0] bld_row,
    output wire [          BLOCK_INDEX_W-1:0] bld_block,
    output wire [            `HMD_BEAT_W-1:0] bld_wdata,
    output wire                               bld_shift_we,
    output wire [            ANT_INDEX_W-1:0] bld_shift_row,
    output wire [           `HMD_SHIFT_W-1:0] bld_shift,
    output wire                               done
);

  localparam X_W = `HMD_WORK_W;
  localparam M_W = `HMD_W_MANT_W;
  localparam BLOCK_W = (NUM_BLOCKS > 1) ? $clog2(NUM_BLOCKS) : 1;
  localparam TQ_W = 6;
  localparam ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;
  localparam LANE_W = $clog2(`HMD_LANES);
  localparam LANE_BITS = `HMD_BEAT_W / `HMD_LANES;
  localparam COUNT_W = 7;
  localparam integer LAST_LANE_VALUE = `HMD_LANES - 1;
  localparam [LANE_W-1:0] LAST_LANE = LAST_LANE_VALUE[LANE_W-1:0];

  // Gain and coefficient datapath
  localparam GAIN_W = 24;
  localparam GAIN_HALF_W = GAIN_W / 2;
  localparam CPART_W = X_W + GAIN_HALF_W + 1;
  localparam Y_W = 57;
  localparam CF_W = 24;
  localparam T_W = 6;
  localparam E_W = 4;
  localparam [E_W-1:0] EXPONENT_OFFSET = 14;
  localparam Y_SHIFT = 8;
  localparam INTEGER_W = 32;
  localparam [`HMD_SHIFT_W-1:0] SHIFT_BASE = `HMD_DL_COEF_F;

  genvar lane;
  genvar layer;
  integer mask_index;
  integer block_index;
  integer or_index;
  integer bit_index;

  wire clear;

  assign clear = !rst_n || flush || take;

  // Row norms and inverse square root requests
  wire [ROW_INDEX_W-1:0] req_row;
  wire [TQ_W-1:0] req_tq;
  wire [`HMD_POWER_W-1:0] req_power;

  hmd_precode_norm #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_norm (
      .clk      (clk),
      .clear    (clear),
      .power    (power),
      .row_valid(row_valid),
      .row_index(row_index),
      .row_last (row_last),
      .row_data (row_data),
      .req_valid(req_valid),
      .req_value(req_value),
      .req_row  (req_row),
      .req_tq   (req_tq),
      .req_power(req_power)
  );

  assign req_tag = {gen, req_row};

  // Per-layer gains, written at the request and at the result
  wire accept;
  wire [NUM_LAYERS-1:0] wait_vec;
  wire [NUM_LAYERS-1:0] gain_valid;
  wire [NUM_LAYERS*GAIN_W-1:0] gain_vec;
  wire [NUM_LAYERS*T_W-1:0] t_vec;

  hmd_precode_gain #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_gain (
      .clk       (clk),
      .clear     (clear),
      .gen       (gen),
      .set_valid (req_valid),
      .set_row   (req_row[ROW_W-1:0]),
      .set_tq    (req_tq),
      .set_power (req_power),
      .rsp_valid (rsp_valid),
      .rsp_tag   (rsp_tag),
      .rsp_exp   (rsp_exp),
      .rsp_isqrt (rsp_isqrt),
      .accept    (accept),
      .wait_vec  (wait_vec),
      .gain_valid(gain_valid),
      .gain_vec  (gain_vec),
      .t_vec     (t_vec)
  );

  // Antenna pass
  // The column of the next antenna is read while the current one is in the
  // multipliers, so the position runs one antenna ahead of the pass.
  reg [NUM_LAYERS-1:0] layer_mask;
  reg [BLOCK_W-1:0] first_block;
  reg [BLOCK_W-1:0] next_block;
  reg next_found;
  reg [COUNT_W-1:0] block_count;

  always @(*) begin
    for (mask_index = 0; mask_index < NUM_LAYERS; mask_index = mask_index + 1) begin
      layer_mask[mask_index] = (mask_index < {{(INTEGER_W - `HMD_D_LAYERS_W) {1'b0}}, layers});
    end

    first_block = {BLOCK_W{1'b0}};
    block_count = {COUNT_W{1'b0}};
    for (mask_index = NUM_BLOCKS - 1; mask_index >= 0; mask_index = mask_index - 1) begin
      if (blocks[mask_index]) begin
        first_block = mask_index[BLOCK_W-1:0];
        block_count = block_count + 1'b1;
      end
    end
  end

  reg running_reg;
  reg finished_reg;
  reg [BLOCK_W-1:0] pos_block_reg;
  reg [LANE_W-1:0] pos_lane_reg;
  reg [COUNT_W-1:0] remaining_reg;
  reg [NUM_LAYERS*WORD_W-1:0] column_reg;
  reg [ANT_W-1:0] column_ant_reg;

  wire ready;
  wire start;
  wire advance;

  assign ready   = ((gain_valid | ~layer_mask) == {NUM_LAYERS{1'b1}}) && (gain_valid != {NUM_LAYERS{1'b0}});
  assign start = ready && !running_reg && !finished_reg;
  assign advance = start || running_reg;

  always @(*) begin
    next_block = pos_block_reg;
    next_found = 1'b0;
    for (block_index = NUM_BLOCKS - 1; block_index >= 0; block_index = block_index - 1) begin
      if (blocks[block_index] && (block_index[BLOCK_W-1:0] > pos_block_reg)) begin
        next_block = block_index[BLOCK_W-1:0];
        next_found = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      running_reg   <= 1'b0;
      finished_reg  <= 1'b0;
      remaining_reg <= {COUNT_W{1'b0}};
    end else if (start) begin
      running_reg   <= 1'b1;
      remaining_reg <= {block_count[COUNT_W-LANE_W-1:0], {LANE_W{1'b0}}} - 1'b1;
    end else if (running_reg) begin
      remaining_reg <= remaining_reg - 1'b1;
      if (remaining_reg == {COUNT_W{1'b0}}) begin
        running_reg  <= 1'b0;
        finished_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!running_reg && !start) begin
      pos_block_reg <= first_block;
      pos_lane_reg  <= {LANE_W{1'b0}};
    end else if (advance) begin
      pos_lane_reg <= pos_lane_reg + 1'b1;
      if ((pos_lane_reg == LAST_LANE) && next_found) begin
        pos_block_reg <= next_block;
      end
    end
  end

  generate
    if (NUM_BLOCKS > 1) begin : g_blocks
      assign col_index = {pos_block_reg, pos_lane_reg};
    end else begin : g_one_block
      assign col_index = pos_lane_reg;

      wire unused_block;

      assign unused_block = &{1'b0, pos_block_reg, next_block, first_block};
    end
  endgenerate

  always @(posedge clk) begin
    column_reg     <= col_data;
    column_ant_reg <= col_index;
  end

  // cf = sat24(rnd(conj(Wf) * g, ks + q + pe - 8)), formed as the product
  // times 2^8 rounded by ks + q + pe, which is never negative
  reg p2_valid_reg;
  reg p2_last_reg;
  reg [ANT_W-1:0] p2_ant_reg;
  reg p3_valid_reg;
  reg p3_last_reg;
  reg [ANT_W-1:0] p3_ant_reg;
  reg p4_valid_reg;
  reg p4_last_reg;
  reg [ANT_W-1:0] p4_ant_reg;
  reg p5_valid_reg;
  reg p5_last_reg;
  reg [ANT_W-1:0] p5_ant_reg;
  reg [E_W-1:0] p5_exp_reg;
  reg p6_valid_reg;
  reg p6_last_reg;
  reg [ANT_W-1:0] p6_ant_reg;
  reg [E_W-1:0] p6_exp_reg;

  wire [NUM_LAYERS*2*CF_W-1:0] cf;
  wire [NUM_LAYERS*2*CF_W-1:0] cf_reg_vec;
  wire [NUM_LAYERS*2*M_W-1:0] mantissa;

  reg [NUM_LAYERS*2*CF_W-1:0] p4_cf_reg;
  reg [NUM_LAYERS*2*CF_W-1:0] p5_cf_reg;
  reg [NUM_LAYERS*2*M_W-1:0] p6_mantissa_reg;

  always @(posedge clk) begin
    if (clear) begin
      p2_valid_reg <= 1'b0;
      p3_valid_reg <= 1'b0;
      p4_valid_reg <= 1'b0;
      p5_valid_reg <= 1'b0;
      p6_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= running_reg;
      p3_valid_reg <= p2_valid_reg;
      p4_valid_reg <= p3_valid_reg;
      p5_valid_reg <= p4_valid_reg;
      p6_valid_reg <= p5_valid_reg;
    end
  end

  always @(posedge clk) begin
    p2_last_reg <= (remaining_reg == {COUNT_W{1'b0}});
    p2_ant_reg  <= column_ant_reg;
    p3_last_reg <= p2_last_reg;
    p3_ant_reg  <= p2_ant_reg;
    p4_last_reg <= p3_last_reg;
    p4_ant_reg  <= p3_ant_reg;
    p5_last_reg <= p4_last_reg;
    p5_ant_reg  <= p4_ant_reg;
    p6_last_reg <= p5_last_reg;
    p6_ant_reg  <= p5_ant_reg;
  end

  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_coef
      wire [GAIN_W-1:0] gain;
      wire [T_W-1:0] t;
      wire [Y_W-1:0] bias;

      reg [Y_W-1:0] bias_reg;

      assign gain = gain_vec[layer*GAIN_W+:GAIN_W];
      assign t    = t_vec[layer*T_W+:T_W];
      assign bias = bias_reg;

      // Decode the rounding bias a cycle ahead, which keeps it off the sum.
      // The shift is settled before the pass starts and holds through it.
      always @(posedge clk) begin
        bias_reg <= (t == {T_W{1'b0}}) ? {Y_W{1'b0}} : ({{(Y_W - 1) {1'b0}}, 1'b1} << (t - 1'b1));
      end

      for (lane = 0; lane < 2; lane = lane + 1) begin : g_part
        localparam CF_LSB = (2 * layer + lane) * CF_W;

        wire signed [X_W-1:0] x;
        wire [Y_W-1:0] high;
        wire [Y_W-1:0] low;
        wire [Y_W-1:0] y;
        wire signed [Y_W-1:0] quotient;
        wire [CF_W-1:0] saturated;

        reg signed [CPART_W-1:0] high_reg;
        reg signed [CPART_W-1:0] low_reg;
        reg [Y_W-1:0] y_reg;

        assign x = column_reg[layer*WORD_W+lane*X_W+:X_W];

        // Multiply by the gain halves
        always @(posedge clk) begin
          high_reg <= x * $signed({1'b0, gain[GAIN_W-1:GAIN_HALF_W]});
          low_reg  <= x * $signed({1'b0, gain[GAIN_HALF_W-1:0]});
        end

        // Join the halves, conjugate and add the rounding bias
        assign high = {high_reg, {(GAIN_HALF_W + Y_SHIFT) {1'b0}}};
        assign low  = {{(Y_W - CPART_W - Y_SHIFT) {low_reg[CPART_W-1]}}, low_reg, {Y_SHIFT{1'b0}}};
        assign y    = (lane == 0) ? (bias + high + low) : (bias - high - low);

        always @(posedge clk) begin
          y_reg <= y;
        end

        // Shift and saturate
        assign quotient = $signed(y_reg) >>> t;

        hmd_chol_sat #(
            .IN_W (Y_W),
            .OUT_W(CF_W)
        ) u_sat (
            .value (quotient),
            .result(saturated)
        );

        assign cf[CF_LSB+:CF_W] = layer_mask[layer] ? saturated : {CF_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    p4_cf_reg <= cf;
  end

  // Row exponent e = max(0, bitlen(M) - 15)
  // bitlen of the row maximum equals bitlen of the OR of the magnitudes.
  reg [CF_W-1:0] row_or;
  reg [CF_W-1:0] magnitude;
  reg [ E_W-1:0] exponent;

  always @(*) begin
    row_or = {CF_W{1'b0}};
    for (or_index = 0; or_index < 2 * NUM_LAYERS; or_index = or_index + 1) begin
      magnitude = p4_cf_reg[or_index*CF_W+:CF_W];
      if (magnitude[CF_W-1]) begin
        magnitude = -magnitude;
      end
      row_or = row_or | magnitude;
    end

    exponent = {E_W{1'b0}};
    for (bit_index = M_W - 1; bit_index < CF_W; bit_index = bit_index + 1) begin
      if (row_or[bit_index]) begin
        exponent = bit_index[E_W-1:0] - EXPONENT_OFFSET;
      end
    end
  end

  always @(posedge clk) begin
    p5_cf_reg  <= p4_cf_reg;
    p5_exp_reg <= exponent;
  end

  assign cf_reg_vec = p5_cf_reg;

  // Cm = sat16(rnd(cf, e))
  generate
    for (lane = 0; lane < 2 * NUM_LAYERS; lane = lane + 1) begin : g_round
      wire signed [CF_W-1:0] value;
      wire signed [  CF_W:0] widened;
      wire signed [  CF_W:0] shifted_value;
      wire signed [  CF_W:0] rounded_value;

      assign value = cf_reg_vec[lane*CF_W+:CF_W];
      assign widened = {value, 1'b0};
      assign shifted_value = widened >>> p5_exp_reg;
      assign rounded_value = shifted_value + 1'b1;

      hmd_chol_sat #(
          .IN_W (CF_W),
          .OUT_W(M_W)
      ) u_sat (
          .value (rounded_value[CF_W:1]),
          .result(mantissa[lane*M_W+:M_W])
      );

      wire unused_round;

      assign unused_round = rounded_value[0];
    end
  endgenerate

  always @(posedge clk) begin
    p6_mantissa_reg <= mantissa;
    p6_exp_reg      <= p5_exp_reg;
  end

  // W slot writes, layer l in lane l
  wire [ANT_INDEX_W-1:0] ant_wide;

  generate
    if (ANT_W < ANT_INDEX_W) begin : g_narrow_ant
      assign ant_wide = {{(ANT_INDEX_W - ANT_W) {1'b0}}, p6_ant_reg};
    end else begin : g_full_ant
      assign ant_wide = p6_ant_reg;
    end
  endgenerate

  generate
    for (lane = 0; lane < `HMD_LANES; lane = lane + 1) begin : g_write
      if (lane < NUM_LAYERS) begin : g_used
        assign bld_wdata[lane*LANE_BITS+:LANE_BITS] = {
          p6_mantissa_reg[(2*lane+1)*M_W+:M_W], p6_mantissa_reg[(2*lane)*M_W+:M_W]
        };
      end else begin : g_empty
        assign bld_wdata[lane*LANE_BITS+:LANE_BITS] = {LANE_BITS{1'b0}};
      end
    end
  endgenerate

  assign bld_we        = p6_valid_reg;
  assign bld_row       = ant_wide[LANE_W-1:0];
  assign bld_block     = ant_wide[ANT_INDEX_W-1:LANE_W];
  assign bld_shift_we  = p6_valid_reg;
  assign bld_shift_row = ant_wide;
  assign bld_shift     = SHIFT_BASE - {{(`HMD_SHIFT_W - E_W) {1'b0}}, p6_exp_reg};
  assign done          = p6_valid_reg && p6_last_reg;

  // Unused sideband
  wire unused_precode;

  assign unused_precode = &{1'b0, block_count[COUNT_W-1:COUNT_W-LANE_W], accept, wait_vec};

endmodule
