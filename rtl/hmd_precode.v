// Downlink precoder normalization

`include "hmd_defs.vh"

module hmd_precode #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter SLOTS = NUM_LAYERS / 2,
    parameter NUM_BLOCKS = NUM_ANT / 16,
    parameter ANT_W = $clog2(NUM_ANT)
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               flush,
    // Group start and settings
    input  wire                               take,
    input  wire [                        3:0] gen,
    input  wire [                        4:0] layers,
    input  wire [             NUM_BLOCKS-1:0] blocks,
    input  wire [NUM_LAYERS*`HMD_POWER_W-1:0] power,
    // Rows of Wf from the backward substitution, one chunk per cycle
    input  wire                               row_valid,
    input  wire [                        3:0] row_index,
    input  wire                               row_last,
    input  wire [               SLOTS*48-1:0] row_data,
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
    input  wire [          NUM_LAYERS*48-1:0] col_data,
    // W slot writes
    output wire                               bld_we,
    output wire [                        3:0] bld_row,
    output wire [                        1:0] bld_block,
    output wire [                      511:0] bld_wdata,
    output wire                               bld_shift_we,
    output wire [                        5:0] bld_shift_row,
    output wire [           `HMD_SHIFT_W-1:0] bld_shift,
    output wire                               done
);

  localparam X_W = `HMD_WORK_W;
  localparam HALF_W = X_W / 2;
  localparam PW_W = `HMD_POWER_W;
  localparam MANT_W = `HMD_RCP_MANT_W;
  localparam EXP_W = `HMD_RCP_EXP_W;
  localparam M_W = `HMD_W_MANT_W;
  localparam ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;
  localparam BLOCK_W = (NUM_BLOCKS > 1) ? $clog2(NUM_BLOCKS) : 1;
  localparam PARTS = 2 * SLOTS;

  // Norm datapath
  localparam PART_W = X_W + HALF_W + 1;
  localparam SQUARE_W = 2 * X_W;
  localparam GROUPS = (SLOTS + 3) / 4;
  localparam GROUP_W = SQUARE_W + 2;
  localparam NORM_W = 54;
  localparam PIECE_W = 14;
  localparam PIECES = 4;
  localparam PIECE_PRODUCT_W = PW_W + PIECE_W;
  localparam MPROD_W = PW_W + NORM_W;
  localparam BITLEN_W = 7;
  localparam Q_W = 5;
  localparam TQ_W = 6;
  localparam SHIFTED_W = 34;

  // Gain and coefficient datapath
  localparam GAIN_W = 24;
  localparam GAIN_HALF_W = GAIN_W / 2;
  localparam GPROD_W = PW_W + GAIN_HALF_W;
  localparam CPART_W = X_W + GAIN_HALF_W + 1;
  localparam Y_W = 57;
  localparam CF_W = 24;
  localparam T_W = 6;
  localparam E_W = 4;
  localparam [`HMD_SHIFT_W-1:0] SHIFT_BASE = `HMD_DL_COEF_F;
  localparam [GPROD_W+GAIN_HALF_W:0] GAIN_BIAS = 41'd32768;

  localparam [4:0] LAYER_COUNT = NUM_LAYERS[4:0];

  genvar lane;
  genvar layer;
  integer sum_index;
  integer piece_index;
  integer mask_index;
  integer block_index;
  integer or_index;
  integer bit_index;

  // Bit length of an unsigned value
  function [BITLEN_W-1:0] bitlen_m;
    input [MPROD_W-1:0] value;
    integer position;
    begin
      bitlen_m = {BITLEN_W{1'b0}};
      for (position = 0; position < MPROD_W; position = position + 1) begin
        if (value[position]) begin
          bitlen_m = position[BITLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  function [4:0] bitlen_pw;
    input [PW_W-1:0] value;
    integer position;
    begin
      bitlen_pw = 5'd0;
      for (position = 0; position < PW_W; position = position + 1) begin
        if (value[position]) begin
          bitlen_pw = position[4:0] + 1'b1;
        end
      end
    end
  endfunction

  wire clear;

  assign clear = !rst_n || flush || take;

  // Square every part, |z|^2 = z * z_high * 2^12 + z * z_low
  reg n1_valid_reg;
  reg n1_last_reg;
  reg [3:0] n1_row_reg;
  reg [PARTS*2*PART_W-1:0] n1_part_reg;

  always @(posedge clk) begin
    if (clear) begin
      n1_valid_reg <= 1'b0;
    end else begin
      n1_valid_reg <= row_valid;
    end
  end

  always @(posedge clk) begin
    n1_last_reg <= row_last;
    n1_row_reg  <= row_index;
  end

  generate
    for (lane = 0; lane < PARTS; lane = lane + 1) begin : g_square
      wire signed [X_W-1:0] z;

      assign z = row_data[lane*X_W+:X_W];

      always @(posedge clk) begin
        n1_part_reg[(2*lane)*PART_W+:PART_W]   <= z * $signed(z[X_W-1:HALF_W]);
        n1_part_reg[(2*lane+1)*PART_W+:PART_W] <= z * $signed({1'b0, z[HALF_W-1:0]});
      end
    end
  endgenerate

  // Sum the parts of each lane
  reg n2_valid_reg;
  reg n2_last_reg;
  reg [3:0] n2_row_reg;
  reg [SLOTS*SQUARE_W-1:0] n2_square_reg;

  always @(posedge clk) begin
    if (clear) begin
      n2_valid_reg <= 1'b0;
    end else begin
      n2_valid_reg <= n1_valid_reg;
    end
  end

  always @(posedge clk) begin
    n2_last_reg <= n1_last_reg;
    n2_row_reg  <= n1_row_reg;
  end

  generate
    for (lane = 0; lane < SLOTS; lane = lane + 1) begin : g_lane
      wire [SQUARE_W-1:0] re_high;
      wire [SQUARE_W-1:0] re_low;
      wire [SQUARE_W-1:0] im_high;
      wire [SQUARE_W-1:0] im_low;
      wire [  PART_W-1:0] re_high_part;
      wire [  PART_W-1:0] re_low_part;
      wire [  PART_W-1:0] im_high_part;
      wire [  PART_W-1:0] im_low_part;

      assign re_high_part = n1_part_reg[(4*lane)*PART_W+:PART_W];
      assign re_low_part = n1_part_reg[(4*lane+1)*PART_W+:PART_W];
      assign im_high_part = n1_part_reg[(4*lane+2)*PART_W+:PART_W];
      assign im_low_part = n1_part_reg[(4*lane+3)*PART_W+:PART_W];

      assign re_high = {re_high_part[SQUARE_W-HALF_W-1:0], {HALF_W{1'b0}}};
      assign im_high = {im_high_part[SQUARE_W-HALF_W-1:0], {HALF_W{1'b0}}};
      assign re_low = {{(SQUARE_W - PART_W) {re_low_part[PART_W-1]}}, re_low_part};
      assign im_low = {{(SQUARE_W - PART_W) {im_low_part[PART_W-1]}}, im_low_part};

      always @(posedge clk) begin
        n2_square_reg[lane*SQUARE_W+:SQUARE_W] <= re_high + re_low + im_high + im_low;
      end

      wire unused_high;

      assign unused_high = &{1'b0, re_high_part[PART_W-1:SQUARE_W-HALF_W], im_high_part[PART_W-1:SQUARE_W-HALF_W]};
    end
  endgenerate

  // Sum the lanes in groups of four
  reg n3_valid_reg;
  reg n3_last_reg;
  reg [3:0] n3_row_reg;
  reg [GROUPS*GROUP_W-1:0] n3_group_reg;

  always @(posedge clk) begin
    if (clear) begin
      n3_valid_reg <= 1'b0;
    end else begin
      n3_valid_reg <= n2_valid_reg;
    end
  end

  always @(posedge clk) begin
    n3_last_reg <= n2_last_reg;
    n3_row_reg  <= n2_row_reg;
  end

  wire [4*GROUPS*SQUARE_W-1:0] group_terms;

  assign group_terms = {{((4 * GROUPS - SLOTS) * SQUARE_W) {1'b0}}, n2_square_reg};

  generate
    for (lane = 0; lane < GROUPS; lane = lane + 1) begin : g_group
      always @(posedge clk) begin
        n3_group_reg[lane*GROUP_W+:GROUP_W] <= {2'b00, group_terms[(4*lane)*SQUARE_W+:SQUARE_W]}
            + {2'b00, group_terms[(4*lane+1)*SQUARE_W+:SQUARE_W]}
            + {2'b00, group_terms[(4*lane+2)*SQUARE_W+:SQUARE_W]}
            + {2'b00, group_terms[(4*lane+3)*SQUARE_W+:SQUARE_W]};
      end
    end
  endgenerate

  // Accumulate the row, n[l] = sum of |Wf[l][k]|^2
  reg [NORM_W-1:0] acc_reg;
  reg n4_valid_reg;
  reg [3:0] n4_row_reg;
  reg [NORM_W-1:0] n4_norm_reg;
  reg [PW_W-1:0] n4_power_reg;
  reg [NORM_W-1:0] row_total;

  always @(*) begin
    row_total = acc_reg;
    for (sum_index = 0; sum_index < GROUPS; sum_index = sum_index + 1) begin
      row_total = row_total + {{(NORM_W - GROUP_W) {1'b0}}, n3_group_reg[sum_index*GROUP_W+:GROUP_W]};
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      acc_reg      <= {NORM_W{1'b0}};
      n4_valid_reg <= 1'b0;
    end else begin
      n4_valid_reg <= n3_valid_reg && n3_last_reg;
      if (n3_valid_reg) begin
        acc_reg <= n3_last_reg ? {NORM_W{1'b0}} : row_total;
      end
    end
  end

  always @(posedge clk) begin
    n4_row_reg   <= n3_row_reg;
    n4_norm_reg  <= row_total;
    n4_power_reg <= power[n3_row_reg[ROW_W-1:0]*PW_W+:PW_W];
  end

  // m = pw * n, from four partial products
  reg m1_valid_reg;
  reg [3:0] m1_row_reg;
  reg [PW_W-1:0] m1_power_reg;
  reg [PIECES*PIECE_PRODUCT_W-1:0] m1_piece_reg;

  wire [PIECES*PIECE_W-1:0] norm_pieces;

  assign norm_pieces = {{(PIECES * PIECE_W - NORM_W) {1'b0}}, n4_norm_reg};

  always @(posedge clk) begin
    if (clear) begin
      m1_valid_reg <= 1'b0;
    end else begin
      m1_valid_reg <= n4_valid_reg;
    end
  end

  generate
    for (lane = 0; lane < PIECES; lane = lane + 1) begin : g_piece
      always @(posedge clk) begin
        m1_piece_reg[lane*PIECE_PRODUCT_W+:PIECE_PRODUCT_W] <= n4_power_reg * norm_pieces[lane*PIECE_W+:PIECE_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    m1_row_reg   <= n4_row_reg;
    m1_power_reg <= n4_power_reg;
  end

  reg m2_valid_reg;
  reg [3:0] m2_row_reg;
  reg [PW_W-1:0] m2_power_reg;
  reg [MPROD_W-1:0] m2_product_reg;
  reg [MPROD_W-1:0] product_sum;

  always @(*) begin
    product_sum = {MPROD_W{1'b0}};
    for (piece_index = 0; piece_index < PIECES; piece_index = piece_index + 1) begin
      product_sum = product_sum + ({{(MPROD_W - PIECE_PRODUCT_W) {1'b0}},
                                    m1_piece_reg[piece_index*PIECE_PRODUCT_W+:PIECE_PRODUCT_W]}
                                   << (piece_index * PIECE_W));
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      m2_valid_reg <= 1'b0;
    end else begin
      m2_valid_reg <= m1_valid_reg;
    end
  end

  always @(posedge clk) begin
    m2_row_reg     <= m1_row_reg;
    m2_power_reg   <= m1_power_reg;
    m2_product_reg <= product_sum;
  end

  // q = max(0, ceil((bitlen(m) - 32) / 2)) and the power normalized to 16 bits
  reg q_valid_reg;
  reg [3:0] q_row_reg;
  reg [MPROD_W-1:0] q_product_reg;
  reg [Q_W-1:0] q_reg;
  reg [4:0] q_pe_reg;
  reg [PW_W-1:0] q_power_reg;

  wire [BITLEN_W-1:0] product_bits;
  wire [BITLEN_W-1:0] excess;
  wire [4:0] power_bits;
  wire [4:0] power_shift;

  assign product_bits = bitlen_m(m2_product_reg);
  assign excess       = product_bits - 7'd31;
  assign power_bits   = bitlen_pw(m2_power_reg);
  assign power_shift  = 5'd16 - power_bits;

  always @(posedge clk) begin
    if (clear) begin
      q_valid_reg <= 1'b0;
    end else begin
      q_valid_reg <= m2_valid_reg;
    end
  end

  always @(posedge clk) begin
    q_row_reg     <= m2_row_reg;
    q_product_reg <= m2_product_reg;
    q_reg         <= (product_bits > 7'd32) ? excess[Q_W:1] : {Q_W{1'b0}};
    q_pe_reg      <= power_shift;
    q_power_reg   <= m2_power_reg << power_shift;
  end

  // v = usat32(rnd(m, 2q)), formed as (floor(2m / 4^q) + 1) / 2
  reg v_valid_reg;
  reg [3:0] v_row_reg;
  reg [`HMD_RCP_IN_W-1:0] v_reg;
  reg [TQ_W-1:0] v_tq_reg;
  reg [PW_W-1:0] v_power_reg;

  wire [MPROD_W:0] doubled;
  wire [MPROD_W:0] shifted;
  wire [SHIFTED_W:0] rounded;

  assign doubled = {q_product_reg, 1'b0};
  assign shifted = doubled >> {q_reg, 1'b0};
  assign rounded = {1'b0, shifted[SHIFTED_W-1:0]} + 1'b1;

  always @(posedge clk) begin
    if (clear) begin
      v_valid_reg <= 1'b0;
    end else begin
      v_valid_reg <= q_valid_reg;
    end
  end

  always @(posedge clk) begin
    v_row_reg   <= q_row_reg;
    v_reg       <= rounded[SHIFTED_W-1] ? {`HMD_RCP_IN_W{1'b1}} : rounded[SHIFTED_W-2:1];
    v_tq_reg    <= {1'b0, q_reg} + {1'b0, q_pe_reg};
    v_power_reg <= q_power_reg;
  end

  assign req_valid = v_valid_reg;
  assign req_value = v_reg;
  assign req_tag   = {gen, v_row_reg};

  // Per-layer state, written at the request and at the result
  wire [NUM_LAYERS-1:0] wait_vec;
  wire [NUM_LAYERS-1:0] gain_valid;
  wire [NUM_LAYERS*TQ_W-1:0] tq_vec;
  wire [NUM_LAYERS*PW_W-1:0] power_vec;
  wire [NUM_LAYERS*GAIN_W-1:0] gain_vec;
  wire [NUM_LAYERS*T_W-1:0] t_vec;

  wire accept;
  wire [ROW_W-1:0] rsp_layer;

  reg g1_valid_reg;
  reg [ROW_W-1:0] g1_layer_reg;
  reg [EXP_W-1:0] g1_k_reg;
  reg [TQ_W-1:0] g1_tq_reg;
  reg [GPROD_W-1:0] g1_high_reg;
  reg [GPROD_W-1:0] g1_low_reg;

  assign rsp_layer = rsp_tag[ROW_W-1:0];
  assign accept = rsp_valid && (rsp_tag[7:4] == gen) && ({1'b0, rsp_tag[3:0]} < LAYER_COUNT)
      && wait_vec[rsp_layer];

  // g = rnd(pw * 2^pe * ms, 16)
  wire [GPROD_W+GAIN_HALF_W:0] gain_sum;

  assign gain_sum = {1'b0, g1_high_reg, {GAIN_HALF_W{1'b0}}} + {{(GAIN_HALF_W + 1) {1'b0}}, g1_low_reg} + GAIN_BIAS;

  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_layer
      localparam [ROW_W-1:0] LAYER_ID = layer;

      reg wait_reg;
      reg valid_reg;
      reg [TQ_W-1:0] tq_reg;
      reg [PW_W-1:0] power_reg;
      reg [GAIN_W-1:0] gain_reg;
      reg [T_W-1:0] t_reg;

      always @(posedge clk) begin
        if (clear) begin
          wait_reg  <= 1'b0;
          valid_reg <= 1'b0;
        end else begin
          if (v_valid_reg && (v_row_reg[ROW_W-1:0] == LAYER_ID)) begin
            wait_reg <= 1'b1;
          end else if (accept && (rsp_layer == LAYER_ID)) begin
            wait_reg <= 1'b0;
          end
          if (g1_valid_reg && (g1_layer_reg == LAYER_ID)) begin
            valid_reg <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (v_valid_reg && (v_row_reg[ROW_W-1:0] == LAYER_ID)) begin
          tq_reg    <= v_tq_reg;
          power_reg <= v_power_reg;
        end
        if (g1_valid_reg && (g1_layer_reg == LAYER_ID)) begin
          gain_reg <= gain_sum[GAIN_W+15:16];
          t_reg    <= {1'b0, g1_k_reg} + g1_tq_reg;
        end
      end

      assign wait_vec[layer] = wait_reg;
      assign gain_valid[layer] = valid_reg;
      assign tq_vec[layer*TQ_W+:TQ_W] = tq_reg;
      assign power_vec[layer*PW_W+:PW_W] = power_reg;
      assign gain_vec[layer*GAIN_W+:GAIN_W] = gain_reg;
      assign t_vec[layer*T_W+:T_W] = t_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (clear) begin
      g1_valid_reg <= 1'b0;
    end else begin
      g1_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    g1_layer_reg <= rsp_layer;
    g1_k_reg     <= rsp_exp;
    g1_tq_reg    <= tq_vec[rsp_layer*TQ_W+:TQ_W];
    g1_high_reg  <= power_vec[rsp_layer*PW_W+:PW_W] * rsp_isqrt[MANT_W-1:GAIN_HALF_W];
    g1_low_reg   <= power_vec[rsp_layer*PW_W+:PW_W] * rsp_isqrt[GAIN_HALF_W-1:0];
  end

  // Antenna pass
  // The column of the next antenna is read while the current one is in the
  // multipliers, so the position runs one antenna ahead of the pass.
  reg [NUM_LAYERS-1:0] layer_mask;
  reg [BLOCK_W-1:0] first_block;
  reg [BLOCK_W-1:0] next_block;
  reg next_found;
  reg [6:0] block_count;

  always @(*) begin
    for (mask_index = 0; mask_index < NUM_LAYERS; mask_index = mask_index + 1) begin
      layer_mask[mask_index] = (mask_index < {27'd0, layers});
    end

    first_block = {BLOCK_W{1'b0}};
    block_count = 7'd0;
    for (mask_index = NUM_BLOCKS - 1; mask_index >= 0; mask_index = mask_index - 1) begin
      if (blocks[mask_index]) begin
        first_block = mask_index[BLOCK_W-1:0];
        block_count = block_count + 7'd1;
      end
    end
  end

  reg running_reg;
  reg finished_reg;
  reg [BLOCK_W-1:0] pos_block_reg;
  reg [3:0] pos_lane_reg;
  reg [6:0] remaining_reg;
  reg [NUM_LAYERS*48-1:0] column_reg;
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
      remaining_reg <= 7'd0;
    end else if (start) begin
      running_reg   <= 1'b1;
      remaining_reg <= {block_count[2:0], 4'd0} - 7'd1;
    end else if (running_reg) begin
      remaining_reg <= remaining_reg - 7'd1;
      if (remaining_reg == 7'd0) begin
        running_reg  <= 1'b0;
        finished_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!running_reg && !start) begin
      pos_block_reg <= first_block;
      pos_lane_reg  <= 4'd0;
    end else if (advance) begin
      pos_lane_reg <= pos_lane_reg + 4'd1;
      if ((pos_lane_reg == 4'd15) && next_found) begin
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
    p2_last_reg <= (remaining_reg == 7'd0);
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

        assign x = column_reg[layer*48+lane*X_W+:X_W];

        // Multiply by the gain halves
        always @(posedge clk) begin
          high_reg <= x * $signed({1'b0, gain[GAIN_W-1:GAIN_HALF_W]});
          low_reg  <= x * $signed({1'b0, gain[GAIN_HALF_W-1:0]});
        end

        // Join the halves, conjugate and add the rounding bias
        assign high = {high_reg, {(GAIN_HALF_W + 8) {1'b0}}};
        assign low  = {{(Y_W - CPART_W - 8) {low_reg[CPART_W-1]}}, low_reg, 8'd0};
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
        exponent = bit_index[E_W-1:0] - 4'd14;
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
  wire [5:0] ant_wide;

  generate
    if (ANT_W < 6) begin : g_narrow_ant
      assign ant_wide = {{(6 - ANT_W) {1'b0}}, p6_ant_reg};
    end else begin : g_full_ant
      assign ant_wide = p6_ant_reg;
    end
  endgenerate

  generate
    for (lane = 0; lane < 16; lane = lane + 1) begin : g_write
      if (lane < NUM_LAYERS) begin : g_used
        assign bld_wdata[lane*32+:32] = {
          p6_mantissa_reg[(2*lane+1)*M_W+:M_W], p6_mantissa_reg[(2*lane)*M_W+:M_W]
        };
      end else begin : g_empty
        assign bld_wdata[lane*32+:32] = 32'd0;
      end
    end
  endgenerate

  assign bld_we        = p6_valid_reg;
  assign bld_row       = ant_wide[3:0];
  assign bld_block     = ant_wide[5:4];
  assign bld_shift_we  = p6_valid_reg;
  assign bld_shift_row = ant_wide;
  assign bld_shift     = SHIFT_BASE - {{(`HMD_SHIFT_W - E_W) {1'b0}}, p6_exp_reg};
  assign done          = p6_valid_reg && p6_last_reg;

  // Unused sideband
  wire unused_precode;

  assign unused_precode = &{1'b0, excess[0], excess[BITLEN_W-1:Q_W+1], rounded[SHIFTED_W], rounded[0],
                            shifted[MPROD_W:SHIFTED_W], block_count[6:3], gain_sum[GPROD_W+GAIN_HALF_W:GAIN_W+16],
                            gain_sum[15:0]};

endmodule
