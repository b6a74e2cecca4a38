// Jacobi weight build

`include "hmd_defs.vh"

module hmd_jacobi_build #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter NUM_BLOCKS = NUM_ANT / 16,
    parameter UPPER = NUM_LAYERS * (NUM_LAYERS + 1) / 2
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              flush,
    // Group start and settings
    input  wire                              take,
    input  wire                              take_jacobi,
    input  wire        [       UPPER*36-1:0] take_a,
    input  wire        [        NUM_ANT-1:0] take_mask,
    input  wire        [                3:0] gen,
    input  wire        [                4:0] layers,
    input  wire signed [                4:0] f,
    input  wire                              claimed,
    // Reciprocal requests
    output wire                              req_valid,
    input  wire                              req_ready,
    output wire        [  `HMD_RCP_IN_W-1:0] req_value,
    output wire        [ `HMD_RCP_TAG_W-1:0] req_tag,
    input  wire                              rsp_valid,
    input  wire        [ `HMD_RCP_TAG_W-1:0] rsp_tag,
    input  wire        [ `HMD_RCP_EXP_W-1:0] rsp_exp,
    input  wire        [`HMD_RCP_MANT_W-1:0] rsp_recip,
    // Channel-estimate buffer
    output wire                              ceb_rd_en,
    output wire        [                1:0] ceb_rd_block,
    output wire        [                3:0] ceb_rd_layer,
    input  wire        [              511:0] ceb_rd_data,
    output wire                              read_done,
    // W slot writes
    output wire                              bld_we,
    output wire        [                3:0] bld_row,
    output wire        [    `HMD_WBLK_W-1:0] bld_block,
    output wire        [              511:0] bld_wdata,
    output wire                              bld_shift_we,
    output wire        [                5:0] bld_shift_row,
    output wire        [   `HMD_SHIFT_W-1:0] bld_shift,
    output wire                              jr_we,
    output wire        [                3:0] jr_layer,
    output wire        [      `HMD_JR_W-1:0] jr_data,
    // Parameter step and completion
    output wire                              dd_ready,
    output wire        [  NUM_LAYERS*32-1:0] dd_vec,
    output wire                              written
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
  localparam BLOCK_W = (NUM_BLOCKS > 1) ? $clog2(NUM_BLOCKS) : 1;
  localparam PARTS = 2 * NUM_LAYERS;
  localparam DD_W = MANT_W + 11;
  localparam ROUND_W = M_W + 2;

  localparam [4:0] LAYER_COUNT = NUM_LAYERS[4:0];
  localparam [4:0] LAST_ROW = LAYER_COUNT - 5'd1;
  localparam [C_W-1:0] DIAG_MIN = `HMD_JAC_DIAG_MIN;
  localparam [5:0] R_SHIFT_ROW = `HMD_JAC_R_SHIFT_ROW;
  localparam [6:0] SHR_BASE = 7'd22;
  localparam [6:0] SHM_BIAS = 7'd12;

  genvar lane;
  genvar layer;
  genvar part;
  integer req_index;
  integer block_index;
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

  wire clear;
  wire [NUM_LAYERS-1:0] layer_mask;
  wire [NUM_LAYERS-1:0] mr_valid;

  assign clear = !rst_n || flush;

  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_layer_mask
      assign layer_mask[layer] = (layer < layers);
    end
  endgenerate

  // Group state
  // The counters below stop at their ends, so a finished group stays quiet
  // until the next take reloads them.
  reg run_reg;
  reg [UPPER*36-1:0] a_reg;
  reg [NUM_ANT-1:0] mask_reg;
  reg [NUM_BLOCKS-1:0] blocks_reg;

  always @(posedge clk) begin
    if (clear) begin
      run_reg <= 1'b0;
    end else if (take) begin
      run_reg <= take_jacobi;
    end
  end

  // Capture A and the mask
  generate
    for (lane = 0; lane < NUM_BLOCKS; lane = lane + 1) begin : g_blocks
      always @(posedge clk) begin
        if (take && take_jacobi) begin
          blocks_reg[lane] <= |take_mask[16*lane+:16];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (take && take_jacobi) begin
      a_reg    <= take_a;
      mask_reg <= take_mask;
    end
  end

  // Request the reciprocal of P[l] = max(A[l][l], 2^5), one layer a cycle
  // The requests carry the generation with its top bit inverted, so that the
  // pivot results of the same group, which the factorization tags with the
  // plain generation, never match them.
  reg [4:0] req_next_reg;
  reg req_valid_reg;
  reg [`HMD_RCP_IN_W-1:0] req_value_reg;
  reg [`HMD_RCP_TAG_W-1:0] req_tag_reg;
  reg [C_W-1:0] req_diagonal;

  wire [3:0] tag_gen;
  wire req_load;

  assign tag_gen  = {!gen[3], gen[2:0]};
  assign req_load = run_reg && (req_next_reg < layers) && (!req_valid_reg || req_ready);

  always @(*) begin
    req_diagonal = {C_W{1'b0}};
    for (req_index = 0; req_index < NUM_LAYERS; req_index = req_index + 1) begin
      if (req_next_reg[ROW_W-1:0] == req_index[ROW_W-1:0]) begin
        req_diagonal = a_reg[upper_index(req_index, req_index)*36+:C_W];
      end
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      req_valid_reg <= 1'b0;
    end else if (req_load) begin
      req_valid_reg <= 1'b1;
    end else if (req_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      req_next_reg <= 5'd0;
    end else if (req_load) begin
      req_next_reg <= req_next_reg + 5'd1;
    end
  end

  always @(posedge clk) begin
    if (req_load) begin
      req_value_reg <= (req_diagonal[C_W-1] || (req_diagonal < DIAG_MIN))
          ? {{(`HMD_RCP_IN_W - C_W) {1'b0}}, DIAG_MIN} : {{(`HMD_RCP_IN_W - C_W) {1'b0}}, req_diagonal};
      req_tag_reg <= {tag_gen, req_next_reg[3:0]};
    end
  end

  assign req_valid = req_valid_reg;
  assign req_value = req_value_reg;
  assign req_tag   = req_tag_reg;

  // Register the results, which arrive from another unit
  reg rsp_valid_reg;
  reg [`HMD_RCP_TAG_W-1:0] rsp_tag_reg;
  reg [EXP_W-1:0] rsp_exp_reg;
  reg [MANT_W-1:0] rsp_recip_reg;

  always @(posedge clk) begin
    if (clear) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= rsp_valid;
    end
  end

  always @(posedge clk) begin
    rsp_tag_reg   <= rsp_tag;
    rsp_exp_reg   <= rsp_exp;
    rsp_recip_reg <= rsp_recip;
  end

  // Take the results: k[l], mr[l] and dd[l] = usat32(rnd(mr[l], 2k[l] - 10))
  wire accept;
  wire [ROW_W-1:0] rsp_layer;
  wire [DD_W-1:0] dd_bias;
  wire [DD_W-1:0] dd_sum;
  wire [DD_W-1:0] dd_shifted;
  wire [31:0] dd_value;

  assign rsp_layer = rsp_tag_reg[ROW_W-1:0];
  assign accept = run_reg && rsp_valid_reg && (rsp_tag_reg[7:4] == tag_gen) && ({1'b0, rsp_tag_reg[3:0]} < layers)
      && !mr_valid[rsp_layer];

  assign dd_bias = (rsp_exp_reg == {EXP_W{1'b0}}) ? {DD_W{1'b0}}
      : ({{(DD_W - 1) {1'b0}}, 1'b1} << {rsp_exp_reg, 1'b0}) >> 1;
  assign dd_sum = {1'b0, rsp_recip_reg, 10'd0} + dd_bias;
  assign dd_shifted = dd_sum >> {rsp_exp_reg, 1'b0};
  assign dd_value = (dd_shifted[DD_W-1:32] != {(DD_W - 32) {1'b0}}) ? 32'hFFFF_FFFF : dd_shifted[31:0];

  wire [NUM_LAYERS*MANT_W-1:0] mr_vec;
  wire [ NUM_LAYERS*EXP_W-1:0] k_vec;

  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_layer
      localparam [ROW_W-1:0] LAYER_ID = layer;

      reg valid_reg;
      reg [MANT_W-1:0] mr_reg;
      reg [EXP_W-1:0] k_reg;
      reg [31:0] dd_reg;

      always @(posedge clk) begin
        if (clear || take) begin
          valid_reg <= 1'b0;
        end else if (accept && (rsp_layer == LAYER_ID)) begin
          valid_reg <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (accept && (rsp_layer == LAYER_ID)) begin
          mr_reg <= rsp_recip_reg;
          k_reg  <= rsp_exp_reg;
          dd_reg <= dd_value;
        end
      end

      assign mr_valid[layer] = valid_reg;
      assign mr_vec[layer*MANT_W+:MANT_W] = mr_reg;
      assign k_vec[layer*EXP_W+:EXP_W] = k_reg;
      assign dd_vec[layer*32+:32] = dd_reg;
    end
  endgenerate

  // Report dd once every layer has its result
  reg dd_ready_reg;

  always @(posedge clk) begin
    if (clear || take) begin
      dd_ready_reg <= 1'b0;
    end else begin
      dd_ready_reg <= run_reg && ((mr_valid | ~layer_mask) == {NUM_LAYERS{1'b1}});
    end
  end

  assign dd_ready = dd_ready_reg;

  // Row pipeline valid bits, numbered by stage
  reg [6:1] row_valid_reg;

  // Issue the rows of R in order, each once its mr is known
  // Rows at or above L need no result and carry zeros.
  reg [4:0] row_next_reg;

  wire [ROW_W-1:0] row_select;
  wire row_go;

  assign row_select = row_next_reg[ROW_W-1:0];
  assign row_go = run_reg && claimed && (row_next_reg < LAYER_COUNT)
      && ((row_next_reg >= layers) || mr_valid[row_select]);

  always @(posedge clk) begin
    if (take) begin
      row_next_reg <= 5'd0;
    end else if (row_go) begin
      row_next_reg <= row_next_reg + 5'd1;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      row_valid_reg <= 6'd0;
    end else begin
      row_valid_reg <= {row_valid_reg[5:1], row_go};
    end
  end

  // Select row i of A, the lower half conjugated from its mirror
  reg [3:0] s1_row_reg;
  reg [EXP_W-1:0] s1_k_reg;
  reg [MANT_W-1:0] s1_mr_reg;
  reg [PARTS*A_W-1:0] s1_a_reg;

  wire row_live;

  assign row_live = (row_next_reg < layers);

  generate
    for (lane = 0; lane < NUM_LAYERS; lane = lane + 1) begin : g_select
      integer row_index;

      reg [35:0] entry;
      reg mirror;

      wire signed [A_W-1:0] entry_re;
      wire signed [A_W-1:0] entry_im;
      wire lane_live;

      always @(*) begin
        entry  = 36'd0;
        mirror = 1'b0;
        for (row_index = 0; row_index < NUM_LAYERS; row_index = row_index + 1) begin
          if (row_select == row_index[ROW_W-1:0]) begin
            if (lane > row_index) begin
              entry = a_reg[upper_index(row_index, lane)*36+:36];
            end else if (lane < row_index) begin
              entry  = a_reg[upper_index(lane, row_index)*36+:36];
              mirror = 1'b1;
            end
          end
        end
      end

      assign lane_live = row_live && (lane < layers);
      assign entry_re  = {entry[C_W-1], entry[C_W-1:0]};
      assign entry_im  = {entry[2*C_W-1], entry[2*C_W-1:C_W]};

      always @(posedge clk) begin
        s1_a_reg[(2*lane)*A_W+:A_W]   <= lane_live ? entry_re : {A_W{1'b0}};
        s1_a_reg[(2*lane+1)*A_W+:A_W] <= !lane_live ? {A_W{1'b0}} : (mirror ? -entry_im : entry_im);
      end
    end
  endgenerate

  always @(posedge clk) begin
    s1_row_reg <= row_next_reg[3:0];
    s1_k_reg   <= k_vec[row_select*EXP_W+:EXP_W];
    s1_mr_reg  <= mr_vec[row_select*MANT_W+:MANT_W];
  end

  // X[i][j] = A[i][j] * mr[i], from the products with both halves of mr
  reg [3:0] s2_row_reg;
  reg [EXP_W-1:0] s2_k_reg;
  reg [PARTS*PP_W-1:0] s2_high_reg;
  reg [PARTS*PP_W-1:0] s2_low_reg;
  reg [3:0] s3_row_reg;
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
  reg [3:0] s4_row_reg;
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
  reg [3:0] s5_row_reg;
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
        row_exponent = bit_index[ER_W-1:0] - 5'd14;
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
  reg [3:0] s6_row_reg;
  reg [SH_W-1:0] s6_shr_reg;
  reg [PARTS*M_W-1:0] s6_rm_reg;

  wire [PARTS*M_W-1:0] rm;
  wire [6:0] shr;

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

  assign shr = SHR_BASE + {1'b0, s5_k_reg, 1'b0} - {2'b00, s5_er_reg};

  always @(posedge clk) begin
    s6_row_reg <= s5_row_reg;
    s6_shr_reg <= s5_nonzero_reg ? shr[SH_W-1:0] : {SH_W{1'b0}};
    s6_rm_reg  <= rm;
  end

  // Copy Hm row by row into the active blocks
  // A copy op writes three cycles after it issues, so it yields to a row of R
  // that is three stages from its write.
  reg copy_pending_reg;
  reg [BLOCK_W-1:0] copy_block_reg;
  reg [4:0] copy_row_reg;
  reg [BLOCK_W-1:0] first_block;
  reg [BLOCK_W-1:0] next_block;
  reg next_found;

  wire copy_go;
  wire copy_row_last;
  wire copy_last;
  wire copy_read;

  always @(*) begin
    first_block = {BLOCK_W{1'b0}};
    for (block_index = NUM_BLOCKS - 1; block_index >= 0; block_index = block_index - 1) begin
      if (take_mask[16*block_index+:16] != 16'd0) begin
        first_block = block_index[BLOCK_W-1:0];
      end
    end

    next_block = copy_block_reg;
    next_found = 1'b0;
    for (block_index = NUM_BLOCKS - 1; block_index >= 0; block_index = block_index - 1) begin
      if (blocks_reg[block_index] && (block_index[BLOCK_W-1:0] > copy_block_reg)) begin
        next_block = block_index[BLOCK_W-1:0];
        next_found = 1'b1;
      end
    end
  end

  assign copy_go       = run_reg && claimed && copy_pending_reg && !row_valid_reg[3];
  assign copy_row_last = (copy_row_reg == LAST_ROW);
  assign copy_last     = copy_row_last && !next_found;
  assign copy_read     = copy_go && (copy_row_reg < layers);

  always @(posedge clk) begin
    if (clear) begin
      copy_pending_reg <= 1'b0;
    end else if (take) begin
      copy_pending_reg <= take_jacobi;
      copy_block_reg   <= first_block;
      copy_row_reg     <= 5'd0;
    end else if (copy_go) begin
      if (copy_row_last) begin
        copy_row_reg   <= 5'd0;
        copy_block_reg <= next_block;
        if (!next_found) begin
          copy_pending_reg <= 1'b0;
        end
      end else begin
        copy_row_reg <= copy_row_reg + 5'd1;
      end
    end
  end

  wire [1:0] block_wide;

  generate
    if (NUM_BLOCKS > 2) begin : g_four_blocks
      assign block_wide = copy_block_reg;
    end else if (NUM_BLOCKS > 1) begin : g_two_blocks
      assign block_wide = {1'b0, copy_block_reg};
    end else begin : g_one_block
      wire unused_block;

      assign block_wide   = 2'd0;
      assign unused_block = &{1'b0, copy_block_reg, next_block};
    end
  endgenerate

  // Read the estimate beat from registers
  reg c0_valid_reg;
  reg c0_read_reg;
  reg c0_last_reg;
  reg [1:0] c0_block_reg;
  reg [3:0] c0_row_reg;

  always @(posedge clk) begin
    if (clear) begin
      c0_valid_reg <= 1'b0;
      c0_read_reg  <= 1'b0;
    end else begin
      c0_valid_reg <= copy_go;
      c0_read_reg  <= copy_read;
    end
  end

  always @(posedge clk) begin
    c0_last_reg  <= copy_last;
    c0_block_reg <= block_wide;
    c0_row_reg   <= copy_row_reg[3:0];
  end

  assign ceb_rd_en    = c0_read_reg;
  assign ceb_rd_block = c0_block_reg;
  assign ceb_rd_layer = c0_row_reg;

  // Conjugate the beat, with sat16 on the negated imaginary part
  reg c1_valid_reg;
  reg c1_read_reg;
  reg c1_last_reg;
  reg [1:0] c1_block_reg;
  reg [3:0] c1_row_reg;
  reg c2_valid_reg;
  reg c2_last_reg;
  reg [1:0] c2_block_reg;
  reg [3:0] c2_row_reg;
  reg [511:0] c2_data_reg;

  wire [15:0] lane_mask;

  always @(posedge clk) begin
    if (clear) begin
      c1_valid_reg <= 1'b0;
      c2_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= c0_valid_reg;
      c2_valid_reg <= c1_valid_reg;
    end
  end

  always @(posedge clk) begin
    c1_read_reg  <= c0_read_reg;
    c1_last_reg  <= c0_last_reg;
    c1_block_reg <= c0_block_reg;
    c1_row_reg   <= c0_row_reg;
    c2_last_reg  <= c1_last_reg;
    c2_block_reg <= c1_block_reg;
    c2_row_reg   <= c1_row_reg;
  end

  generate
    if (NUM_BLOCKS > 1) begin : g_mask_blocks
      assign lane_mask = mask_reg[c1_block_reg[BLOCK_W-1:0]*16+:16];
    end else begin : g_mask_one
      assign lane_mask = mask_reg[15:0];
    end
  endgenerate

  generate
    for (lane = 0; lane < 16; lane = lane + 1) begin : g_conj
      wire [15:0] h_re;
      wire [15:0] h_im;
      wire [15:0] negated;
      wire [15:0] conj_im;
      wire live;

      assign h_re = ceb_rd_data[lane*32+:16];
      assign h_im = ceb_rd_data[lane*32+16+:16];
      assign negated = -h_im;
      assign conj_im = (h_im == 16'h8000) ? 16'h7FFF : negated;
      assign live = c1_read_reg && lane_mask[lane];

      always @(posedge clk) begin
        c2_data_reg[lane*32+:32] <= live ? {conj_im, h_re} : 32'd0;
      end
    end
  endgenerate

  // Hold the estimates until the last read has returned
  reg read_done_reg;

  always @(posedge clk) begin
    if (clear || take) begin
      read_done_reg <= 1'b0;
    end else if (c1_valid_reg && c1_last_reg) begin
      read_done_reg <= 1'b1;
    end
  end

  assign read_done = read_done_reg;

  // Write mr[l] and shm[l] = 2f + 2k[l] - 12, one layer a cycle
  // The write is registered, so it yields to a row of R one stage earlier.
  reg [4:0] layer_next_reg;
  reg layer_we_reg;
  reg [3:0] layer_reg;
  reg [MANT_W-1:0] layer_mr_reg;
  reg [SH_W-1:0] layer_shm_reg;

  wire [ROW_W-1:0] layer_select;
  wire layer_live;
  wire layer_go;
  wire [EXP_W-1:0] layer_k;
  wire [6:0] shm;

  assign layer_select = layer_next_reg[ROW_W-1:0];
  assign layer_live = (layer_next_reg < layers);
  assign layer_go = run_reg && claimed && (layer_next_reg < LAYER_COUNT) && (!layer_live || mr_valid[layer_select])
      && !row_valid_reg[5];
  assign layer_k = k_vec[layer_select*EXP_W+:EXP_W];
  assign shm = {f[4], f, 1'b0} + {1'b0, layer_k, 1'b0} - SHM_BIAS;

  always @(posedge clk) begin
    if (take) begin
      layer_next_reg <= 5'd0;
    end else if (layer_go) begin
      layer_next_reg <= layer_next_reg + 5'd1;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      layer_we_reg <= 1'b0;
    end else begin
      layer_we_reg <= layer_go;
    end
  end

  always @(posedge clk) begin
    layer_reg     <= layer_next_reg[3:0];
    layer_mr_reg  <= layer_live ? mr_vec[layer_select*MANT_W+:MANT_W] : {MANT_W{1'b0}};
    layer_shm_reg <= layer_live ? shm[SH_W-1:0] : {SH_W{1'b0}};
  end

  assign jr_we    = layer_we_reg;
  assign jr_layer = layer_reg;
  assign jr_data  = layer_mr_reg;

  // W slot ports, rows of R first
  wire row_write;
  wire [511:0] rm_data;

  assign row_write = row_valid_reg[6];

  generate
    for (lane = 0; lane < 16; lane = lane + 1) begin : g_rm_lane
      if (lane < NUM_LAYERS) begin : g_used
        assign rm_data[lane*32+:32] = {s6_rm_reg[(2*lane+1)*M_W+:M_W], s6_rm_reg[(2*lane)*M_W+:M_W]};
      end else begin : g_empty
        assign rm_data[lane*32+:32] = 32'd0;
      end
    end
  endgenerate

  assign bld_we        = row_write || c2_valid_reg;
  assign bld_row       = row_write ? s6_row_reg : c2_row_reg;
  assign bld_block     = row_write ? `HMD_WBLK_R : {1'b0, c2_block_reg};
  assign bld_wdata     = row_write ? rm_data : c2_data_reg;
  assign bld_shift_we  = row_write || layer_we_reg;
  assign bld_shift_row = row_write ? (R_SHIFT_ROW + {2'b00, s6_row_reg}) : {2'b00, layer_reg};
  assign bld_shift     = row_write ? s6_shr_reg : layer_shm_reg;

  // Finish once every row, copy op and layer is written
  reg rows_written_reg;
  reg copy_written_reg;
  reg layers_written_reg;

  always @(posedge clk) begin
    if (clear || take) begin
      rows_written_reg   <= 1'b0;
      copy_written_reg   <= 1'b0;
      layers_written_reg <= 1'b0;
    end else begin
      if (row_write && ({1'b0, s6_row_reg} == LAST_ROW)) begin
        rows_written_reg <= 1'b1;
      end
      if (c2_valid_reg && c2_last_reg) begin
        copy_written_reg <= 1'b1;
      end
      if (layer_we_reg && ({1'b0, layer_reg} == LAST_ROW)) begin
        layers_written_reg <= 1'b1;
      end
    end
  end

  assign written = run_reg && rows_written_reg && copy_written_reg && layers_written_reg;

  // Unused sideband
  wire unused_build;

  assign unused_build = &{1'b0, shr[6], shm[6]};

endmodule
