// Factorization row partial sums and ar values

`include "hmd_defs.vh"

module hmd_chol_rows #(
    parameter NUM_LAYERS = 16,
    parameter SUM_W = 48,
    parameter PART_W = 42,
    parameter AR_SHIFT = 12,
    parameter ROW_INDEX_W = 4,
    // Derived, leave at default
    parameter SLOTS = NUM_LAYERS / 2,
    parameter X_W = `HMD_WORK_W,
    parameter X_SUM_W = `HMD_CHOL_W + X_W + 3
) (
    input  wire                         clk,
    input  wire                         take,
    input  wire [ NUM_LAYERS*2*X_W-1:0] take_ar,
    // Array results, one lane per row of a pass
    input  wire                         result_valid,
    input  wire                         result_pass,
    input  wire [    SLOTS*2*SUM_W-1:0] result_sum,
    // Terms of the next column from the last-term lanes
    input  wire                         ar_event,
    input  wire                         ar_pass,
    input  wire [      ROW_INDEX_W-1:0] next_col,
    input  wire [    SLOTS*X_SUM_W-1:0] x_re,
    input  wire [    SLOTS*X_SUM_W-1:0] x_im,
    // K-best loads of the whole column
    input  wire                         kb_load,
    input  wire                         kb_pass,
    output wire [NUM_LAYERS*PART_W-1:0] part_re,
    output wire [NUM_LAYERS*PART_W-1:0] part_im,
    output wire [   NUM_LAYERS*X_W-1:0] ar_re,
    output wire [   NUM_LAYERS*X_W-1:0] ar_im
);

  localparam ROUND_W = X_SUM_W - AR_SHIFT;
  localparam KB_ROUND_W = PART_W + 1 - AR_SHIFT;
  localparam [PART_W:0] KB_AR_BIAS = 'h800;

  genvar row;
  genvar lane;

  generate
    for (row = 0; row < NUM_LAYERS; row = row + 1) begin : g_row
      localparam LANE = row % SLOTS;
      localparam PASS_ID = (row >= SLOTS) ? 1 : 0;
      localparam [0:0] PASS = PASS_ID;
      localparam [ROW_INDEX_W-1:0] ROW_ID = row;

      wire signed [SUM_W-1:0] sum_re;
      wire signed [SUM_W-1:0] sum_im;
      wire signed [SUM_W-1:0] neg_re;
      wire signed [SUM_W-1:0] neg_im;
      wire signed [X_W-1:0] round_re;
      wire signed [X_W-1:0] round_im;

      reg signed [PART_W-1:0] part_re_reg;
      reg signed [PART_W-1:0] part_im_reg;
      reg signed [X_W-1:0] ar_re_reg;
      reg signed [X_W-1:0] ar_im_reg;

      assign sum_re = result_sum[LANE*2*SUM_W+:SUM_W];
      assign sum_im = result_sum[LANE*2*SUM_W+SUM_W+:SUM_W];
      assign neg_re = -sum_re;
      assign neg_im = -sum_im;

      always @(posedge clk) begin
        if (result_valid && (result_pass == PASS)) begin
          part_re_reg <= neg_re[PART_W-1:0];
          part_im_reg <= neg_im[PART_W-1:0];
        end
      end

      // ar = sat24(rnd(a, 12)), kept for rows below the next pivot
      hmd_chol_sat #(
          .IN_W (ROUND_W),
          .OUT_W(X_W)
      ) u_round_re (
          .value (x_re[LANE*X_SUM_W+AR_SHIFT+:ROUND_W]),
          .result(round_re)
      );

      hmd_chol_sat #(
          .IN_W (ROUND_W),
          .OUT_W(X_W)
      ) u_round_im (
          .value (x_im[LANE*X_SUM_W+AR_SHIFT+:ROUND_W]),
          .result(round_im)
      );

      // ar = sat24(rnd(P, 12)) of a K-best read, which holds every term
      wire [PART_W:0] kb_biased_re;
      wire [PART_W:0] kb_biased_im;
      wire signed [X_W-1:0] kb_round_re;
      wire signed [X_W-1:0] kb_round_im;

      assign kb_biased_re = {part_re_reg[PART_W-1], part_re_reg} + KB_AR_BIAS;
      assign kb_biased_im = {part_im_reg[PART_W-1], part_im_reg} + KB_AR_BIAS;

      hmd_chol_sat #(
          .IN_W (KB_ROUND_W),
          .OUT_W(X_W)
      ) u_kb_round_re (
          .value (kb_biased_re[PART_W:AR_SHIFT]),
          .result(kb_round_re)
      );

      hmd_chol_sat #(
          .IN_W (KB_ROUND_W),
          .OUT_W(X_W)
      ) u_kb_round_im (
          .value (kb_biased_im[PART_W:AR_SHIFT]),
          .result(kb_round_im)
      );

      wire unused_kb_round;

      assign unused_kb_round = &{1'b0, kb_biased_re[AR_SHIFT-1:0], kb_biased_im[AR_SHIFT-1:0]};

      // Row 0 is never below a pivot of the exact mode
      if (row == 0) begin : g_first
        wire unused_first;

        assign unused_first = &{1'b0, round_re, round_im, take_ar[0+:2*X_W]};

        always @(posedge clk) begin
          if (kb_load && (kb_pass == PASS)) begin
            ar_re_reg <= kb_round_re;
            ar_im_reg <= kb_round_im;
          end else if (take) begin
            ar_re_reg <= {X_W{1'b0}};
            ar_im_reg <= {X_W{1'b0}};
          end
        end
      end else begin : g_below
        always @(posedge clk) begin
          if (take) begin
            ar_re_reg <= take_ar[row*2*X_W+:X_W];
            ar_im_reg <= take_ar[row*2*X_W+X_W+:X_W];
          end else if (kb_load && (kb_pass == PASS)) begin
            ar_re_reg <= kb_round_re;
            ar_im_reg <= kb_round_im;
          end else if (ar_event && (ar_pass == PASS) && (ROW_ID > next_col)) begin
            ar_re_reg <= round_re;
            ar_im_reg <= round_im;
          end
        end
      end

      assign part_re[row*PART_W+:PART_W] = part_re_reg;
      assign part_im[row*PART_W+:PART_W] = part_im_reg;
      assign ar_re[row*X_W+:X_W] = ar_re_reg;
      assign ar_im[row*X_W+:X_W] = ar_im_reg;

      wire unused_sum;

      assign unused_sum = &{1'b0, neg_re[SUM_W-1:PART_W], neg_im[SUM_W-1:PART_W]};
    end
  endgenerate

  // Bits below the rounding point
  generate
    for (lane = 0; lane < SLOTS; lane = lane + 1) begin : g_lane
      wire unused_round;

      assign unused_round = &{1'b0, x_re[lane*X_SUM_W+:AR_SHIFT], x_im[lane*X_SUM_W+:AR_SHIFT]};
    end
  endgenerate

endmodule
