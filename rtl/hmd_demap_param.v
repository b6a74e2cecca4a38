// Demapper parameter step

`include "hmd_defs.vh"

module hmd_demap_param #(
    // Derived, leave at default
    parameter ROW_INDEX_W = 4,
    parameter DD_W = 32
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire        [   `HMD_NUM_CTX-1:0] kill,
    input  wire                              prm_req_valid,
    output wire                              prm_req_ready,
    input  wire                              prm_req_slot,
    input  wire        [    ROW_INDEX_W-1:0] prm_req_layer,
    input  wire        [           DD_W-1:0] prm_req_dd,
    input  wire                              prm_req_last,
    input  wire signed [ `HMD_BFP_EXP_W-1:0] prm_req_f,
    input  wire        [   `HMD_D_REG_W-1:0] prm_req_reg,
    input  wire        [     `HMD_CTX_W-1:0] prm_req_ctx,
    input  wire        [  `HMD_D_LLRS_W-1:0] prm_req_llrs,
    input  wire                              chol_req_valid,
    output wire                              demap_req_valid,
    input  wire                              demap_req_ready,
    output wire        [  `HMD_RCP_IN_W-1:0] demap_req_value,
    output wire        [ `HMD_RCP_TAG_W-1:0] demap_req_tag,
    input  wire                              demap_rsp_valid,
    input  wire        [ `HMD_RCP_TAG_W-1:0] rsp_tag,
    input  wire        [ `HMD_RCP_EXP_W-1:0] rsp_exp,
    input  wire        [`HMD_RCP_MANT_W-1:0] rsp_recip,
    output wire                              prm_we,
    output wire                              prm_slot,
    output wire        [    ROW_INDEX_W-1:0] prm_layer,
    output wire        [     `HMD_PRM_W-1:0] prm_data,
    output wire                              prm_done,
    output wire        [   `HMD_NUM_CTX-1:0] prm_busy_ctx
);

  localparam LAYERS = `HMD_MAX_LAYERS;
  localparam COUNT_W = 5;
  localparam DEPTH = LAYERS;
  localparam ONE_W = 25;
  localparam MANT_W = `HMD_RCP_MANT_W;
  localparam EXP_W = `HMD_RCP_EXP_W;
  localparam RCP_IN_W = `HMD_RCP_IN_W;
  localparam RCP_TAG_W = `HMD_RCP_TAG_W;
  localparam NU2_W = 24;
  localparam REQUEST_W = ROW_INDEX_W + ONE_W + NU2_W + ONE_W;
  localparam C2_W = 27;
  localparam C3_W = 43;
  localparam SIDE_W = ROW_INDEX_W + EXP_W + EXP_W + MANT_W;

  // Arithmetic widths
  // A product rounded to F fraction bits keeps its bits from F - 1 up, adds
  // one and drops the lowest bit.
  localparam F_W = `HMD_BFP_EXP_W;
  localparam SHIFT_W = F_W + 2;
  localparam S2_W = 32;
  localparam S2_IN_W = `HMD_D_REG_W + 1;
  localparam NOISE_A_W = S2_W + 1;
  localparam NOISE_B_W = DD_W + 1;
  localparam NOISE_PRODUCT_W = NOISE_A_W + NOISE_B_W;
  localparam ROUND_LSB = 23;
  localparam ETA_TOP_W = NOISE_PRODUCT_W - 2 - ROUND_LSB;
  localparam MU_IN_W = ONE_W + 1;
  localparam MU_PRODUCT_W = 2 * MU_IN_W;
  localparam C1_TOP_W = ONE_W + 2;
  localparam GAIN_LSB = 21;
  localparam GAIN_A_W = ONE_W + 1;
  localparam GAIN_B_W = MANT_W + 1;
  localparam GAIN_PRODUCT_W = GAIN_A_W + GAIN_B_W;
  localparam SCALE_A_W = C2_W + 1;
  localparam SCALE_B_W = `HMD_D_LLRS_W + 1;
  localparam SCALE_PRODUCT_W = SCALE_A_W + SCALE_B_W;
  localparam BIT_LENGTH_W = $clog2(C3_W + 1);
  localparam CE_W = 5;
  localparam CM_W = 16;
  localparam CS_W = 6;
  localparam LEVEL_W = $clog2(DEPTH + 1);

  // Pipeline depth from the request register to the request FIFO
  localparam FRONT_STAGES = 9;
  // From the results to the slot write
  localparam BACK_STAGES = 10;

  localparam [ONE_W-1:0] ONE = 25'd1 << 24;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam signed [SHIFT_W-1:0] SHIFT_BIAS = 16;
  localparam [CE_W-1:0] CE_ONE = 1;
  localparam [BIT_LENGTH_W-1:0] CM_LENGTH = CM_W;
  localparam [CS_W-1:0] CS_BIAS = 32;

  // Track the group
  reg                      group_live_reg;
  reg                      group_last_reg;
  reg                      group_drop_reg;
  reg                      group_slot_reg;
  reg  [   `HMD_CTX_W-1:0] group_ctx_reg;
  reg  [`HMD_D_LLRS_W-1:0] group_llrs_reg;
  reg  [      COUNT_W-1:0] layers_in_reg;
  reg  [      COUNT_W-1:0] layers_out_reg;
  reg  [      COUNT_W-1:0] reserved_reg;
  reg                      done_reg;

  wire                     request_killed;
  wire                     room;
  wire                     accept;
  wire                     start;
  wire                     more;
  wire                     take;
  wire                     group_killed;
  wire                     drained;
  wire                     issue_pop;
  wire                     write_valid;
  wire                     write_last;

  // Accept requests
  // The ready is formed from registers alone, so that it does not run back
  // through the request and the kill vector to hmd_chol. Requests of a killed
  // context are taken and dropped. A new group starts only when the previous
  // one has left, so recip tags need no group field.
  assign room = reserved_reg < DEPTH_COUNT;
  assign prm_req_ready = room && (!group_live_reg || (!group_last_reg && !group_drop_reg));
  assign accept = prm_req_valid && prm_req_ready;
  assign request_killed = kill[prm_req_ctx];
  assign start = accept && !request_killed && !group_live_reg;
  assign more = accept && !request_killed && group_live_reg;
  assign take = start || more;

  assign group_killed = group_live_reg && kill[group_ctx_reg];
  assign drained = layers_out_reg == layers_in_reg;
  assign write_last = write_valid && (layers_out_reg + COUNT_ONE == layers_in_reg) && group_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      group_live_reg <= 1'b0;
      group_last_reg <= 1'b0;
      group_drop_reg <= 1'b0;
      layers_in_reg  <= {COUNT_W{1'b0}};
      layers_out_reg <= {COUNT_W{1'b0}};
      reserved_reg   <= {COUNT_W{1'b0}};
      done_reg       <= 1'b0;
    end else begin
      done_reg <= write_last && !group_drop_reg && !group_killed;

      if (start) begin
        group_live_reg <= 1'b1;
        group_last_reg <= prm_req_last;
        group_drop_reg <= 1'b0;
        layers_in_reg  <= COUNT_ONE;
        layers_out_reg <= {COUNT_W{1'b0}};
      end else begin
        if (more) begin
          group_last_reg <= prm_req_last;
          layers_in_reg  <= layers_in_reg + COUNT_ONE;
        end
        if (write_valid) begin
          layers_out_reg <= layers_out_reg + COUNT_ONE;
        end
        if (group_killed) begin
          group_drop_reg <= 1'b1;
        end
        if (done_reg || (group_drop_reg && drained)) begin
          group_live_reg <= 1'b0;
        end
      end

      case ({
        take, issue_pop
      })
        2'b10:   reserved_reg <= reserved_reg + COUNT_ONE;
        2'b01:   reserved_reg <= reserved_reg - COUNT_ONE;
        default: reserved_reg <= reserved_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      group_slot_reg <= prm_req_slot;
      group_ctx_reg  <= prm_req_ctx;
      group_llrs_reg <= prm_req_llrs;
    end
  end

  // Register the request
  reg        [                  FRONT_STAGES:0] front_valid_reg;
  reg        [ROW_INDEX_W*(FRONT_STAGES+1)-1:0] front_layer_reg;
  reg        [                        DD_W-1:0] request_dd_reg;
  reg signed [                     SHIFT_W-1:0] request_shift_reg;
  reg        [                `HMD_D_REG_W-1:0] request_reg_reg;
  reg        [                        DD_W-1:0] dd_delay_reg;

  always @(posedge clk) begin
    if (take) begin
      request_dd_reg    <= prm_req_dd;
      request_reg_reg   <= prm_req_reg;
      request_shift_reg <= {prm_req_f[F_W-1], prm_req_f, 1'b0} - SHIFT_BIAS;
    end
    dd_delay_reg <= request_dd_reg;
  end

  // Compute s2 = usat32(rnd(reg, 2f - 16))
  wire [S2_W-1:0] s2;
  wire            s2_saturated;

  hmd_round_sat #(
      .IN_WIDTH   (S2_IN_W),
      .SHIFT_WIDTH(SHIFT_W),
      .MAX_LEFT   (S2_W),
      .OUT_WIDTH  (S2_W),
      .OUT_SIGNED (0),
      .SYMMETRIC  (0)
  ) u_s2 (
      .clk      (clk),
      .value    ({1'b0, request_reg_reg}),
      .shift    (request_shift_reg),
      .result   (s2),
      .saturated(s2_saturated)
  );

  // Compute eta = min(2^24, rnd(s2 * dd, 24))
  wire signed [NOISE_PRODUCT_W-1:0] noise_product;
  wire        [      ETA_TOP_W-1:0] eta_top;
  wire        [        ETA_TOP_W:0] eta_round;
  reg         [          ONE_W-1:0] eta_reg;

  hmd_demap_mul #(
      .A_WIDTH(NOISE_A_W),
      .B_WIDTH(NOISE_B_W),
      .CHUNKS (6)
  ) u_noise (
      .clk(clk),
      .a  ({1'b0, s2}),
      .b  ({1'b0, dd_delay_reg}),
      .p  (noise_product)
  );

  assign eta_top   = noise_product[ROUND_LSB+:ETA_TOP_W];
  assign eta_round = {1'b0, eta_top} + 1'b1;

  always @(posedge clk) begin
    if (eta_round[ETA_TOP_W:1] >= {{(ETA_TOP_W - ONE_W) {1'b0}}, ONE}) begin
      eta_reg <= ONE;
    end else begin
      eta_reg <= eta_round[ONE_W:1];
    end
  end

  // Compute mu = 1 - eta
  // The gain sent to the reciprocal is at least one LSB.
  reg [ONE_W-1:0] mu_reg;
  reg [ONE_W-1:0] mu_clamped_reg;
  reg [ONE_W-1:0] eta_delay_reg;

  // Give the square its own copy of mu
  // mu_reg alone would drive every partial product of both multipliers and
  // miss the clock by its fanout. The keep stops synthesis from merging the
  // copy back into mu_reg.
  (* keep *)
  reg [ONE_W-1:0] mu_square_reg;

  always @(posedge clk) begin
    mu_reg         <= ONE - eta_reg;
    mu_square_reg  <= ONE - eta_reg;
    mu_clamped_reg <= (eta_reg == ONE) ? {{(ONE_W - 1) {1'b0}}, 1'b1} : ONE - eta_reg;
    eta_delay_reg  <= eta_reg;
  end

  // Compute nu2 = max(1, rnd(mu * eta, 24)) and c1 = rnd(mu * mu, 24)
  wire signed [MU_PRODUCT_W-1:0] variance_product;
  wire signed [MU_PRODUCT_W-1:0] square_product;
  reg         [     2*ONE_W-1:0] mu_clamped_delay_reg;
  wire        [         ONE_W:0] nu2_round;
  wire        [      C1_TOP_W:0] c1_round;
  wire        [       NU2_W-1:0] nu2;

  hmd_demap_mul #(
      .A_WIDTH(MU_IN_W),
      .B_WIDTH(MU_IN_W),
      .CHUNKS (2)
  ) u_variance (
      .clk(clk),
      .a  ({1'b0, mu_reg}),
      .b  ({1'b0, eta_delay_reg}),
      .p  (variance_product)
  );

  hmd_demap_mul #(
      .A_WIDTH(MU_IN_W),
      .B_WIDTH(MU_IN_W),
      .CHUNKS (2)
  ) u_square (
      .clk(clk),
      .a  ({1'b0, mu_square_reg}),
      .b  ({1'b0, mu_square_reg}),
      .p  (square_product)
  );

  always @(posedge clk) begin
    mu_clamped_delay_reg <= {mu_clamped_delay_reg[ONE_W-1:0], mu_clamped_reg};
  end

  assign nu2_round = {1'b0, variance_product[ROUND_LSB+:ONE_W]} + 1'b1;
  assign c1_round  = {1'b0, square_product[ROUND_LSB+:C1_TOP_W]} + 1'b1;
  assign nu2       = (nu2_round[NU2_W:1] == {NU2_W{1'b0}}) ? {{(NU2_W - 1) {1'b0}}, 1'b1} : nu2_round[NU2_W:1];

  // Carry valid and layer along
  always @(posedge clk) begin
    if (!rst_n) begin
      front_valid_reg <= {(FRONT_STAGES + 1) {1'b0}};
    end else begin
      front_valid_reg <= {front_valid_reg[FRONT_STAGES-1:0], take};
    end
  end

  always @(posedge clk) begin
    front_layer_reg <= {front_layer_reg[ROW_INDEX_W*FRONT_STAGES-1:0], prm_req_layer};
  end

  // Queue the requests
  // reserved_reg counts every layer from its acceptance until it leaves the
  // FIFO, so the FIFO always has room when the front pipeline delivers.
  wire                   request_push;
  wire                   fifo_in_ready;
  wire                   fifo_valid;
  wire [  REQUEST_W-1:0] fifo_data;
  wire [    LEVEL_W-1:0] fifo_level;
  wire [ROW_INDEX_W-1:0] issue_layer;
  wire [      ONE_W-1:0] issue_gain;
  wire [      NU2_W-1:0] issue_noise;
  wire [      ONE_W-1:0] issue_c1;

  assign request_push = front_valid_reg[FRONT_STAGES];

  hmd_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(REQUEST_W)
  ) u_requests (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(request_push),
      .s_ready(fifo_in_ready),
      .s_data({
        front_layer_reg[ROW_INDEX_W*FRONT_STAGES+:ROW_INDEX_W],
        mu_clamped_delay_reg[ONE_W+:ONE_W],
        nu2,
        c1_round[ONE_W:1]
      }),
      .m_valid(fifo_valid),
      .m_ready(issue_pop),
      .m_data(fifo_data),
      .level(fifo_level)
  );

  assign {issue_layer, issue_gain, issue_noise, issue_c1} = fifo_data;

  // Issue 1/muc and 1/nu2 together
  // The shared unit takes 1/muc, and a unit of the step's own takes 1/nu2 in
  // the same cycle. The shared unit can hold a request behind hmd_chol, so the
  // own unit sees the same Cholesky requests on its first port and holds its
  // request in step. Both have the same latency, so the two results of a
  // layer come back together.
  wire                       issue;
  wire                       noise_rsp_valid;
  wire [ `HMD_RCP_TAG_W-1:0] noise_tag;
  wire [ `HMD_RCP_EXP_W-1:0] noise_exp;
  wire [`HMD_RCP_MANT_W-1:0] noise_recip;
  wire                       noise_ready;
  wire                       noise_chol_ready;
  wire                       noise_chol_valid;
  wire [`HMD_RCP_MANT_W-1:0] noise_isqrt;
  wire                       noise_zero;

  assign issue = fifo_valid && demap_req_ready;
  assign demap_req_valid = fifo_valid;
  assign demap_req_value = {{(RCP_IN_W - ONE_W) {1'b0}}, issue_gain};
  assign demap_req_tag = {{(RCP_TAG_W - ROW_INDEX_W) {1'b0}}, issue_layer};
  assign issue_pop = issue;

  hmd_recip u_noise_recip (
      .clk            (clk),
      .rst_n          (rst_n),
      .chol_req_valid (chol_req_valid),
      .chol_req_ready (noise_chol_ready),
      .chol_req_value ({`HMD_RCP_IN_W{1'b0}}),
      .chol_req_tag   ({`HMD_RCP_TAG_W{1'b0}}),
      .demap_req_valid(fifo_valid),
      .demap_req_ready(noise_ready),
      .demap_req_value({{(RCP_IN_W - NU2_W) {1'b0}}, issue_noise}),
      .demap_req_tag  ({{(RCP_TAG_W - ROW_INDEX_W) {1'b0}}, issue_layer}),
      .chol_rsp_valid (noise_chol_valid),
      .demap_rsp_valid(noise_rsp_valid),
      .rsp_tag        (noise_tag),
      .rsp_exp        (noise_exp),
      .rsp_recip      (noise_recip),
      .rsp_isqrt      (noise_isqrt),
      .rsp_zero       (noise_zero)
  );

  // Keep c1 by layer until its results are back
  reg  [LAYERS*ONE_W-1:0] c1_table;

  wire [ ROW_INDEX_W-1:0] response_layer;

  assign response_layer = rsp_tag[ROW_INDEX_W-1:0];

  always @(posedge clk) begin
    if (issue) begin
      c1_table[issue_layer*ONE_W+:ONE_W] <= issue_c1;
    end
  end

  // Compute c2 = rnd(c1 * mn, 22)
  reg         [         ONE_W-1:0] c1_launch_reg;
  reg         [        MANT_W-1:0] mn_launch_reg;
  wire signed [GAIN_PRODUCT_W-1:0] gain_product;
  wire        [          C2_W+1:0] c2_round;
  reg         [          C2_W-1:0] c2_reg;

  always @(posedge clk) begin
    c1_launch_reg <= c1_table[response_layer*ONE_W+:ONE_W];
    mn_launch_reg <= noise_recip;
  end

  hmd_demap_mul #(
      .A_WIDTH(GAIN_A_W),
      .B_WIDTH(GAIN_B_W),
      .CHUNKS (3)
  ) u_gain (
      .clk(clk),
      .a  ({1'b0, c1_launch_reg}),
      .b  ({1'b0, mn_launch_reg}),
      .p  (gain_product)
  );

  assign c2_round = {1'b0, gain_product[GAIN_LSB+:C2_W+1]} + 1'b1;

  always @(posedge clk) begin
    c2_reg <= c2_round[C2_W:1];
  end

  // Compute c3 = c2 * LLRS
  wire signed [SCALE_PRODUCT_W-1:0] scale_product;
  wire        [           C3_W-1:0] c3;
  reg         [           C3_W-1:0] c3_reg;
  reg         [           CE_W-1:0] ce_reg;
  reg         [   BIT_LENGTH_W-1:0] bit_length;

  hmd_demap_mul #(
      .A_WIDTH(SCALE_A_W),
      .B_WIDTH(SCALE_B_W),
      .CHUNKS (3)
  ) u_scale (
      .clk(clk),
      .a  ({1'b0, c2_reg}),
      .b  ({1'b0, group_llrs_reg}),
      .p  (scale_product)
  );

  assign c3 = scale_product[C3_W-1:0];

  // Compute ce = max(0, bitlen(c3) - 16)
  always @(*) begin : b_bit_length
    integer index;

    bit_length = {BIT_LENGTH_W{1'b0}};
    for (index = 0; index < C3_W; index = index + 1) begin
      if (c3[index]) begin
        bit_length = index[BIT_LENGTH_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    c3_reg <= c3;
    ce_reg <= (bit_length > CM_LENGTH) ? bit_length[CE_W-1:0] - CM_LENGTH[CE_W-1:0] : {CE_W{1'b0}};
  end

  // Compute cm = min(2^16 - 1, rnd(c3, ce)) and cs = 32 + 2kn - ce
  wire [              C3_W-1:0] cm_shifted;
  wire [              CM_W+1:0] cm_round;
  reg  [              CM_W-1:0] cm_reg;
  reg  [              CS_W-1:0] cs_reg;

  // Carry side values along
  reg  [BACK_STAGES*SIDE_W-1:0] side_reg;
  reg  [       BACK_STAGES-1:0] back_valid_reg;

  wire [       ROW_INDEX_W-1:0] side_layer;
  wire [             EXP_W-1:0] side_kn;
  wire [             EXP_W-1:0] side_kg;
  wire [            MANT_W-1:0] side_mg;

  assign {side_layer, side_kn, side_kg, side_mg} = side_reg[(BACK_STAGES-2)*SIDE_W+:SIDE_W];

  assign cm_shifted = c3_reg >> (ce_reg - CE_ONE);
  assign cm_round = {1'b0, cm_shifted[CM_W:0]} + 1'b1;

  always @(posedge clk) begin
    if (ce_reg == {CE_W{1'b0}}) begin
      cm_reg <= c3_reg[CM_W-1:0];
    end else if (cm_round[CM_W+1]) begin
      cm_reg <= {CM_W{1'b1}};
    end else begin
      cm_reg <= cm_round[CM_W:1];
    end
    cs_reg <= CS_BIAS + {side_kn, 1'b0} - {1'b0, ce_reg};
  end

  always @(posedge clk) begin
    side_reg <= {side_reg[(BACK_STAGES-1)*SIDE_W-1:0], response_layer, noise_exp, rsp_exp, rsp_recip};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      back_valid_reg <= {BACK_STAGES{1'b0}};
    end else begin
      back_valid_reg <= {back_valid_reg[BACK_STAGES-2:0], demap_rsp_valid};
    end
  end

  // Write the slot
  wire [ROW_INDEX_W-1:0] write_layer;
  wire [EXP_W-1:0] write_kg;
  wire [MANT_W-1:0] write_mg;
  wire [EXP_W-1:0] write_kn;

  assign write_valid = back_valid_reg[BACK_STAGES-1];
  assign {write_layer, write_kn, write_kg, write_mg} = side_reg[(BACK_STAGES-1)*SIDE_W+:SIDE_W];

  assign prm_we = write_valid && !group_drop_reg && !group_killed;
  assign prm_slot = group_slot_reg;
  assign prm_layer = write_layer;
  assign prm_data = {cs_reg, cm_reg, write_kg, write_mg};
  assign prm_done = done_reg && !group_killed;

  // Hold the context while a group is in the step, dropped ones included,
  // because their results are still draining towards the slot.
  assign prm_busy_ctx = {{(`HMD_NUM_CTX - 1) {1'b0}}, group_live_reg} << group_ctx_reg;

  wire unused_request;
  // Bits below the rounding point do not reach any result
  assign unused_request = ^{
    fifo_in_ready,
    s2_saturated,
    fifo_level,
    noise_product[ROUND_LSB-1:0],
    noise_product[NOISE_PRODUCT_W-1:ROUND_LSB+ETA_TOP_W],
    eta_round[0],
    variance_product[ROUND_LSB-1:0],
    variance_product[MU_PRODUCT_W-1:ROUND_LSB+ONE_W],
    nu2_round[ONE_W],
    nu2_round[0],
    square_product[ROUND_LSB-1:0],
    square_product[MU_PRODUCT_W-1:ROUND_LSB+C1_TOP_W],
    c1_round[C1_TOP_W:ONE_W+1],
    c1_round[0],
    gain_product[GAIN_LSB-1:0],
    gain_product[GAIN_PRODUCT_W-1:GAIN_LSB+C2_W+1],
    c2_round[C2_W+1],
    c2_round[0],
    scale_product[SCALE_PRODUCT_W-1:C3_W],
    cm_shifted[C3_W-1:CM_W+1],
    cm_round[0],
    side_layer,
    side_kg,
    side_mg,
    write_kn,
    rsp_tag[RCP_TAG_W-1:ROW_INDEX_W],
    noise_rsp_valid,
    noise_tag,
    noise_ready,
    noise_chol_ready,
    noise_chol_valid,
    noise_isqrt,
    noise_zero
  };

endmodule
