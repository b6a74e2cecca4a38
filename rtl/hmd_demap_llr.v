// Demapper lane of one layer

`include "hmd_defs.vh"

module hmd_demap_llr #(
    // Derived, leave at default
    parameter CONFIG_WIDTH = `HMD_PRM_W + 4
) (
    input  wire                    clk,
    input  wire [   `HMD_IQ_W-1:0] xa_re,
    input  wire [   `HMD_IQ_W-1:0] xa_im,
    input  wire [CONFIG_WIDTH-1:0] config_word,
    output wire [`HMD_LAYER_LLR_W-1:0] bytes,
    output wire [`HMD_LANE_SAT_W-1:0] sat_count
);

  // Split the config word {active, outsel, mod, parameters}
  localparam CFG_ACTIVE_BIT = `HMD_PRM_W + 3;
  localparam CFG_OUTSEL_BIT = `HMD_PRM_W + 2;
  localparam CFG_MOD_LSB = `HMD_PRM_W;

  localparam IQ_W = `HMD_IQ_W;
  localparam DIMS = 2;
  localparam MOD_W = 2;
  localparam MODS = 4;
  localparam INDEX_W = 4;
  localparam SHIFT_W = 7;
  localparam BYTES_W = `HMD_LAYER_LLR_W;
  localparam SAT_COUNT_W = `HMD_LANE_SAT_W;
  localparam INTEGER_W = 32;
  localparam signed [SHIFT_W-1:0] GAIN_SHIFT_BIAS = 2;
  localparam [SAT_COUNT_W-1:0] LLRS_QPSK = 2;
  localparam MG_W = 24;
  localparam KG_W = 5;
  localparam CM_W = 16;
  localparam CS_W = 6;
  localparam LEVEL_W = `HMD_LEVEL_W;
  localparam GAIN_W = IQ_W + MG_W + 1;
  localparam SCALE_W = 28;
  localparam SCALE_PRODUCT_W = LEVEL_W + CM_W + 2;
  localparam THRESHOLD_W = IQ_W + 1;
  localparam CENTRE_W = 15;
  localparam DISTANCE_W = IQ_W + 2;
  localparam MULTIPLE_W = DISTANCE_W + 3;
  localparam LLR_PRODUCT_W = MULTIPLE_W + SCALE_W + 1;
  localparam LLR_W = 8;
  localparam SLOTS = 8;
  localparam LEVELS = 16;
  localparam ENTRY_W = 1 + INDEX_W + CENTRE_W;

  // Stages, numbered by the register that closes each one
  localparam STAGE_Z = 3;
  localparam STAGE_INDEX = 5;
  localparam STAGE_MULTIPLE = 7;
  localparam STAGE_PRODUCT = 10;
  localparam STAGE_OUT = 11;
  localparam SIDE_W = 1 + 1 + MOD_W + CS_W + KG_W;

  // Register the inputs
  // The demapper's pass select drives the lane's inputs, and the gain and
  // scale multipliers take them straight into their partial products, which
  // take most of a cycle. The lane registers them itself, so that a layout of
  // the lane on its own starts every path at one of its own registers.
  reg [        IQ_W-1:0] xa_re_reg;
  reg [        IQ_W-1:0] xa_im_reg;
  reg [CONFIG_WIDTH-1:0] config_reg;

  always @(posedge clk) begin
    xa_re_reg  <= xa_re;
    xa_im_reg  <= xa_im;
    config_reg <= config_word;
  end

  genvar dim;
  genvar slot;
  genvar mod;
  genvar level;

  // Level spacing dK of a modulation
  function automatic integer spacing;
    input integer mod_code;
    begin
      case (mod_code)
        0:       spacing = {{(INTEGER_W - LEVEL_W) {1'b0}}, `HMD_LEVEL_QPSK};
        1:       spacing = {{(INTEGER_W - LEVEL_W) {1'b0}}, `HMD_LEVEL_QAM16};
        2:       spacing = {{(INTEGER_W - LEVEL_W) {1'b0}}, `HMD_LEVEL_QAM64};
        default: spacing = {{(INTEGER_W - LEVEL_W) {1'b0}}, `HMD_LEVEL_QAM256};
      endcase
    end
  endfunction

  // Hard-decision threshold between sorted levels j - 1 and j, where the
  // levels of m bits per dimension are n = 2j - 2^m + 1 times dK
  function automatic integer threshold;
    input integer mod_code;
    input integer j;
    begin
      threshold = (2 * j - (2 << mod_code)) * spacing(mod_code);
    end
  endfunction

  // Label bit k of sorted level j, in the reflected Gray code of the
  // specification's labeling
  function automatic integer label_bit;
    input integer mod_code;
    input integer k;
    input integer j;
    integer gray;
    begin
      gray = j ^ (j >> 1);
      label_bit = ((gray >> (mod_code - k)) & 1) ^ 1;
    end
  endfunction

  // Nearest sorted level to a hard decision h whose bit k differs from
  // that of h. Its two candidates sit on either side of the run of h, and
  // the midpoint between them is itself a hard-decision threshold, so h
  // alone decides between them.
  function automatic integer other_level;
    input integer mod_code;
    input integer k;
    input integer h;
    integer count;
    integer hard_bit;
    integer j;
    integer low;
    integer high;
    begin
      count = 2 << mod_code;
      hard_bit = label_bit(mod_code, k, h);
      low = -1;
      high = count;
      for (j = 0; j < count; j = j + 1) begin
        if (label_bit(mod_code, k, j) != hard_bit) begin
          if (j < h) begin
            low = j;
          end else if (j > h && high == count) begin
            high = j;
          end
        end
      end
      if (low < 0) begin
        other_level = high;
      end else if (high == count) begin
        other_level = low;
      end else if (2 * h >= low + high + 1) begin
        other_level = high;
      end else begin
        other_level = low;
      end
    end
  endfunction

  // Carry the config along
  reg  [STAGE_OUT*SIDE_W-1:0] side_pipe_reg;
  wire [          SIDE_W-1:0] side_in;
  wire [          SIDE_W-1:0] side_z;
  wire [          SIDE_W-1:0] side_index;
  wire [          SIDE_W-1:0] side_product;
  wire [          SIDE_W-1:0] side_out;

  assign side_in = {
    config_reg[CFG_ACTIVE_BIT],
    config_reg[CFG_OUTSEL_BIT],
    config_reg[CFG_MOD_LSB+:2],
    config_reg[`HMD_P_CS_LSB+:CS_W],
    config_reg[`HMD_P_KG_LSB+:KG_W]
  };

  always @(posedge clk) begin
    side_pipe_reg <= {side_pipe_reg[(STAGE_OUT-1)*SIDE_W-1:0], side_in};
  end

  assign side_z       = side_pipe_reg[(STAGE_Z-1)*SIDE_W+:SIDE_W];
  assign side_index   = side_pipe_reg[(STAGE_INDEX-1)*SIDE_W+:SIDE_W];
  assign side_product = side_pipe_reg[(STAGE_PRODUCT-1)*SIDE_W+:SIDE_W];
  assign side_out     = side_pipe_reg[(STAGE_OUT-1)*SIDE_W+:SIDE_W];

  // Remove the bias: z = sat16(rnd(xa * mg, 2kg - 2))
  wire        [2*GAIN_W-1:0] gain_products;
  wire        [  2*IQ_W-1:0] z_values;
  wire        [    DIMS-1:0] z_saturated;
  wire        [    KG_W-1:0] kg_round;
  wire signed [ SHIFT_W-1:0] gain_shift;

  assign kg_round   = side_pipe_reg[SIDE_W+:KG_W];
  assign gain_shift = $signed({1'b0, kg_round, 1'b0}) - GAIN_SHIFT_BIAS;

  generate
    for (dim = 0; dim < DIMS; dim = dim + 1) begin : g_gain
      hmd_demap_mul #(
          .A_WIDTH(IQ_W),
          .B_WIDTH(MG_W + 1),
          .CHUNKS (2)
      ) u_mul (
          .clk(clk),
          .a  (dim == 0 ? xa_re_reg : xa_im_reg),
          .b  ({1'b0, config_reg[`HMD_P_MG_LSB+:MG_W]}),
          .p  (gain_products[dim*GAIN_W+:GAIN_W])
      );

      hmd_round_sat #(
          .IN_WIDTH   (GAIN_W),
          .SHIFT_WIDTH(7),
          .MAX_LEFT   (2),
          .OUT_WIDTH  (IQ_W),
          .OUT_SIGNED (1),
          .SYMMETRIC  (0)
      ) u_round (
          .clk      (clk),
          .value    (gain_products[dim*GAIN_W+:GAIN_W]),
          .shift    (gain_shift),
          .result   (z_values[dim*IQ_W+:IQ_W]),
          .saturated(z_saturated[dim])
      );
    end
  endgenerate

  // Scale the LLR multiplier by the level spacing: S = dK * cm
  reg  [         LEVEL_W-1:0] level_spacing;
  wire [SCALE_PRODUCT_W-1:0] scale_product;

  always @(*) begin
    case (config_reg[CFG_MOD_LSB+:2])
      `HMD_MOD_QPSK:  level_spacing = `HMD_LEVEL_QPSK;
      `HMD_MOD_QAM16: level_spacing = `HMD_LEVEL_QAM16;
      `HMD_MOD_QAM64: level_spacing = `HMD_LEVEL_QAM64;
      default:        level_spacing = `HMD_LEVEL_QAM256;
    endcase
  end

  hmd_demap_mul #(
      .A_WIDTH(LEVEL_W + 1),
      .B_WIDTH(CM_W + 1),
      .CHUNKS (2)
  ) u_scale (
      .clk(clk),
      .a  ({1'b0, level_spacing}),
      .b  ({1'b0, config_reg[`HMD_P_CM_LSB+:CM_W]}),
      .p  (scale_product)
  );

  localparam SCALE_DELAY = STAGE_MULTIPLE - 2;

  reg [SCALE_DELAY*SCALE_W-1:0] scale_pipe_reg;

  always @(posedge clk) begin
    scale_pipe_reg <= {scale_pipe_reg[(SCALE_DELAY-1)*SCALE_W-1:0], scale_product[SCALE_W-1:0]};
  end

  // Slice z on the hard-decision thresholds of its modulation
  wire [MOD_W-1:0] mod_z;
  reg  [2*LEVELS-1:0] above_reg;
  reg  [     2*IQ_W-1:0] z_slice_reg;

  assign mod_z = side_z[CS_W+KG_W+:MOD_W];

  generate
    for (level = 1; level < LEVELS; level = level + 1) begin : g_threshold
      localparam integer BOUND_QPSK = threshold(0, level);
      localparam integer BOUND_QAM16 = threshold(1, level);
      localparam integer BOUND_QAM64 = threshold(2, level);
      localparam integer BOUND_QAM256 = threshold(3, level);

      reg [THRESHOLD_W-1:0] bound;
      reg                   used;

      always @(*) begin
        case (mod_z)
          `HMD_MOD_QPSK: begin
            bound = BOUND_QPSK[THRESHOLD_W-1:0];
            used  = level < 2;
          end
          `HMD_MOD_QAM16: begin
            bound = BOUND_QAM16[THRESHOLD_W-1:0];
            used  = level < 4;
          end
          `HMD_MOD_QAM64: begin
            bound = BOUND_QAM64[THRESHOLD_W-1:0];
            used  = level < 8;
          end
          default: begin
            bound = BOUND_QAM256[THRESHOLD_W-1:0];
            used  = 1'b1;
          end
        endcase
      end

      for (dim = 0; dim < 2; dim = dim + 1) begin : g_dim
        always @(posedge clk) begin
          above_reg[dim*LEVELS+level] <= used
              && ($signed({z_values[(dim+1)*IQ_W-1], z_values[dim*IQ_W+:IQ_W]}) > $signed(bound));
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    above_reg[0]      <= 1'b0;
    above_reg[LEVELS] <= 1'b0;
    z_slice_reg       <= z_values;
  end

  // Convert the thermometer code to the hard decision
  reg [DIMS*INDEX_W-1:0] hard_reg;
  reg [2*IQ_W-1:0] z_index_reg;

  always @(posedge clk) begin : b_hard
    integer d;
    integer j;

    for (d = 0; d < DIMS; d = d + 1) begin
      hard_reg[d*INDEX_W+:INDEX_W] <= {INDEX_W{1'b0}};
      for (j = 1; j < LEVELS; j = j + 1) begin
        if (above_reg[d*LEVELS+j]) begin
          hard_reg[d*INDEX_W+:INDEX_W] <= j[INDEX_W-1:0];
        end
      end
    end
    z_index_reg <= z_slice_reg;
  end

  // Form 2G(2z - c) for every bit, with G a small integer
  wire [MOD_W-1:0] mod_index;
  wire [SLOTS*MULTIPLE_W-1:0] multiples;

  assign mod_index = side_index[CS_W+KG_W+:MOD_W];

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam D = slot % 2;
      localparam K = slot / 2;

      wire [MODS*LEVELS*ENTRY_W-1:0] table_entries;
      wire [         ENTRY_W-1:0] entry;
      wire                        negate;
      wire [INDEX_W-1:0] gain;
      wire signed [ CENTRE_W-1:0] centre;
      wire signed [DISTANCE_W-1:0] twice_z;
      wire signed [DISTANCE_W-1:0] centre_wide;
      reg signed  [DISTANCE_W-1:0] distance_reg;
      reg         [INDEX_W-1:0] gain_reg;
      reg signed  [MULTIPLE_W-1:0] multiple;
      reg signed  [MULTIPLE_W-1:0] multiple_reg;
      wire signed [MULTIPLE_W-1:0] distance_wide;

      for (mod = 0; mod < MODS; mod = mod + 1) begin : g_mod
        for (level = 0; level < LEVELS; level = level + 1) begin : g_level
          // D * cm = 2 * G * (2z - c) * dK * cm, with c = (n(h) + n(o)) * dK
          localparam VALID = (K <= mod) && (level < (2 << mod));
          localparam integer OTHER = VALID ? other_level(mod, K, level) : level;
          localparam integer GAIN = (label_bit(mod, K, level) == 1) ? OTHER - level : level - OTHER;
          localparam integer MAGNITUDE = (GAIN < 0) ? -GAIN : GAIN;
          localparam integer CENTRE = (2 * level + 2 * OTHER - (4 << mod) + 2) * spacing(mod);

          if (VALID) begin : g_used
            assign table_entries[(mod*LEVELS+level)*ENTRY_W+:ENTRY_W] = {
              GAIN < 0, MAGNITUDE[INDEX_W-1:0], CENTRE[CENTRE_W-1:0]
            };
          end else begin : g_unused
            assign table_entries[(mod*LEVELS+level)*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
          end
        end
      end

      assign entry = table_entries[{mod_index, hard_reg[D*INDEX_W+:INDEX_W]}*ENTRY_W+:ENTRY_W];
      assign {negate, gain, centre} = entry;
      assign twice_z = {z_index_reg[(D+1)*IQ_W-1], z_index_reg[D*IQ_W+:IQ_W], 1'b0};
      assign centre_wide = {{(DISTANCE_W - CENTRE_W) {centre[CENTRE_W-1]}}, centre};

      always @(posedge clk) begin
        distance_reg <= negate ? centre_wide - twice_z : twice_z - centre_wide;
        gain_reg     <= gain;
      end

      // Multiply by |G| with one adder
      assign distance_wide = {{(MULTIPLE_W - DISTANCE_W) {distance_reg[DISTANCE_W-1]}}, distance_reg};

      always @(*) begin
        case (gain_reg)
          4'd1:    multiple = distance_wide;
          4'd2:    multiple = distance_wide <<< 1;
          4'd3:    multiple = (distance_wide <<< 1) + distance_wide;
          4'd4:    multiple = distance_wide <<< 2;
          4'd5:    multiple = (distance_wide <<< 2) + distance_wide;
          4'd6:    multiple = (distance_wide <<< 2) + (distance_wide <<< 1);
          4'd7:    multiple = (distance_wide <<< 3) - distance_wide;
          4'd8:    multiple = distance_wide <<< 3;
          default: multiple = {MULTIPLE_W{1'b0}};
        endcase
      end

      always @(posedge clk) begin
        multiple_reg <= multiple;
      end

      assign multiples[slot*MULTIPLE_W+:MULTIPLE_W] = multiple_reg;
    end
  endgenerate

  // Scale and round every LLR: LLR = sat8s(rnd(2 * multiple * S, cs))
  wire [          CS_W-1:0] cs_llr;
  wire [       SCALE_W-1:0] scale;
  wire [   SLOTS*LLR_W-1:0] llr_values;
  wire [         SLOTS-1:0] llr_saturated;

  assign cs_llr = side_product[KG_W+:CS_W];
  assign scale  = scale_pipe_reg[(SCALE_DELAY-1)*SCALE_W+:SCALE_W];

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_scale
      wire [LLR_PRODUCT_W-1:0] product;

      hmd_demap_mul #(
          .A_WIDTH(MULTIPLE_W),
          .B_WIDTH(SCALE_W + 1),
          .CHUNKS (4)
      ) u_llr (
          .clk(clk),
          .a  (multiples[slot*MULTIPLE_W+:MULTIPLE_W]),
          .b  ({1'b0, scale}),
          .p  (product)
      );

      hmd_round_sat #(
          .IN_WIDTH   (LLR_PRODUCT_W + 1),
          .SHIFT_WIDTH(CS_W + 1),
          .MAX_LEFT   (0),
          .OUT_WIDTH  (LLR_W),
          .OUT_SIGNED (1),
          .SYMMETRIC  (1)
      ) u_round (
          .clk      (clk),
          .value    ({product, 1'b0}),
          .shift    ({1'b0, cs_llr}),
          .result   (llr_values[slot*LLR_W+:LLR_W]),
          .saturated(llr_saturated[slot])
      );
    end
  endgenerate

  // Delay z to the LLR output
  localparam Z_ENTRY_W = 2 * IQ_W + 2;
  localparam Z_DELAY = STAGE_OUT - STAGE_Z;

  reg [Z_DELAY*Z_ENTRY_W-1:0] z_pipe_reg;

  always @(posedge clk) begin
    z_pipe_reg <= {z_pipe_reg[(Z_DELAY-1)*Z_ENTRY_W-1:0], z_saturated, z_values};
  end

  // Mask to the layer's bits, or output z
  wire                 active;
  wire                 outsel;
  wire [    MOD_W-1:0] mod_out;
  wire [SAT_COUNT_W-1:0] llr_count;
  wire [Z_ENTRY_W-1:0] z_out;
  reg  [BYTES_W-1:0] llr_bytes;
  reg  [SAT_COUNT_W-1:0] llr_saturations;

  assign active    = side_out[SIDE_W-1];
  assign outsel    = side_out[SIDE_W-2];
  assign mod_out   = side_out[CS_W+KG_W+:MOD_W];
  assign llr_count = {1'b0, mod_out, 1'b0} + LLRS_QPSK;
  assign z_out     = z_pipe_reg[(Z_DELAY-1)*Z_ENTRY_W+:Z_ENTRY_W];

  always @(*) begin : b_mask
    integer i;

    llr_bytes       = {BYTES_W{1'b0}};
    llr_saturations = {SAT_COUNT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (i < llr_count) begin
        llr_bytes[LLR_W*i+:LLR_W] = llr_values[i*LLR_W+:LLR_W];
        llr_saturations   = llr_saturations + {{(SAT_COUNT_W - 1) {1'b0}}, llr_saturated[i]};
      end
    end
  end

  assign bytes = !active ? {BYTES_W{1'b0}} : outsel ? {{(BYTES_W - DIMS * IQ_W) {1'b0}}, z_out[DIMS*IQ_W-1:0]} :
      llr_bytes;
  assign sat_count = !active ? {SAT_COUNT_W{1'b0}}
                   : outsel ? {{(SAT_COUNT_W - 1) {1'b0}}, z_out[DIMS*IQ_W+1]} +
                       {{(SAT_COUNT_W - 1) {1'b0}}, z_out[DIMS*IQ_W]}
                   : llr_saturations;

  wire unused_side;
  assign unused_side = ^{side_z, side_index, side_product, side_out, scale_product,
                         config_reg[`HMD_P_CS_LSB+:CS_W], config_reg[`HMD_P_KG_LSB+:KG_W]};

endmodule
