// Reciprocal and inverse square root

`include "hmd_defs.vh"

module hmd_recip (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       chol_req_valid,
    output wire                       chol_req_ready,
    input  wire [  `HMD_RCP_IN_W-1:0] chol_req_value,
    input  wire [ `HMD_RCP_TAG_W-1:0] chol_req_tag,
    input  wire                       demap_req_valid,
    output wire                       demap_req_ready,
    input  wire [  `HMD_RCP_IN_W-1:0] demap_req_value,
    input  wire [ `HMD_RCP_TAG_W-1:0] demap_req_tag,
    output wire                       chol_rsp_valid,
    output wire                       demap_rsp_valid,
    output wire [ `HMD_RCP_TAG_W-1:0] rsp_tag,
    output wire [ `HMD_RCP_EXP_W-1:0] rsp_exp,
    output wire [`HMD_RCP_MANT_W-1:0] rsp_recip,
    output wire [`HMD_RCP_MANT_W-1:0] rsp_isqrt,
    output wire                       rsp_zero
);

  `include "hmd_recip_table.vh"

  localparam IN_W = `HMD_RCP_IN_W;
  localparam TAG_W = `HMD_RCP_TAG_W;
  localparam EXP_W = `HMD_RCP_EXP_W;
  localparam MANT_W = `HMD_RCP_MANT_W;

  // Pipeline stages, numbered by the register that closes each one
  localparam LATENCY = 9;
  localparam STAGE_REQUEST = 1;
  localparam STAGE_FINE = 3;
  localparam STAGE_OFFSET = 4;
  localparam STAGE_LINEAR = 6;

  // Normalized input xi at F=22 and its offset from the expansion point
  localparam XI_W = 24;
  localparam HALF_SHIFT_W = 4;
  localparam COARSE_SHIFT = IN_W / 2;
  localparam FINE_SHIFT = 2;
  localparam SEG_W = 5;
  localparam BREAK_LSB = 13;
  localparam X0_LSB = 12;
  localparam OFFSET_W = 20;
  localparam OFFSET_TOP_W = XI_W - X0_LSB + 1;

  // Horner datapath
  // Each product is formed as three partial products over 7-bit slices of
  // the offset, which are summed in the next stage together with the
  // coefficient.
  localparam COEF_W = SEG_COEF_W;
  localparam SLICE_W = 7;
  localparam SLICE_TOP_W = OFFSET_W - 2 * SLICE_W;
  localparam PART_W = COEF_W + SLICE_W + 1;
  localparam PART_TOP_W = COEF_W + SLICE_TOP_W;
  localparam PRODUCT_W = COEF_W + OFFSET_W;
  localparam SUM_W = PRODUCT_W + 2;
  localparam ROUND_SHIFT = 21;
  localparam LINEAR_LSB = 22;
  localparam QUOTIENT_LSB = 24;
  localparam QUOTIENT_W = SUM_W - QUOTIENT_LSB;
  localparam TOP_PAD = SUM_W - PART_TOP_W - 2 * SLICE_W;
  localparam MIDDLE_PAD = SUM_W - PART_W - SLICE_W;
  localparam LOW_PAD = SUM_W - PART_W;
  localparam [COEF_W-1:0] C0_ROUND = 2;
  localparam [MANT_W-1:0] MANT_MAX = {MANT_W{1'b1}};

  // Sideband
  localparam SIDE_W = TAG_W + 1;
  localparam SIDE_STAGES = LATENCY - STAGE_REQUEST;
  localparam RESULT_W = EXP_W + 1;
  localparam RESULT_STAGES = LATENCY - STAGE_FINE;
  localparam OFFSET_STAGES = STAGE_LINEAR - STAGE_OFFSET;

  genvar fn;
  genvar index;

  // Arbitration
  // hmd_chol is always accepted. A demap request that meets one waits in the
  // hold register and goes in at the next cycle without one. The demap ready
  // comes from the hold register alone, so that it does not depend on
  // chol_req_valid.
  wire              demap_issue;
  wire              request_accept;
  wire [  IN_W-1:0] request_value;
  wire [SIDE_W-1:0] request_side;
  wire [  IN_W-1:0] demap_value;
  wire [ TAG_W-1:0] demap_tag;

  reg               hold_valid_reg;
  reg  [  IN_W-1:0] hold_value_reg;
  reg  [ TAG_W-1:0] hold_tag_reg;
  reg  [  IN_W-1:0] request_value_reg;

  assign chol_req_ready  = 1'b1;
  assign demap_req_ready = !hold_valid_reg;
  assign demap_issue     = !chol_req_valid && (hold_valid_reg || demap_req_valid);
  assign demap_value     = hold_valid_reg ? hold_value_reg : demap_req_value;
  assign demap_tag       = hold_valid_reg ? hold_tag_reg : demap_req_tag;
  assign request_accept  = chol_req_valid || demap_issue;
  assign request_value   = chol_req_valid ? chol_req_value : demap_value;
  assign request_side    = chol_req_valid ? {1'b0, chol_req_tag} : {1'b1, demap_tag};

  // Hold a demap request behind hmd_chol
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= chol_req_valid && (hold_valid_reg || demap_req_valid);
    end
  end

  always @(posedge clk) begin
    if (!hold_valid_reg) begin
      hold_value_reg <= demap_req_value;
      hold_tag_reg   <= demap_req_tag;
    end
  end

  always @(posedge clk) begin
    request_value_reg <= request_value;
  end

  // Valid and sideband pipelines
  // The client bit and tag travel from the request register, the exponent
  // and zero flag from the fine normalization.
  wire [RESULT_W-1:0] fine_result;

  reg [SIDE_STAGES-1:0] valid_pipe_reg;
  reg [SIDE_STAGES*SIDE_W-1:0] side_pipe_reg;
  reg [RESULT_STAGES*RESULT_W-1:0] result_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {SIDE_STAGES{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[SIDE_STAGES-2:0], request_accept};
    end
  end

  always @(posedge clk) begin
    side_pipe_reg   <= {side_pipe_reg[(SIDE_STAGES-1)*SIDE_W-1:0], request_side};
    result_pipe_reg <= {result_pipe_reg[(RESULT_STAGES-1)*RESULT_W-1:0], fine_result};
  end

  // Coarse normalization
  // Shift left by 16, 8, 4 and 2 while the top bits are zero. The shift
  // stays even and the leading one lands in bit 31 or 30.
  wire [        IN_W-1:0] coarse_stage          [0:HALF_SHIFT_W];
  wire [        IN_W-1:0] coarse_value;
  wire [HALF_SHIFT_W-1:0] coarse_half_shift;

  reg  [        IN_W-1:0] coarse_value_reg;
  reg  [HALF_SHIFT_W-1:0] coarse_half_shift_reg;
  reg                     coarse_zero_reg;

  assign coarse_stage[0] = request_value_reg;

  generate
    for (index = 0; index < HALF_SHIFT_W; index = index + 1) begin : g_coarse
      localparam SHIFT = COARSE_SHIFT >> index;

      wire top_zero;

      assign top_zero = (coarse_stage[index][IN_W-1-:SHIFT] == {SHIFT{1'b0}});
      assign coarse_half_shift[HALF_SHIFT_W-1-index] = top_zero;
      assign coarse_stage[index+1] = top_zero ? {coarse_stage[index][IN_W-SHIFT-1:0], {SHIFT{1'b0}}} :
          coarse_stage[index];
    end
  endgenerate

  assign coarse_value = coarse_stage[HALF_SHIFT_W];

  always @(posedge clk) begin
    coarse_value_reg      <= coarse_value;
    coarse_half_shift_reg <= coarse_half_shift;
    coarse_zero_reg       <= (request_value_reg == {IN_W{1'b0}});
  end

  // Fine normalization
  // Shift by 2 more when x is below 0.5 or exactly 0.5. The second case
  // turns x = 0.5 into x = 2 with the next lower exponent.
  wire                      fine_extra;
  wire [          XI_W-1:0] fine_xi;
  wire [XI_W-BREAK_LSB-1:0] fine_xi_top;
  wire [         EXP_W-1:0] fine_exp;
  wire [     SEG_COUNT-2:0] fine_above;

  reg  [          XI_W-1:0] fine_xi_reg;
  reg  [     SEG_COUNT-2:0] fine_above_reg;

  assign fine_extra = !coarse_value_reg[IN_W-1] || (coarse_value_reg[IN_W-2:0] == {(IN_W - 1) {1'b0}});
  assign fine_xi = fine_extra ? coarse_value_reg[IN_W-1-:XI_W] :
      {{FINE_SHIFT{1'b0}}, coarse_value_reg[IN_W-1-:XI_W-FINE_SHIFT]};
  assign fine_exp = COARSE_SHIFT[EXP_W-1:0] - {{(EXP_W - HALF_SHIFT_W) {1'b0}}, coarse_half_shift_reg} -
      {{(EXP_W - 1) {1'b0}}, fine_extra};
  assign fine_result = {coarse_zero_reg, fine_exp};
  assign fine_xi_top = fine_xi[XI_W-1:BREAK_LSB];

  // Compare with the breakpoints
  // Every breakpoint is a multiple of 2^13, so only the top bits of xi take
  // part. The result is a thermometer code.
  generate
    for (index = 0; index < SEG_COUNT - 1; index = index + 1) begin : g_break
      assign fine_above[index] = (fine_xi_top >= SEG_BREAK[index*SEG_BREAK_W+:SEG_BREAK_W]);
    end
  endgenerate

  always @(posedge clk) begin
    fine_xi_reg    <= fine_xi;
    fine_above_reg <= fine_above;
  end

  // Segment and offset
  // Every expansion point is a multiple of 2^12, so the subtract covers the
  // top bits only.
  reg     [       SEG_W-1:0] segment;
  wire    [    SEG_X0_W-1:0] segment_x0;
  wire    [OFFSET_TOP_W-1:0] offset_top;
  wire    [    OFFSET_W-1:0] offset;

  reg     [    OFFSET_W-1:0] offset_reg;
  reg     [       SEG_W-1:0] offset_segment_reg;

  integer                    break_index;

  always @(*) begin
    segment = {SEG_W{1'b0}};
    for (break_index = 0; break_index < SEG_COUNT - 1; break_index = break_index + 1) begin
      if (fine_above_reg[break_index]) begin
        segment = break_index[SEG_W-1:0] + 1'b1;
      end
    end
  end

  assign segment_x0 = SEG_X0[segment*SEG_X0_W+:SEG_X0_W];
  assign offset_top = {1'b0, fine_xi_reg[XI_W-1:X0_LSB]} - {2'b00, segment_x0};
  assign offset     = {offset_top[OFFSET_W-X0_LSB-1:0], fine_xi_reg[X0_LSB-1:0]};

  always @(posedge clk) begin
    offset_reg         <= offset;
    offset_segment_reg <= segment;
  end

  // The offset is below 2^19 in magnitude
  wire unused_offset_bits;

  assign unused_offset_bits = &{1'b0, offset_top[OFFSET_TOP_W-1:OFFSET_W-X0_LSB]};

  // Offset and segment delay lines
  // The offset feeds the second multiply and the segment selects c0, both
  // two stages on.
  reg  [OFFSET_STAGES*OFFSET_W-1:0] offset_pipe_reg;
  reg  [   OFFSET_STAGES*SEG_W-1:0] segment_pipe_reg;

  wire [              OFFSET_W-1:0] linear_offset;
  wire [                 SEG_W-1:0] linear_segment;

  always @(posedge clk) begin
    offset_pipe_reg  <= {offset_pipe_reg[(OFFSET_STAGES-1)*OFFSET_W-1:0], offset_reg};
    segment_pipe_reg <= {segment_pipe_reg[(OFFSET_STAGES-1)*SEG_W-1:0], offset_segment_reg};
  end

  assign linear_offset  = offset_pipe_reg[(OFFSET_STAGES-1)*OFFSET_W+:OFFSET_W];
  assign linear_segment = segment_pipe_reg[(OFFSET_STAGES-1)*SEG_W+:SEG_W];

  // Output sideband
  wire [SIDE_W-1:0] last_side;
  wire [RESULT_W-1:0] last_result;

  reg chol_rsp_valid_reg;
  reg demap_rsp_valid_reg;
  reg [TAG_W-1:0] rsp_tag_reg;
  reg [EXP_W-1:0] rsp_exp_reg;
  reg rsp_zero_reg;

  assign last_side   = side_pipe_reg[(SIDE_STAGES-1)*SIDE_W+:SIDE_W];
  assign last_result = result_pipe_reg[(RESULT_STAGES-1)*RESULT_W+:RESULT_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      chol_rsp_valid_reg  <= 1'b0;
      demap_rsp_valid_reg <= 1'b0;
    end else begin
      chol_rsp_valid_reg  <= valid_pipe_reg[SIDE_STAGES-1] && !last_side[TAG_W];
      demap_rsp_valid_reg <= valid_pipe_reg[SIDE_STAGES-1] && last_side[TAG_W];
    end
  end

  always @(posedge clk) begin
    rsp_tag_reg  <= last_side[TAG_W-1:0];
    rsp_zero_reg <= last_result[EXP_W];
    rsp_exp_reg  <= last_result[EXP_W] ? {EXP_W{1'b0}} : last_result[EXP_W-1:0];
  end

  // Horner evaluation, one lane per function
  //   u = c1 + rnd(c2 * t, 22)
  //   mantissa = usat24(rnd(c0 + rnd(u * t, 22), 2))
  // Both roundings fold into the sums that close the multiplies. The first
  // adds c1 * 2^22 + 2^21 and keeps bits 22 and up. The second adds
  // (c0 + 2) * 2^22 + 2^21 and keeps bits 24 and up, which is exact because
  // floor(floor(a / 2^22) / 4) = floor(a / 2^24).
  wire [MANT_W-1:0] mantissa[0:1];

  function [SUM_W-1:0] slice_sum;
    input [PART_TOP_W-1:0] top;
    input [PART_W-1:0] middle;
    input [PART_W-1:0] low;
    input [COEF_W-1:0] coefficient;
    begin
      slice_sum = {{TOP_PAD{top[PART_TOP_W-1]}}, top, {(2 * SLICE_W) {1'b0}}}
          + {{MIDDLE_PAD{middle[PART_W-1]}}, middle, {SLICE_W{1'b0}}}
          + {{LOW_PAD{low[PART_W-1]}}, low}
          + {coefficient, 1'b1, {ROUND_SHIFT{1'b0}}};
    end
  endfunction

  generate
    for (fn = 0; fn < 2; fn = fn + 1) begin : g_function
      localparam [SEG_COUNT*COEF_W-1:0] C0 = (fn == 0) ? RECIP_C0 : ISQRT_C0;
      localparam [SEG_COUNT*COEF_W-1:0] C1 = (fn == 0) ? RECIP_C1 : ISQRT_C1;
      localparam [SEG_COUNT*COEF_W-1:0] C2 = (fn == 0) ? RECIP_C2 : ISQRT_C2;

      wire       [SEG_COUNT*COEF_W-1:0] c0_round_table;
      wire       [           SUM_W-1:0] linear_sum;
      wire       [           SUM_W-1:0] quotient_sum;

      reg signed [          COEF_W-1:0] c2_reg;
      reg signed [          PART_W-1:0] mul1_low_reg;
      reg signed [          PART_W-1:0] mul1_middle_reg;
      reg signed [      PART_TOP_W-1:0] mul1_top_reg;
      reg        [          COEF_W-1:0] c1_reg;
      reg signed [          COEF_W-1:0] linear_reg;
      reg signed [          PART_W-1:0] mul2_low_reg;
      reg signed [          PART_W-1:0] mul2_middle_reg;
      reg signed [      PART_TOP_W-1:0] mul2_top_reg;
      reg        [          COEF_W-1:0] c0_round_reg;
      reg        [      QUOTIENT_W-1:0] quotient_reg;
      reg        [          MANT_W-1:0] mantissa_reg;

      for (index = 0; index < SEG_COUNT; index = index + 1) begin : g_round
        assign c0_round_table[index*COEF_W+:COEF_W] = C0[index*COEF_W+:COEF_W] + C0_ROUND;
      end

      // Look up c2
      always @(posedge clk) begin
        c2_reg <= C2[segment*COEF_W+:COEF_W];
      end

      // Multiply c2 by the offset slices
      always @(posedge clk) begin
        mul1_low_reg    <= c2_reg * $signed({1'b0, offset_reg[SLICE_W-1:0]});
        mul1_middle_reg <= c2_reg * $signed({1'b0, offset_reg[2*SLICE_W-1:SLICE_W]});
        mul1_top_reg    <= c2_reg * $signed(offset_reg[OFFSET_W-1:2*SLICE_W]);
        c1_reg          <= C1[offset_segment_reg*COEF_W+:COEF_W];
      end

      // Sum the slices and add c1
      assign linear_sum = slice_sum(mul1_top_reg, mul1_middle_reg, mul1_low_reg, c1_reg);

      always @(posedge clk) begin
        linear_reg <= linear_sum[SUM_W-1:LINEAR_LSB];
      end

      // Multiply the linear term by the offset slices
      always @(posedge clk) begin
        mul2_low_reg    <= linear_reg * $signed({1'b0, linear_offset[SLICE_W-1:0]});
        mul2_middle_reg <= linear_reg * $signed({1'b0, linear_offset[2*SLICE_W-1:SLICE_W]});
        mul2_top_reg    <= linear_reg * $signed(linear_offset[OFFSET_W-1:2*SLICE_W]);
        c0_round_reg    <= c0_round_table[linear_segment*COEF_W+:COEF_W];
      end

      // Sum the slices and add c0
      assign quotient_sum = slice_sum(mul2_top_reg, mul2_middle_reg, mul2_low_reg, c0_round_reg);

      always @(posedge clk) begin
        quotient_reg <= quotient_sum[SUM_W-1:QUOTIENT_LSB];
      end

      // Saturate
      always @(posedge clk) begin
        if (last_result[EXP_W]) begin
          mantissa_reg <= MANT_MAX;
        end else if (quotient_reg[QUOTIENT_W-1]) begin
          mantissa_reg <= {MANT_W{1'b0}};
        end else if (quotient_reg[QUOTIENT_W-2:MANT_W] != {(QUOTIENT_W - 1 - MANT_W) {1'b0}}) begin
          mantissa_reg <= MANT_MAX;
        end else begin
          mantissa_reg <= quotient_reg[MANT_W-1:0];
        end
      end

      assign mantissa[fn] = mantissa_reg;

      // Bits below the rounding point
      wire unused_sum_bits;

      assign unused_sum_bits = &{1'b0, linear_sum[LINEAR_LSB-1:0], quotient_sum[QUOTIENT_LSB-1:0]};
    end
  endgenerate

  assign chol_rsp_valid  = chol_rsp_valid_reg;
  assign demap_rsp_valid = demap_rsp_valid_reg;
  assign rsp_tag         = rsp_tag_reg;
  assign rsp_exp         = rsp_exp_reg;
  assign rsp_recip       = mantissa[0];
  assign rsp_isqrt       = mantissa[1];
  assign rsp_zero        = rsp_zero_reg;

endmodule
