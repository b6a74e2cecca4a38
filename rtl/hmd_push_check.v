// Descriptor checks of a push

`include "hmd_defs.vh"

module hmd_push_check #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    parameter JACOBI_BUILT = 1,
    parameter KBEST_BUILT = (`HMD_KBEST_BUILT == 1'b1) ? 1 : 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire [`HMD_DESC_W-1:0] desc,
    output wire                   done,
    output wire [ `HMD_RSN_W-1:0] reason,
    output wire [ `HMD_RSN_W-1:0] late_reason
);

  localparam LAYER_COUNT = `HMD_MAX_LAYERS;
  localparam POWER_WIDTH = 16;
  localparam COUNT_WIDTH = 7;
  localparam CHUNK_WIDTH = 5;
  localparam PRODUCT_WIDTH = POWER_WIDTH + 8;
  localparam [POWER_WIDTH-1:0] POWER_FLOOR = {POWER_WIDTH{1'b0}};
  localparam [POWER_WIDTH-1:0] POWER_CEIL = {POWER_WIDTH{1'b1}};
  localparam [16:0] WEIGHT_MAX = 17'd32768;
  localparam [COUNT_WIDTH-1:0] MIN_ANTENNAS = 7'd8;
  localparam [`HMD_D_LAYERS_W-1:0] LAYER_LIMIT = NUM_LAYERS[`HMD_D_LAYERS_W-1:0];
  localparam [`HMD_D_MASK_W-1:0] MASK_OUTSIDE = (NUM_ANT >= `HMD_MAX_ANT) ? {`HMD_D_MASK_W{1'b0}} :
      ~((64'd1 << NUM_ANT) - 64'd1);
  localparam [`HMD_D_LAYERS_W-1:0] KBEST_LAYER_LIMIT = `HMD_KB_MAX_LAYERS;
  localparam STAGES = 6;
  localparam KB_FLAGS_W = 3;

  // Descriptor fields
  wire    [ `HMD_D_GSIZE_W-1:0] gsize = desc[`HMD_D_GSIZE_LSB+:`HMD_D_GSIZE_W];
  wire    [`HMD_D_GROUPS_W-1:0] groups = desc[`HMD_D_GROUPS_LSB+:`HMD_D_GROUPS_W];
  wire    [`HMD_D_LAYERS_W-1:0] layers = desc[`HMD_D_LAYERS_LSB+:`HMD_D_LAYERS_W];
  wire    [  `HMD_D_MASK_W-1:0] mask = desc[`HMD_D_MASK_LSB+:`HMD_D_MASK_W];
  wire    [    `HMD_D_JW_W-1:0] weight = desc[`HMD_D_JW_LSB+:`HMD_D_JW_W];
  wire    [  `HMD_D_LLRS_W-1:0] llr_scale = desc[`HMD_D_LLRS_LSB+:`HMD_D_LLRS_W];
  wire    [ `HMD_D_POWER_W-1:0] power = desc[`HMD_D_POWER_LSB+:`HMD_D_POWER_W];
  wire                          downlink = desc[`HMD_D_DIR_BIT];
  wire                          jacobi = desc[`HMD_D_MODE_BIT];
  wire                          kbest = desc[`HMD_D_KBEST_BIT];
  wire                          outsel = desc[`HMD_D_OUTSEL_BIT];

  reg     [         STAGES-1:0] stage_reg;

  // Stage 1: field ranges, chunk popcounts, first min/max level
  reg                           range_reg;
  reg                           dl_jacobi_reg;
  reg                           not_built_reg;
  reg                           downlink_reg;
  reg     [`HMD_D_LAYERS_W-1:0] layers_reg;
  reg     [  4*CHUNK_WIDTH-1:0] chunk_count_reg;
  reg     [  8*POWER_WIDTH-1:0] max1_reg;
  reg     [  8*POWER_WIDTH-1:0] min1_reg;
  reg     [     KB_FLAGS_W-1:0] kbest_reg;

  // Stage 2
  reg                           range2_reg;
  reg                           dl_jacobi2_reg;
  reg                           not_built2_reg;
  reg                           downlink2_reg;
  reg     [`HMD_D_LAYERS_W-1:0] layers2_reg;
  reg     [    COUNT_WIDTH-1:0] antenna_count_reg;
  reg     [  4*POWER_WIDTH-1:0] max2_reg;
  reg     [  4*POWER_WIDTH-1:0] min2_reg;
  reg     [     KB_FLAGS_W-1:0] kbest2_reg;

  // Stage 3
  reg     [                2:0] early3_reg;
  reg                           few_ant3_reg;
  reg                           layers3_reg;
  reg                           downlink3_reg;
  reg     [  2*POWER_WIDTH-1:0] max3_reg;
  reg     [  2*POWER_WIDTH-1:0] min3_reg;
  reg     [     KB_FLAGS_W-1:0] kbest3_reg;

  // Stage 4
  reg     [                4:0] early4_reg;
  reg                           downlink4_reg;
  reg     [    POWER_WIDTH-1:0] max4_reg;
  reg     [    POWER_WIDTH-1:0] min4_reg;
  reg     [     KB_FLAGS_W-1:0] kbest4_reg;

  // Stage 5
  reg     [                4:0] early5_reg;
  reg                           downlink5_reg;
  reg     [    POWER_WIDTH-1:0] max5_reg;
  reg     [  PRODUCT_WIDTH-1:0] limit5_reg;
  reg     [     KB_FLAGS_W-1:0] kbest5_reg;

  // Stage 6
  reg     [     `HMD_RSN_W-1:0] reason_reg;
  reg     [     `HMD_RSN_W-1:0] late_reason_reg;

  reg                           range_flag;
  reg     [  4*CHUNK_WIDTH-1:0] chunk_count;
  reg     [  8*POWER_WIDTH-1:0] max1;
  reg     [  8*POWER_WIDTH-1:0] min1;
  reg     [    POWER_WIDTH-1:0] power_high;
  reg     [    POWER_WIDTH-1:0] power_low;
  reg     [    COUNT_WIDTH-1:0] antenna_count;
  reg     [  4*POWER_WIDTH-1:0] max2;
  reg     [  4*POWER_WIDTH-1:0] min2;
  reg     [  2*POWER_WIDTH-1:0] max3;
  reg     [  2*POWER_WIDTH-1:0] min3;
  reg     [    POWER_WIDTH-1:0] max4;
  reg     [    POWER_WIDTH-1:0] min4;
  reg     [  PRODUCT_WIDTH-1:0] limit5;
  reg     [     `HMD_RSN_W-1:0] reason_next;
  reg     [     `HMD_RSN_W-1:0] late_reason_next;

  integer                       i;
  integer                       k;

  // Unused fields
  wire                          unused_fields;

  // Pick the larger and the smaller of two powers
  function [POWER_WIDTH-1:0] larger;
    input [POWER_WIDTH-1:0] a;
    input [POWER_WIDTH-1:0] b;
    begin
      larger = (a > b) ? a : b;
    end
  endfunction

  function [POWER_WIDTH-1:0] smaller;
    input [POWER_WIDTH-1:0] a;
    input [POWER_WIDTH-1:0] b;
    begin
      smaller = (a < b) ? a : b;
    end
  endfunction

  // Stage 1 logic
  // Layers at or above L take the neutral value of each tree, so they never
  // decide the spread.
  always @(*) begin
    range_flag = (gsize == 2'd3) || (groups == {`HMD_D_GROUPS_W{1'b0}}) ||
        (layers == {`HMD_D_LAYERS_W{1'b0}}) || (layers > LAYER_LIMIT) ||
        ((mask & MASK_OUTSIDE) != {`HMD_D_MASK_W{1'b0}}) ||
        (llr_scale == {`HMD_D_LLRS_W{1'b0}}) || (kbest && jacobi) ||
        (jacobi && ((weight == {`HMD_D_JW_W{1'b0}}) || ({1'b0, weight} > WEIGHT_MAX)));

    for (i = 0; i < LAYER_COUNT; i = i + 1) begin
      if (downlink && (i < layers) && (power[i*POWER_WIDTH+:POWER_WIDTH] == POWER_FLOOR)) begin
        range_flag = 1'b1;
      end
    end

    chunk_count = {4 * CHUNK_WIDTH{1'b0}};
    for (i = 0; i < 4; i = i + 1) begin
      for (k = 0; k < 16; k = k + 1) begin
        chunk_count[i*CHUNK_WIDTH+:CHUNK_WIDTH] = chunk_count[i*CHUNK_WIDTH+:CHUNK_WIDTH] +
            {{(CHUNK_WIDTH - 1) {1'b0}}, mask[i*16+k]};
      end
    end

    for (i = 0; i < LAYER_COUNT / 2; i = i + 1) begin
      power_high = POWER_FLOOR;
      power_low  = POWER_CEIL;
      if (2 * i < layers) begin
        power_high = power[(2*i)*POWER_WIDTH+:POWER_WIDTH];
        power_low  = power[(2*i)*POWER_WIDTH+:POWER_WIDTH];
      end
      if (2 * i + 1 < layers) begin
        power_high = larger(power_high, power[(2*i+1)*POWER_WIDTH+:POWER_WIDTH]);
        power_low  = smaller(power_low, power[(2*i+1)*POWER_WIDTH+:POWER_WIDTH]);
      end
      max1[i*POWER_WIDTH+:POWER_WIDTH] = power_high;
      min1[i*POWER_WIDTH+:POWER_WIDTH] = power_low;
    end

    // Stage 2 to 5 logic
    antenna_count = {COUNT_WIDTH{1'b0}};
    for (i = 0; i < 4; i = i + 1) begin
      antenna_count = antenna_count +
          {{(COUNT_WIDTH - CHUNK_WIDTH) {1'b0}}, chunk_count_reg[i*CHUNK_WIDTH+:CHUNK_WIDTH]};
    end

    for (i = 0; i < 4; i = i + 1) begin
      max2[i*POWER_WIDTH+:POWER_WIDTH] = larger(max1_reg[(2*i)*POWER_WIDTH+:POWER_WIDTH],
                                                max1_reg[(2*i+1)*POWER_WIDTH+:POWER_WIDTH]);
      min2[i*POWER_WIDTH+:POWER_WIDTH] = smaller(min1_reg[(2*i)*POWER_WIDTH+:POWER_WIDTH],
                                                 min1_reg[(2*i+1)*POWER_WIDTH+:POWER_WIDTH]);
    end

    for (i = 0; i < 2; i = i + 1) begin
      max3[i*POWER_WIDTH+:POWER_WIDTH] = larger(max2_reg[(2*i)*POWER_WIDTH+:POWER_WIDTH],
                                                max2_reg[(2*i+1)*POWER_WIDTH+:POWER_WIDTH]);
      min3[i*POWER_WIDTH+:POWER_WIDTH] = smaller(min2_reg[(2*i)*POWER_WIDTH+:POWER_WIDTH],
                                                 min2_reg[(2*i+1)*POWER_WIDTH+:POWER_WIDTH]);
    end

    max4   = larger(max3_reg[0+:POWER_WIDTH], max3_reg[POWER_WIDTH+:POWER_WIDTH]);
    min4   = smaller(min3_reg[0+:POWER_WIDTH], min3_reg[POWER_WIDTH+:POWER_WIDTH]);

    // 251 = 256 - 4 - 1
    limit5 = {min4_reg, 8'd0} - {6'd0, min4_reg, 2'd0} - {8'd0, min4_reg};
  end

  // Stage 6 logic
  // The codes are numbered in priority order, so the first flag found wins.
  always @(*) begin
    reason_next = `HMD_RSN_NONE;
    if (early5_reg[0]) begin
      reason_next = `HMD_RSN_RANGE;
    end else if (early5_reg[1]) begin
      reason_next = `HMD_RSN_DL_JACOBI;
    end else if (early5_reg[2]) begin
      reason_next = `HMD_RSN_NOT_BUILT;
    end else if (early5_reg[3]) begin
      reason_next = `HMD_RSN_FEW_ANT;
    end else if (early5_reg[4]) begin
      reason_next = `HMD_RSN_LAYERS;
    end else if (downlink5_reg && ({{(PRODUCT_WIDTH - POWER_WIDTH) {1'b0}}, max5_reg} > limit5_reg)) begin
      reason_next = `HMD_RSN_POWER;
    end
  end

  // The K-best reasons rank below the tag checks of hmd_regs, so they leave
  // on an output of their own.
  always @(*) begin
    late_reason_next = `HMD_RSN_NONE;
    if (kbest5_reg[0]) begin
      late_reason_next = `HMD_RSN_KB_DL;
    end else if (kbest5_reg[1]) begin
      late_reason_next = `HMD_RSN_KB_LAYERS;
    end else if (kbest5_reg[2]) begin
      late_reason_next = `HMD_RSN_KB_OUTSEL;
    end
  end

  // Stage valid bits
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= {STAGES{1'b0}};
    end else begin
      stage_reg <= {stage_reg[STAGES-2:0], start};
    end
  end

  // Pipeline data
  always @(posedge clk) begin
    range_reg <= range_flag;
    dl_jacobi_reg <= downlink && jacobi;
    not_built_reg <= (!downlink && jacobi && (JACOBI_BUILT == 0)) || (kbest && (KBEST_BUILT == 0));
    downlink_reg <= downlink;
    layers_reg <= layers;
    chunk_count_reg <= chunk_count;
    max1_reg <= max1;
    min1_reg <= min1;
    kbest_reg <= {kbest && outsel, kbest && (layers > KBEST_LAYER_LIMIT), kbest && downlink};

    range2_reg <= range_reg;
    dl_jacobi2_reg <= dl_jacobi_reg;
    not_built2_reg <= not_built_reg;
    downlink2_reg <= downlink_reg;
    layers2_reg <= layers_reg;
    antenna_count_reg <= antenna_count;
    max2_reg <= max2;
    min2_reg <= min2;
    kbest2_reg <= kbest_reg;

    early3_reg <= {not_built2_reg, dl_jacobi2_reg, range2_reg};
    few_ant3_reg <= antenna_count_reg < MIN_ANTENNAS;
    layers3_reg <= {{(COUNT_WIDTH - `HMD_D_LAYERS_W) {1'b0}}, layers2_reg} > antenna_count_reg;
    downlink3_reg <= downlink2_reg;
    max3_reg <= max3;
    min3_reg <= min3;
    kbest3_reg <= kbest2_reg;

    early4_reg <= {layers3_reg, few_ant3_reg, early3_reg};
    downlink4_reg <= downlink3_reg;
    max4_reg <= max4;
    min4_reg <= min4;
    kbest4_reg <= kbest3_reg;

    early5_reg <= early4_reg;
    downlink5_reg <= downlink4_reg;
    max5_reg <= max4_reg;
    limit5_reg <= limit5;
    kbest5_reg <= kbest4_reg;

    reason_reg <= reason_next;
    late_reason_reg <= late_reason_next;
  end

  assign done = stage_reg[STAGES-1];
  assign unused_fields = ^{
    desc[`HMD_D_TAG_LSB+:`HMD_D_TAG_W],
    desc[`HMD_D_ITER_LSB+:`HMD_D_ITER_W],
    desc[`HMD_D_MOD_LSB+:`HMD_D_MOD_W],
    desc[`HMD_D_REG_LSB+:`HMD_D_REG_W]
  };
  assign reason = reason_reg;
  assign late_reason = late_reason_reg;

endmodule
