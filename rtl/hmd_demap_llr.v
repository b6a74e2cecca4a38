// Demapper slice of one layer

`include "hmd_defs.vh"

module hmd_demap_llr #(
    // Derived, leave at default
    parameter CONFIG_WIDTH = `HMD_PRM_W + 4
) (
    input  wire                    clk,
    input  wire                    entry,
    input  wire [   `HMD_IQ_W-1:0] xa_re,
    input  wire [   `HMD_IQ_W-1:0] xa_im,
    input  wire [CONFIG_WIDTH-1:0] config0,
    input  wire [CONFIG_WIDTH-1:0] config1,
    output wire [            63:0] bytes,
    output wire [             3:0] sat_count
);

  // Split the config word {active, outsel, mod, parameters}
  localparam CFG_ACTIVE_BIT = `HMD_PRM_W + 3;
  localparam CFG_OUTSEL_BIT = `HMD_PRM_W + 2;
  localparam CFG_MOD_LSB = `HMD_PRM_W;

  localparam IQ_W = `HMD_IQ_W;
  localparam MG_W = 24;
  localparam KG_W = 5;
  localparam CM_W = 16;
  localparam CS_W = 6;
  localparam PRODUCT_W = IQ_W + MG_W + 1;
  localparam LEVEL_W = 14;
  localparam THRESHOLD_W = IQ_W + 1;
  localparam DELTA_W = 15;
  localparam DIFF_W = 18;
  localparam SCALED_W = DELTA_W + CM_W + 1;
  localparam LLR_PRODUCT_W = SCALED_W + DIFF_W;
  localparam LLR_W = 8;
  localparam SLOTS = 8;
  localparam LEVELS = 16;
  localparam RUNS = 8;
  localparam Z_DELAY = 7;

  genvar dim;
  genvar slot;

  // P(n) = round(n * 4096 / sqrt(K)) at F=12, for the sorted levels of each
  // modulation (index 0 is the most negative level)
  function automatic signed [LEVEL_W-1:0] level_position;
    input [1:0] mod;
    input [3:0] index;
    begin
      case ({
        mod, index
      })
        {2'd0, 4'd0} :  level_position = -14'sd2896;
        {2'd0, 4'd1} :  level_position = 14'sd2896;
        {2'd1, 4'd0} :  level_position = -14'sd3886;
        {2'd1, 4'd1} :  level_position = -14'sd1295;
        {2'd1, 4'd2} :  level_position = 14'sd1295;
        {2'd1, 4'd3} :  level_position = 14'sd3886;
        {2'd2, 4'd0} :  level_position = -14'sd4424;
        {2'd2, 4'd1} :  level_position = -14'sd3160;
        {2'd2, 4'd2} :  level_position = -14'sd1896;
        {2'd2, 4'd3} :  level_position = -14'sd632;
        {2'd2, 4'd4} :  level_position = 14'sd632;
        {2'd2, 4'd5} :  level_position = 14'sd1896;
        {2'd2, 4'd6} :  level_position = 14'sd3160;
        {2'd2, 4'd7} :  level_position = 14'sd4424;
        {2'd3, 4'd0} :  level_position = -14'sd4712;
        {2'd3, 4'd1} :  level_position = -14'sd4084;
        {2'd3, 4'd2} :  level_position = -14'sd3456;
        {2'd3, 4'd3} :  level_position = -14'sd2827;
        {2'd3, 4'd4} :  level_position = -14'sd2199;
        {2'd3, 4'd5} :  level_position = -14'sd1571;
        {2'd3, 4'd6} :  level_position = -14'sd942;
        {2'd3, 4'd7} :  level_position = -14'sd314;
        {2'd3, 4'd8} :  level_position = 14'sd314;
        {2'd3, 4'd9} :  level_position = 14'sd942;
        {2'd3, 4'd10} : level_position = 14'sd1571;
        {2'd3, 4'd11} : level_position = 14'sd2199;
        {2'd3, 4'd12} : level_position = 14'sd2827;
        {2'd3, 4'd13} : level_position = 14'sd3456;
        {2'd3, 4'd14} : level_position = 14'sd4084;
        {2'd3, 4'd15} : level_position = 14'sd4712;
        default:        level_position = 14'sd0;
      endcase
    end
  endfunction

  // Hard-decision threshold between levels j - 1 and j, in units of 2z
  function automatic signed [THRESHOLD_W-1:0] hard_threshold;
    input [1:0] mod;
    input [3:0] upper_index;
    reg signed [LEVEL_W-1:0] upper;
    reg signed [LEVEL_W-1:0] lower;
    begin
      upper = level_position(mod, upper_index);
      lower = level_position(mod, upper_index - 4'd1);
      hard_threshold = {{(THRESHOLD_W - LEVEL_W) {upper[LEVEL_W-1]}}, upper}
                     + {{(THRESHOLD_W - LEVEL_W) {lower[LEVEL_W-1]}}, lower};
    end
  endfunction

  // Bits per dimension m of a modulation code
  function automatic [2:0] dimension_bits;
    input [1:0] mod;
    begin
      dimension_bits = {1'b0, mod} + 3'd1;
    end
  endfunction

  // Bit k changes value at the levels j = 2^(p-1) + r * 2^p, p = m - k. For a
  // hard decision inside run r, the nearest level with the other value of
  // bit k is the last level of run r - 1 or the first of run r + 1. Their
  // midpoint, in units of 2z, decides between the two.
  function automatic signed [THRESHOLD_W-1:0] side_threshold;
    input [1:0] mod;
    input [1:0] bit_k;
    input [2:0] run;
    reg        [        2:0] p;
    reg        [        3:0] half;
    reg        [        3:0] base;
    reg signed [LEVEL_W-1:0] left;
    reg signed [LEVEL_W-1:0] right;
    begin
      p = dimension_bits(mod) - {1'b0, bit_k};
      half = 4'd1 << (p - 3'd1);
      base = {1'b0, run} << p;
      left = level_position(mod, base - half - 4'd1);
      right = level_position(mod, base + half);
      side_threshold = {{(THRESHOLD_W - LEVEL_W) {left[LEVEL_W-1]}}, left}
                     + {{(THRESHOLD_W - LEVEL_W) {right[LEVEL_W-1]}}, right};
    end
  endfunction

  // Returns {bit k of level h, index of the nearest level with the other bit}
  function automatic [4:0] candidate;
    input [1:0] mod;
    input [1:0] bit_k;
    input [3:0] h;
    input [RUNS-1:0] side;
    reg [2:0] bits;
    reg [2:0] p;
    reg [4:0] half;
    reg [4:0] run;
    reg [3:0] base;
    reg [3:0] nearest;
    reg [3:0] gray;
    reg [1:0] gray_index;
    begin
      bits = dimension_bits(mod);
      p    = bits - {1'b0, bit_k};
      half = 5'd1 << (p - 3'd1);
      run  = ({1'b0, h} + half) >> p;
      base = run[3:0] << p;
      // Indices are taken modulo 16, which also covers the last run of
      // 256-QAM, whose base is 16.
      if (run == 5'd0) begin
        nearest = base + half[3:0];
      end else if (run == (5'd1 << bit_k)) begin
        nearest = base - half[3:0] - 4'd1;
      end else if (side[run[2:0]]) begin
        nearest = base + half[3:0];
      end else begin
        nearest = base - half[3:0] - 4'd1;
      end
      gray       = h ^ (h >> 1);
      gray_index = bits[1:0] - 2'd1 - bit_k;
      candidate  = {!gray[gray_index], nearest};
    end
  endfunction

  // Select the config of each stage's element
  reg  [             9:0] entry_pipe_reg;
  wire [CONFIG_WIDTH-1:0] config_mul;
  wire [CONFIG_WIDTH-1:0] config_round;
  wire [CONFIG_WIDTH-1:0] config_compare;
  wire [CONFIG_WIDTH-1:0] config_scale;
  wire [CONFIG_WIDTH-1:0] config_llr;
  wire [CONFIG_WIDTH-1:0] config_out;

  always @(posedge clk) begin
    entry_pipe_reg <= {entry_pipe_reg[8:0], entry};
  end

  assign config_mul     = entry ? config1 : config0;
  assign config_round   = entry_pipe_reg[1] ? config1 : config0;
  assign config_compare = entry_pipe_reg[2] ? config1 : config0;
  assign config_scale   = entry_pipe_reg[4] ? config1 : config0;
  assign config_llr     = entry_pipe_reg[8] ? config1 : config0;
  assign config_out     = entry_pipe_reg[9] ? config1 : config0;

  // Remove the bias: z = sat16(rnd(xa * mg, 2kg - 2))
  wire        [2*PRODUCT_W-1:0] gain_products;
  wire        [     2*IQ_W-1:0] z_values;
  wire        [            1:0] z_saturated;
  wire        [       KG_W-1:0] kg_round;
  wire signed [            6:0] gain_shift;

  assign kg_round   = config_round[`HMD_P_KG_LSB+:KG_W];
  assign gain_shift = $signed({1'b0, kg_round, 1'b0}) - 7'sd2;

  generate
    for (dim = 0; dim < 2; dim = dim + 1) begin : g_gain
      hmd_demap_mul #(
          .A_WIDTH(IQ_W),
          .B_WIDTH(MG_W + 1),
          .CHUNKS (2)
      ) u_mul (
          .clk(clk),
          .a  (dim == 0 ? xa_re : xa_im),
          .b  ({1'b0, config_mul[`HMD_P_MG_LSB+:MG_W]}),
          .p  (gain_products[dim*PRODUCT_W+:PRODUCT_W])
      );

      hmd_round_sat #(
          .IN_WIDTH   (PRODUCT_W),
          .SHIFT_WIDTH(7),
          .MAX_LEFT   (2),
          .OUT_WIDTH  (IQ_W),
          .OUT_SIGNED (1),
          .SYMMETRIC  (0)
      ) u_round (
          .clk      (clk),
          .value    (gain_products[dim*PRODUCT_W+:PRODUCT_W]),
          .shift    (gain_shift),
          .result   (z_values[dim*IQ_W+:IQ_W]),
          .saturated(z_saturated[dim])
      );
    end
  endgenerate

  // Select the thresholds of the modulation
  // Every threshold is a constant per modulation, so each one reduces to a
  // four-way choice of constants.
  wire [                   1:0] mod_compare;
  reg  [LEVELS*THRESHOLD_W-1:0] hard_thresholds;
  reg  [            LEVELS-1:0] hard_used;
  reg  [4*RUNS*THRESHOLD_W-1:0] side_thresholds;

  assign mod_compare = config_compare[CFG_MOD_LSB+:2];

  always @(*) begin : b_hard_thresholds
    integer j;

    hard_thresholds = {(LEVELS * THRESHOLD_W) {1'b0}};
    hard_used       = {LEVELS{1'b0}};
    for (j = 1; j < LEVELS; j = j + 1) begin
      hard_used[j] = j < (2 << mod_compare);
      case (mod_compare)
        2'd0:    hard_thresholds[j*THRESHOLD_W+:THRESHOLD_W] = hard_threshold(2'd0, j[3:0]);
        2'd1:    hard_thresholds[j*THRESHOLD_W+:THRESHOLD_W] = hard_threshold(2'd1, j[3:0]);
        2'd2:    hard_thresholds[j*THRESHOLD_W+:THRESHOLD_W] = hard_threshold(2'd2, j[3:0]);
        default: hard_thresholds[j*THRESHOLD_W+:THRESHOLD_W] = hard_threshold(2'd3, j[3:0]);
      endcase
    end
  end

  // Select the side thresholds
  // Runs that do not exist for a modulation are never selected.
  always @(*) begin : b_side_thresholds
    integer k;
    integer r;

    side_thresholds = {(4 * RUNS * THRESHOLD_W) {1'b0}};
    for (k = 1; k < 4; k = k + 1) begin
      for (r = 1; r < (1 << k); r = r + 1) begin
        case (mod_compare)
          2'd1: begin
            if (k < 2) begin
              side_thresholds[(k*RUNS+r)*THRESHOLD_W+:THRESHOLD_W] =
                  side_threshold(2'd1, k[1:0], r[2:0]);
            end
          end
          2'd2: begin
            if (k < 3) begin
              side_thresholds[(k*RUNS+r)*THRESHOLD_W+:THRESHOLD_W] =
                  side_threshold(2'd2, k[1:0], r[2:0]);
            end
          end
          2'd3: begin
            side_thresholds[(k*RUNS+r)*THRESHOLD_W+:THRESHOLD_W] =
                side_threshold(2'd3, k[1:0], r[2:0]);
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Compare 2z with every threshold
  reg [2*LEVELS-1:0] above_hard_reg;
  reg [2*4*RUNS-1:0] above_side_reg;
  reg [  2*IQ_W-1:0] z_select_reg;
  reg [         1:0] mod_select_reg;

  always @(posedge clk) begin : b_compare
    integer d;
    integer j;

    for (d = 0; d < 2; d = d + 1) begin
      for (j = 0; j < LEVELS; j = j + 1) begin
        above_hard_reg[d*LEVELS+j] <= hard_used[j] &&
            ($signed({z_values[d*IQ_W+:IQ_W], 1'b0}) >
             $signed(hard_thresholds[j*THRESHOLD_W+:THRESHOLD_W]));
      end
      for (j = 0; j < 4 * RUNS; j = j + 1) begin
        above_side_reg[d*4*RUNS+j] <= $signed({z_values[d*IQ_W+:IQ_W], 1'b0}) >
            $signed(side_thresholds[j*THRESHOLD_W+:THRESHOLD_W]);
      end
    end
    z_select_reg   <= z_values;
    mod_select_reg <= mod_compare;
  end

  // Pick the two levels of every bit
  // D = (P(n0) - P(n1)) * (2z - P(n0) - P(n1)), with n0 and n1 the nearest
  // levels whose bit is 0 and whose bit is 1. One of them is the hard
  // decision.
  reg        [              3:0] hard;
  reg        [              4:0] pick;
  reg signed [      LEVEL_W-1:0] hard_level;
  reg signed [      LEVEL_W-1:0] other_level;
  reg        [SLOTS*DELTA_W-1:0] delta_next;
  reg        [SLOTS*DELTA_W-1:0] sum_next;
  reg        [SLOTS*DELTA_W-1:0] delta_reg;
  reg        [SLOTS*DELTA_W-1:0] sum_reg;
  reg        [       2*IQ_W-1:0] z_scale_reg;

  always @(*) begin : b_pick
    integer d;
    integer j;
    integer k;

    delta_next  = {(SLOTS * DELTA_W) {1'b0}};
    sum_next    = {(SLOTS * DELTA_W) {1'b0}};
    hard        = 4'd0;
    pick        = 5'd0;
    hard_level  = {LEVEL_W{1'b0}};
    other_level = {LEVEL_W{1'b0}};
    for (d = 0; d < 2; d = d + 1) begin
      // Convert the thermometer code
      hard = 4'd0;
      for (j = 1; j < LEVELS; j = j + 1) begin
        if (above_hard_reg[d*LEVELS+j]) begin
          hard = j[3:0];
        end
      end
      hard_level = level_position(mod_select_reg, hard);

      for (k = 0; k < 4; k = k + 1) begin
        case (mod_select_reg)
          2'd0:
          pick = (k < 1) ? candidate(2'd0, k[1:0], hard, above_side_reg[(d*4+k)*RUNS+:RUNS]) : 5'd0;
          2'd1:
          pick = (k < 2) ? candidate(2'd1, k[1:0], hard, above_side_reg[(d*4+k)*RUNS+:RUNS]) : 5'd0;
          2'd2:
          pick = (k < 3) ? candidate(2'd2, k[1:0], hard, above_side_reg[(d*4+k)*RUNS+:RUNS]) : 5'd0;
          default: pick = candidate(2'd3, k[1:0], hard, above_side_reg[(d*4+k)*RUNS+:RUNS]);
        endcase
        other_level = level_position(mod_select_reg, pick[3:0]);
        if (pick[4]) begin
          delta_next[(2*k+d)*DELTA_W+:DELTA_W] = other_level - hard_level;
        end else begin
          delta_next[(2*k+d)*DELTA_W+:DELTA_W] = hard_level - other_level;
        end
        sum_next[(2*k+d)*DELTA_W+:DELTA_W] = hard_level + other_level;
      end
    end
  end

  always @(posedge clk) begin
    delta_reg   <= delta_next;
    sum_reg     <= sum_next;
    z_scale_reg <= z_select_reg;
  end

  // Scale and round every LLR
  wire [       CM_W-1:0] cm_scale;
  wire [       CS_W-1:0] cs_llr;
  wire [SLOTS*LLR_W-1:0] llr_values;
  wire [      SLOTS-1:0] llr_saturated;

  assign cm_scale = config_scale[`HMD_P_CM_LSB+:CM_W];
  assign cs_llr   = config_llr[`HMD_P_CS_LSB+:CS_W];

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      reg signed  [       DIFF_W-1:0] diff_reg;
      reg signed  [       DIFF_W-1:0] diff_delay_reg;
      wire signed [     SCALED_W-1:0] scaled;
      wire signed [LLR_PRODUCT_W-1:0] product;

      always @(posedge clk) begin
        diff_reg <= $signed(
            {z_scale_reg[(slot%2+1)*IQ_W-1], z_scale_reg[(slot%2)*IQ_W+:IQ_W], 1'b0}
        ) - $signed(
            {{(DIFF_W - DELTA_W) {sum_reg[(slot+1)*DELTA_W-1]}}, sum_reg[slot*DELTA_W+:DELTA_W]}
        );
        diff_delay_reg <= diff_reg;
      end

      hmd_demap_mul #(
          .A_WIDTH(DELTA_W),
          .B_WIDTH(CM_W + 1),
          .CHUNKS (2)
      ) u_scale (
          .clk(clk),
          .a  (delta_reg[slot*DELTA_W+:DELTA_W]),
          .b  ({1'b0, cm_scale}),
          .p  (scaled)
      );

      hmd_demap_mul #(
          .A_WIDTH(SCALED_W),
          .B_WIDTH(DIFF_W),
          .CHUNKS (2)
      ) u_distance (
          .clk(clk),
          .a  (scaled),
          .b  (diff_delay_reg),
          .p  (product)
      );

      hmd_round_sat #(
          .IN_WIDTH   (LLR_PRODUCT_W),
          .SHIFT_WIDTH(CS_W + 1),
          .MAX_LEFT   (0),
          .OUT_WIDTH  (LLR_W),
          .OUT_SIGNED (1),
          .SYMMETRIC  (1)
      ) u_round (
          .clk      (clk),
          .value    (product),
          .shift    ({1'b0, cs_llr}),
          .result   (llr_values[slot*LLR_W+:LLR_W]),
          .saturated(llr_saturated[slot])
      );
    end
  endgenerate

  // Delay z to the LLR output
  localparam Z_ENTRY_W = 2 * IQ_W + 2;

  reg [Z_DELAY*Z_ENTRY_W-1:0] z_pipe_reg;

  always @(posedge clk) begin
    z_pipe_reg <= {z_pipe_reg[(Z_DELAY-1)*Z_ENTRY_W-1:0], z_saturated, z_values};
  end

  // Mask to the layer's bits, or output z
  wire                 active;
  wire                 outsel;
  wire [          1:0] mod_out;
  wire [          3:0] llr_count;
  wire [Z_ENTRY_W-1:0] z_out;
  reg  [         63:0] llr_bytes;
  reg  [          3:0] llr_saturations;

  assign active    = config_out[CFG_ACTIVE_BIT];
  assign outsel    = config_out[CFG_OUTSEL_BIT];
  assign mod_out   = config_out[CFG_MOD_LSB+:2];
  assign llr_count = {1'b0, mod_out, 1'b0} + 4'd2;
  assign z_out     = z_pipe_reg[(Z_DELAY-1)*Z_ENTRY_W+:Z_ENTRY_W];

  always @(*) begin : b_mask
    integer i;

    llr_bytes       = 64'd0;
    llr_saturations = 4'd0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (i < llr_count) begin
        llr_bytes[8*i+:8] = llr_values[i*LLR_W+:LLR_W];
        llr_saturations   = llr_saturations + {3'd0, llr_saturated[i]};
      end
    end
  end

  assign bytes = !active ? 64'd0 : outsel ? {32'd0, z_out[2*IQ_W-1:0]} : llr_bytes;
  assign sat_count = !active ? 4'd0
                   : outsel ? {3'd0, z_out[2*IQ_W+1]} + {3'd0, z_out[2*IQ_W]}
                   : llr_saturations;

  wire unused_config;
  assign unused_config = ^{config_mul, config_round, config_compare, config_scale, config_llr,
                           config_out, entry_pipe_reg[3], entry_pipe_reg[7:5]};

endmodule
