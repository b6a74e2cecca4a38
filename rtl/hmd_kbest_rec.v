// K-best record loader and search entries

`include "hmd_defs.vh"

module hmd_kbest_rec #(
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter KB_ROWS = (NUM_LAYERS < `HMD_KB_MAX_LAYERS) ? NUM_LAYERS : `HMD_KB_MAX_LAYERS,
    parameter LEVELS = `HMD_KB_MAX_LAYERS,
    parameter OFFSET_W = 6,
    parameter BYTES_W = 7
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             rec_offer_valid,
    input  wire                             rec_offer_slot,
    input  wire [           `HMD_REC_W-1:0] rec_offer_rec,
    input  wire [KB_ROWS*`HMD_KB_ROW_W-1:0] rec_offer_rows,
    input  wire [                      1:0] entry_idle_next,
    input  wire                             commit,
    output wire                             load_ready,
    output wire                             load_slot,
    output wire [ 2*LEVELS*`HMD_KB_C_W-1:0] c_levels,
    output wire [        2*`HMD_KB_G_W-1:0] c_groups,
    output wire [    2*LEVELS*OFFSET_W-1:0] c_offsets,
    output wire [            2*BYTES_W-1:0] c_bytes
);

  localparam ROW_W = `HMD_KB_ROW_W;
  localparam C_W = `HMD_KB_C_W;
  localparam G_W = `HMD_KB_G_W;
  localparam ENTRY_L_W = `HMD_KB_L_W;
  localparam PART_W = ENTRY_L_W / 2;
  localparam RS_W = 2 * `HMD_KB_RS_W;
  localparam LAYER_W = `HMD_KB_ROW_PERM_W;
  localparam MOD_W = 2;
  localparam K_W = `HMD_KB_ROW_K_W;
  localparam LEVEL_INDEX_W = 3;
  localparam SPACING_W = `HMD_LEVEL_W;
  localparam SQUARE_W = 24;
  localparam OPERAND_A_W = 32;
  localparam OPERAND_B_W = 24;
  localparam PRODUCT_W = OPERAND_A_W + OPERAND_B_W;
  localparam BITLEN_W = 6;
  localparam MANT_W = `HMD_KB_M_W;
  localparam EXP_W = `HMD_KB_X_W;
  localparam GI_W = `HMD_KB_GI_W;
  localparam CS_W = `HMD_KB_CS_W;
  localparam ROUND_W = MANT_W + 1;
  localparam [EXP_W-1:0] GI_SHIFT = 24;
  localparam [CS_W-1:0] CS_BIAS = 22;
  localparam [BITLEN_W-1:0] MANT_BITS = MANT_W;
  localparam [BYTES_W-1:0] QPSK_BYTES = 2;

  // Rs of the levels above, stored as a triangle: level v holds v entries
  localparam RS_ENTRIES = LEVELS * (LEVELS - 1) / 2;
  localparam RS_ALL_W = RS_ENTRIES * RS_W;
  localparam TRI_W = 5;

  // First Rs entry of a level in the triangle
  function automatic [TRI_W-1:0] triangle;
    input [2:0] level_index;
    begin
      case (level_index)
        3'd2:    triangle = 5'd1;
        3'd3:    triangle = 5'd3;
        3'd4:    triangle = 5'd6;
        3'd5:    triangle = 5'd10;
        3'd6:    triangle = 5'd15;
        3'd7:    triangle = 5'd21;
        default: triangle = 5'd0;
      endcase
    end
  endfunction

  // Level fields after Rs, in the order of the level constants, then the
  // byte offset of the level's layer in the beat
  localparam TAIL_LSB = `HMD_KB_C_GI_LSB;
  localparam T_GI = `HMD_KB_C_GI_LSB - TAIL_LSB;
  localparam T_K = `HMD_KB_C_K_LSB - TAIL_LSB;
  localparam T_MD = `HMD_KB_C_MD_LSB - TAIL_LSB;
  localparam T_ED = `HMD_KB_C_ED_LSB - TAIL_LSB;
  localparam T_MV = `HMD_KB_C_MV_LSB - TAIL_LSB;
  localparam T_EV = `HMD_KB_C_EV_LSB - TAIL_LSB;
  localparam T_MOD = `HMD_KB_C_MOD_LSB - TAIL_LSB;
  localparam T_LAYER = `HMD_KB_C_LAYER_LSB - TAIL_LSB;
  localparam T_OFFSET = C_W - TAIL_LSB;
  localparam TAIL_W = T_OFFSET + OFFSET_W;

  // Steps: eight sub-steps per level, Rs entry u in sub-step u and the
  // scalar products of the level in sub-steps 0 to 3
  localparam STEPS = LEVELS * LEVELS;
  localparam STEP_W = 7;
  localparam SCALAR_TAP = 6;
  localparam [STEP_W-1:0] LAST_STEP = STEPS + SCALAR_TAP;
  localparam [2:0] SUB_MD = 3'd0;
  localparam [2:0] SUB_MV = 3'd1;
  localparam [2:0] SUB_GI = 3'd2;
  localparam [2:0] SUB_CM = 3'd3;

  // Level spacing and its square and reciprocal by modulation
  function automatic [SPACING_W-1:0] spacing;
    input [MOD_W-1:0] mod_code;
    begin
      case (mod_code)
        `HMD_MOD_QPSK:  spacing = `HMD_LEVEL_QPSK;
        `HMD_MOD_QAM16: spacing = `HMD_LEVEL_QAM16;
        `HMD_MOD_QAM64: spacing = `HMD_LEVEL_QAM64;
        default:        spacing = `HMD_LEVEL_QAM256;
      endcase
    end
  endfunction

  function automatic [SQUARE_W-1:0] spacing_square;
    input [MOD_W-1:0] mod_code;
    begin
      case (mod_code)
        `HMD_MOD_QPSK:  spacing_square = 24'd8386816;
        `HMD_MOD_QAM16: spacing_square = 24'd1677025;
        `HMD_MOD_QAM64: spacing_square = 24'd399424;
        default:        spacing_square = 24'd98596;
      endcase
    end
  endfunction

  function automatic [`HMD_IDK_W-1:0] spacing_inverse;
    input [MOD_W-1:0] mod_code;
    begin
      case (mod_code)
        `HMD_MOD_QPSK:  spacing_inverse = `HMD_IDK_QPSK;
        `HMD_MOD_QAM16: spacing_inverse = `HMD_IDK_QAM16;
        `HMD_MOD_QAM64: spacing_inverse = `HMD_IDK_QAM64;
        default:        spacing_inverse = `HMD_IDK_QAM256;
      endcase
    end
  endfunction

  // Track the offer
  // The loader works on the offered slot's rows in place. An offer that is
  // withdrawn or changes slot abandons the load, and the next one starts
  // again from the first step.
  reg               loading_reg;
  reg               loaded_reg;
  reg               ready_reg;
  reg               slot_reg;
  reg  [STEP_W-1:0] step_reg;
  reg  [       1:0] fresh_reg;
  wire              offer_kbest;
  wire              offer_held;
  wire              busy;
  wire              start;
  wire              issue;
  wire              loaded_next;

  assign offer_kbest = rec_offer_valid && rec_offer_rec[`HMD_R_KBEST_BIT];
  assign offer_held  = offer_kbest && (rec_offer_slot == slot_reg);
  assign busy        = loading_reg || loaded_reg;
  assign start       = offer_kbest && !(busy && offer_held) && !fresh_reg[rec_offer_slot];
  assign issue       = loading_reg && offer_held && (step_reg < STEPS);
  assign loaded_next = offer_held && !commit && (loaded_reg || (loading_reg && (step_reg == LAST_STEP)));

  // Register the ready of the loaded slot
  // The ready names the slot it answers, and the taker compares that slot
  // with its own registered copy of the offer, so that no offer input
  // reaches the take in the same cycle. It stands for the offer of the
  // cycle before, which the slot buffer holds until the take or the kill.
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= loaded_next && entry_idle_next[slot_reg];
    end
  end

  assign load_ready = ready_reg;
  assign load_slot  = slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      loading_reg <= 1'b0;
      loaded_reg  <= 1'b0;
      slot_reg    <= 1'b0;
      step_reg    <= {STEP_W{1'b0}};
    end else if (start) begin
      loading_reg <= 1'b1;
      loaded_reg  <= 1'b0;
      slot_reg    <= rec_offer_slot;
      step_reg    <= {STEP_W{1'b0}};
    end else if (!offer_held || commit) begin
      loading_reg <= 1'b0;
      loaded_reg  <= 1'b0;
    end else if (loading_reg) begin
      step_reg <= step_reg + 1'b1;
      if (step_reg == LAST_STEP) begin
        loading_reg <= 1'b0;
        loaded_reg  <= 1'b1;
      end
    end
  end

  // Mark an entry loaded from the slot still on offer
  always @(posedge clk) begin : b_fresh
    integer e;

    if (!rst_n) begin
      fresh_reg <= 2'b00;
    end else begin
      for (e = 0; e < 2; e = e + 1) begin
        if (commit && (slot_reg == e[0])) begin
          fresh_reg[e] <= 1'b1;
        end else if (!(offer_kbest && (rec_offer_slot == e[0]))) begin
          fresh_reg[e] <= 1'b0;
        end
      end
    end
  end

  // Pad the rows to eight
  localparam PAD_ROWS = LEVELS - KB_ROWS;

  wire [LEVELS*ROW_W-1:0] rows;

  generate
    if (PAD_ROWS > 0) begin : g_pad
      assign rows = {{(PAD_ROWS * ROW_W) {1'b0}}, rec_offer_rows};
    end else begin : g_full
      assign rows = rec_offer_rows;
    end
  endgenerate

  // Copy the layer count and the row orders at the start of a load
  // The offered record holds still while its load runs, so the copies serve
  // every step, and the offsets below start from registers instead of the
  // record port.
  reg [       LAYER_W-1:0] layers_reg;
  reg [LEVELS*LAYER_W-1:0] perms_reg;
  reg [  LEVELS*MOD_W-1:0] mods_reg;

  always @(posedge clk) begin : b_copy
    integer p;

    if (start) begin
      layers_reg <= rec_offer_rec[`HMD_R_LAYERS_LSB+:LAYER_W];
      for (p = 0; p < LEVELS; p = p + 1) begin
        perms_reg[p*LAYER_W+:LAYER_W] <= rows[p*ROW_W+`HMD_KB_ROW_PERM_LSB+:LAYER_W];
        mods_reg[p*MOD_W+:MOD_W]      <= rows[p*ROW_W+`HMD_KB_ROW_MOD_LSB+:MOD_W];
      end
    end
  end

  // Decode the step
  wire [LEVEL_INDEX_W-1:0] level;
  wire [LEVEL_INDEX_W-1:0] sub;
  wire [      LAYER_W-1:0] layers;
  wire                     level_used;
  wire [LEVEL_INDEX_W-1:0] position;
  wire [LEVEL_INDEX_W-1:0] column;
  wire [        ROW_W-1:0] row;
  wire [        MOD_W-1:0] row_mod;
  wire [        MOD_W-1:0] column_mod;
  wire [    ENTRY_L_W-1:0] entry_l;

  assign level      = step_reg[5:3];
  assign sub        = step_reg[2:0];
  assign layers     = layers_reg;
  assign level_used = {1'b0, level} < layers;
  assign position   = layers[LEVEL_INDEX_W-1:0] - 1'b1 - level;
  assign column     = layers[LEVEL_INDEX_W-1:0] - 1'b1 - sub;
  assign row        = level_used ? rows[position*ROW_W+:ROW_W] : {ROW_W{1'b0}};
  assign row_mod    = row[`HMD_KB_ROW_MOD_LSB+:MOD_W];
  assign column_mod = rows[column*ROW_W+`HMD_KB_ROW_MOD_LSB+:MOD_W];
  assign entry_l    = row[`HMD_KB_ROW_L_LSB+column*ENTRY_L_W+:ENTRY_L_W];

  // Work out the byte offset of the position's layer and the element bytes
  // Each sum is a tree of the eight rows' terms.
  genvar term;

  wire [        LAYER_W-1:0] own_layer;
  wire [ LEVELS*BYTES_W-1:0] bytes_terms;
  wire [LEVELS*OFFSET_W-1:0] offset_terms;
  wire [       OFFSET_W-1:0] offset_next;
  wire [        BYTES_W-1:0] bytes_next;

  assign own_layer = level_used ? perms_reg[position*LAYER_W+:LAYER_W] : {LAYER_W{1'b0}};

  generate
    for (term = 0; term < LEVELS; term = term + 1) begin : g_term
      localparam [LAYER_W-1:0] TERM_VALUE = term;

      wire               used;
      wire [BYTES_W-1:0] other_bytes;

      assign used = TERM_VALUE < layers;
      assign other_bytes = {{(BYTES_W - MOD_W - 1) {1'b0}}, mods_reg[term*MOD_W+:MOD_W], 1'b0} + QPSK_BYTES;
      assign bytes_terms[term*BYTES_W+:BYTES_W] = used ? other_bytes : {BYTES_W{1'b0}};
      assign offset_terms[term*OFFSET_W+:OFFSET_W] =
          (used && (perms_reg[term*LAYER_W+:LAYER_W] < own_layer)) ? other_bytes[OFFSET_W-1:0]
                                                                    : {OFFSET_W{1'b0}};
    end
  endgenerate

  assign offset_next = ((offset_terms[0*OFFSET_W+:OFFSET_W] + offset_terms[1*OFFSET_W+:OFFSET_W])
                      + (offset_terms[2*OFFSET_W+:OFFSET_W] + offset_terms[3*OFFSET_W+:OFFSET_W]))
                     + ((offset_terms[4*OFFSET_W+:OFFSET_W] + offset_terms[5*OFFSET_W+:OFFSET_W])
                      + (offset_terms[6*OFFSET_W+:OFFSET_W] + offset_terms[7*OFFSET_W+:OFFSET_W]));
  assign bytes_next = ((bytes_terms[0*BYTES_W+:BYTES_W] + bytes_terms[1*BYTES_W+:BYTES_W])
                     + (bytes_terms[2*BYTES_W+:BYTES_W] + bytes_terms[3*BYTES_W+:BYTES_W]))
                    + ((bytes_terms[4*BYTES_W+:BYTES_W] + bytes_terms[5*BYTES_W+:BYTES_W])
                     + (bytes_terms[6*BYTES_W+:BYTES_W] + bytes_terms[7*BYTES_W+:BYTES_W]));

  // Select the operands of the step
  // Rs takes conj(L) times the spacing of the column's position.
  localparam L_IM_W = PART_W + 1;
  localparam SPACING_S_W = SPACING_W + 1;

  reg                          rs_used;
  reg        [  ENTRY_L_W-1:0] rs_entry;
  reg signed [SPACING_S_W-1:0] rs_spacing;
  reg        [OPERAND_A_W-1:0] scalar_a;
  reg        [OPERAND_B_W-1:0] scalar_b;

  always @(*) begin
    rs_used = level_used && (sub < level);
    rs_entry = rs_used ? entry_l : {ENTRY_L_W{1'b0}};
    rs_spacing = {1'b0, spacing(column_mod)};

    scalar_a = {OPERAND_A_W{1'b0}};
    scalar_b = {OPERAND_B_W{1'b0}};
    case (sub)
      SUB_MD: begin
        scalar_a = row[`HMD_KB_ROW_D_LSB+:OPERAND_A_W];
        scalar_b = spacing_square(row_mod);
      end
      SUB_MV: begin
        scalar_a = level_used ? rec_offer_rec[`HMD_R_KB_S2_LSB+:`HMD_R_KB_S2_W] : {OPERAND_A_W{1'b0}};
        scalar_b = spacing_square(row_mod);
      end
      SUB_GI: begin
        scalar_a = {
          {(OPERAND_A_W - `HMD_KB_ROW_MS_W) {1'b0}}, row[`HMD_KB_ROW_MS_LSB+:`HMD_KB_ROW_MS_W]
        };
        scalar_b = {{(OPERAND_B_W - `HMD_IDK_W) {1'b0}}, spacing_inverse(row_mod)};
      end
      SUB_CM: begin
        scalar_a = {
          {(OPERAND_A_W - `HMD_R_KB_LLRS_W) {1'b0}},
          rec_offer_rec[`HMD_R_KB_LLRS_LSB+:`HMD_R_KB_LLRS_W]
        };
        scalar_b = rec_offer_rec[`HMD_R_KB_MR_LSB+:`HMD_R_KB_MR_W];
      end
      default: begin
        scalar_a = {OPERAND_A_W{1'b0}};
        scalar_b = {OPERAND_B_W{1'b0}};
      end
    endcase
  end

  // Register the operands
  // The Rs entry is registered as selected, and its imaginary part is
  // negated in the next stage, because the selection from the rows port and
  // the negation do not fit in the half cycle left to the port. The part is
  // negated before the product, because rounding does not commute with the
  // sign.
  reg        [  ENTRY_L_W-1:0] rs_entry_reg;
  reg signed [SPACING_S_W-1:0] rs_spacing_entry_reg;
  reg signed [     L_IM_W-1:0] rs_re_reg;
  reg signed [     L_IM_W-1:0] rs_im_reg;
  reg signed [SPACING_S_W-1:0] rs_spacing_reg;
  reg        [OPERAND_A_W-1:0] scalar_a_reg;
  reg        [OPERAND_B_W-1:0] scalar_b_reg;

  always @(posedge clk) begin
    rs_entry_reg         <= rs_entry;
    rs_spacing_entry_reg <= rs_spacing;
    rs_re_reg            <= {rs_entry_reg[PART_W-1], rs_entry_reg[PART_W-1:0]};
    rs_im_reg            <= -{rs_entry_reg[ENTRY_L_W-1], rs_entry_reg[ENTRY_L_W-1:PART_W]};
    rs_spacing_reg       <= rs_spacing_entry_reg;
    scalar_a_reg         <= scalar_a;
    scalar_b_reg         <= scalar_b;
  end

  // Carry the step along the products
  localparam TAG_W = 2 * LEVEL_INDEX_W;

  reg  [SCALAR_TAP*TAG_W-1:0] tag_pipe_reg;
  reg  [      SCALAR_TAP-1:0] tag_valid_reg;
  wire [           TAG_W-1:0] scalar_tag;

  always @(posedge clk) begin
    tag_pipe_reg <= {tag_pipe_reg[(SCALAR_TAP-1)*TAG_W-1:0], level, sub};
  end

  always @(posedge clk) begin
    if (!rst_n || start || !offer_held) begin
      tag_valid_reg <= {SCALAR_TAP{1'b0}};
    end else begin
      tag_valid_reg <= {tag_valid_reg[SCALAR_TAP-2:0], issue};
    end
  end

  assign scalar_tag = tag_pipe_reg[(SCALAR_TAP-1)*TAG_W+:TAG_W];

  // Form Rs = sat18(rnd(conj(L) * dK, 12))
  localparam RS_PRODUCT_W = L_IM_W + SPACING_S_W;

  wire [RS_PRODUCT_W-1:0] rs_re_product;
  wire [RS_PRODUCT_W-1:0] rs_im_product;
  wire [      RS_W/2-1:0] rs_re_value;
  wire [      RS_W/2-1:0] rs_im_value;
  wire [             1:0] rs_saturated;

  hmd_demap_mul #(
      .A_WIDTH(L_IM_W),
      .B_WIDTH(SPACING_S_W),
      .CHUNKS (2)
  ) u_rs_re_mul (
      .clk(clk),
      .a  (rs_re_reg),
      .b  (rs_spacing_reg),
      .p  (rs_re_product)
  );

  hmd_demap_mul #(
      .A_WIDTH(L_IM_W),
      .B_WIDTH(SPACING_S_W),
      .CHUNKS (2)
  ) u_rs_im_mul (
      .clk(clk),
      .a  (rs_im_reg),
      .b  (rs_spacing_reg),
      .p  (rs_im_product)
  );

  hmd_round_sat #(
      .IN_WIDTH   (RS_PRODUCT_W),
      .SHIFT_WIDTH(5),
      .MAX_LEFT   (0),
      .OUT_WIDTH  (RS_W / 2),
      .OUT_SIGNED (1),
      .SYMMETRIC  (0)
  ) u_rs_re_round (
      .clk      (clk),
      .value    (rs_re_product),
      .shift    (5'd12),
      .result   (rs_re_value),
      .saturated(rs_saturated[0])
  );

  hmd_round_sat #(
      .IN_WIDTH   (RS_PRODUCT_W),
      .SHIFT_WIDTH(5),
      .MAX_LEFT   (0),
      .OUT_WIDTH  (RS_W / 2),
      .OUT_SIGNED (1),
      .SYMMETRIC  (0)
  ) u_rs_im_round (
      .clk      (clk),
      .value    (rs_im_product),
      .shift    (5'd12),
      .result   (rs_im_value),
      .saturated(rs_saturated[1])
  );

  // Form the scalar products
  wire [PRODUCT_W+1:0] scalar_product_wide;
  wire [PRODUCT_W-1:0] scalar_product;

  hmd_demap_mul #(
      .A_WIDTH(OPERAND_A_W + 1),
      .B_WIDTH(OPERAND_B_W + 1),
      .CHUNKS (4)
  ) u_scalar_mul (
      .clk(clk),
      .a  ({1'b0, scalar_a_reg}),
      .b  ({1'b0, scalar_b_reg}),
      .p  (scalar_product_wide)
  );

  assign scalar_product = scalar_product_wide[PRODUCT_W-1:0];

  // Normalize the product to a 16-bit mantissa
  // gi takes the fixed shift 24 and keeps all 17 bits. The other products
  // take e = max(0, bitlen - 16) and m = min(2^16 - 1, rnd(p, e)). Both
  // shift to one extra bit first, so that the rounding is an increment.
  wire [LEVEL_INDEX_W-1:0] product_sub;
  reg  [     BITLEN_W-1:0] product_bitlen;
  reg  [    PRODUCT_W-1:0] norm_product_reg;
  reg  [        EXP_W-1:0] norm_exp_reg;
  reg                      norm_fixed_reg;
  reg  [      ROUND_W-1:0] norm_shifted_reg;
  reg  [        EXP_W-1:0] norm_exp_shift_reg;
  reg                      norm_fixed_shift_reg;
  wire [      ROUND_W-1:0] norm_shifted;
  wire [        ROUND_W:0] norm_rounded;
  reg  [      ROUND_W-1:0] norm_mant;

  assign product_sub = tag_pipe_reg[(SCALAR_TAP-3)*TAG_W+:LEVEL_INDEX_W];

  always @(*) begin : b_bitlen
    integer i;

    product_bitlen = {BITLEN_W{1'b0}};
    for (i = 0; i < PRODUCT_W; i = i + 1) begin
      if (scalar_product[i]) begin
        product_bitlen = i[BITLEN_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    norm_product_reg <= scalar_product;
    norm_fixed_reg   <= product_sub == SUB_GI;
    if (product_sub == SUB_GI) begin
      norm_exp_reg <= GI_SHIFT;
    end else if (product_bitlen > MANT_BITS) begin
      norm_exp_reg <= product_bitlen - MANT_BITS;
    end else begin
      norm_exp_reg <= {EXP_W{1'b0}};
    end
  end

  assign norm_shifted = (norm_exp_reg == {EXP_W{1'b0}}) ? {norm_product_reg[ROUND_W-2:0], 1'b0}
      : norm_product_reg[(norm_exp_reg - 1'b1)+:ROUND_W];

  always @(posedge clk) begin
    norm_shifted_reg     <= norm_shifted;
    norm_exp_shift_reg   <= norm_exp_reg;
    norm_fixed_shift_reg <= norm_fixed_reg;
  end

  assign norm_rounded = ({1'b0, norm_shifted_reg} + 1'b1) >> 1;

  always @(*) begin
    norm_mant = norm_rounded[ROUND_W-1:0];
    if (!norm_fixed_shift_reg && norm_rounded[MANT_W]) begin
      norm_mant = {1'b0, {MANT_W{1'b1}}};
    end
  end

  // Delay Rs to the scalar results
  // Rs leaves its rounding one cycle before the scalar products leave
  // theirs, SCALAR_TAP cycles after the step.
  reg  [RS_W-1:0] rs_delay_reg;
  wire [RS_W-1:0] rs_value;

  always @(posedge clk) begin
    rs_delay_reg <= {rs_im_value, rs_re_value};
  end

  assign rs_value = rs_delay_reg;

  // Write the staging copy
  // Every field of every level is written in each load, zero for the levels
  // at or above L, so nothing of an earlier group is left.
  reg  [     RS_ALL_W-1:0] stage_rs_reg;
  reg  [LEVELS*TAIL_W-1:0] stage_tail_reg;
  reg  [          G_W-1:0] stage_group_reg;
  reg  [      BYTES_W-1:0] stage_bytes_reg;

  wire                     write_valid;
  wire [LEVEL_INDEX_W-1:0] write_level;
  wire [LEVEL_INDEX_W-1:0] write_sub;
  wire [        TRI_W-1:0] write_tri;
  wire [         CS_W-1:0] cs_next;
  wire [          K_W-1:0] kr;

  assign write_valid = tag_valid_reg[SCALAR_TAP-1];
  assign {write_level, write_sub} = scalar_tag;
  assign write_tri = triangle(write_level) + {2'b00, write_sub};
  assign kr = rec_offer_rec[`HMD_R_KB_KR_LSB+:`HMD_R_KB_KR_W];
  assign cs_next = CS_BIAS + {kr, 1'b0} - norm_exp_shift_reg;

  always @(posedge clk) begin
    if (write_valid && (write_sub < write_level)) begin
      stage_rs_reg[write_tri*RS_W+:RS_W] <= rs_value;
    end

    if (write_valid) begin
      case (write_sub)
        SUB_MD: begin
          stage_tail_reg[write_level*TAIL_W+T_MD+:MANT_W] <= norm_mant[MANT_W-1:0];
          stage_tail_reg[write_level*TAIL_W+T_ED+:EXP_W]  <= norm_exp_shift_reg;
        end
        SUB_MV: begin
          stage_tail_reg[write_level*TAIL_W+T_MV+:MANT_W] <= norm_mant[MANT_W-1:0];
          stage_tail_reg[write_level*TAIL_W+T_EV+:EXP_W]  <= norm_exp_shift_reg;
        end
        SUB_GI: begin
          stage_tail_reg[write_level*TAIL_W+T_GI+:GI_W] <= norm_mant;
        end
        SUB_CM: begin
          if (write_level == {LEVEL_INDEX_W{1'b0}}) begin
            stage_group_reg[`HMD_KB_G_CM_LSB+:MANT_W] <= norm_mant[MANT_W-1:0];
            stage_group_reg[`HMD_KB_G_CS_LSB+:CS_W]   <= cs_next;
          end
        end
        default: begin
          stage_group_reg[`HMD_KB_G_L_LSB+:LAYER_W] <= layers;
        end
      endcase
    end

    // Copy the position's own fields in the step of its sub-step 0
    if (issue && (sub == SUB_MD)) begin
      stage_tail_reg[level*TAIL_W+T_K+:K_W] <= row[`HMD_KB_ROW_K_LSB+:K_W];
      stage_tail_reg[level*TAIL_W+T_MOD+:MOD_W] <= row_mod;
      stage_tail_reg[level*TAIL_W+T_LAYER+:LAYER_W] <= row[`HMD_KB_ROW_PERM_LSB+:LAYER_W];
      stage_tail_reg[level*TAIL_W+T_OFFSET+:OFFSET_W] <= level_used ? offset_next : {OFFSET_W{1'b0}};
      stage_bytes_reg <= bytes_next;
    end
  end

  // Load the entry at the take
  reg [     2*RS_ALL_W-1:0] entry_rs_reg;
  reg [2*LEVELS*TAIL_W-1:0] entry_tail_reg;
  reg [          2*G_W-1:0] entry_group_reg;
  reg [      2*BYTES_W-1:0] entry_bytes_reg;

  always @(posedge clk) begin
    if (commit) begin
      entry_rs_reg[slot_reg*RS_ALL_W+:RS_ALL_W] <= stage_rs_reg;
      entry_tail_reg[slot_reg*LEVELS*TAIL_W+:LEVELS*TAIL_W] <= stage_tail_reg;
      entry_group_reg[slot_reg*G_W+:G_W] <= stage_group_reg;
      entry_bytes_reg[slot_reg*BYTES_W+:BYTES_W] <= stage_bytes_reg;
    end
  end

  // Lay out the level constants
  genvar entry;
  genvar lev;

  generate
    for (entry = 0; entry < 2; entry = entry + 1) begin : g_entry
      for (lev = 0; lev < LEVELS; lev = lev + 1) begin : g_level
        localparam RS_BASE = lev * (lev - 1) / 2;
        localparam RS_USED_W = lev * RS_W;
        localparam RS_FREE_W = (LEVELS - 1 - lev) * RS_W;

        wire [C_W-1:0] word;
        wire [TAIL_W-1:0] tail;

        assign tail = entry_tail_reg[(entry*LEVELS+lev)*TAIL_W+:TAIL_W];

        if (lev == 0) begin : g_top
          assign word = {tail[T_OFFSET-1:0], {RS_FREE_W{1'b0}}};
        end else if (lev == LEVELS - 1) begin : g_bottom
          assign word = {tail[T_OFFSET-1:0], entry_rs_reg[entry*RS_ALL_W+RS_BASE*RS_W+:RS_USED_W]};
        end else begin : g_middle
          assign word = {
            tail[T_OFFSET-1:0],
            {RS_FREE_W{1'b0}},
            entry_rs_reg[entry*RS_ALL_W+RS_BASE*RS_W+:RS_USED_W]
          };
        end

        assign c_levels[(entry*LEVELS+lev)*C_W+:C_W] = word;
        assign c_offsets[(entry*LEVELS+lev)*OFFSET_W+:OFFSET_W] = tail[T_OFFSET+:OFFSET_W];
      end
    end
  endgenerate

  assign c_groups = entry_group_reg;
  assign c_bytes  = entry_bytes_reg;

  wire unused_inputs;
  assign unused_inputs = ^{rs_saturated, scalar_product_wide[PRODUCT_W+1:PRODUCT_W],
                           norm_rounded[ROUND_W], rec_offer_rec};

endmodule
