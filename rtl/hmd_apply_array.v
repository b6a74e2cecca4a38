// Apply array

`include "hmd_defs.vh"

module hmd_apply_array #(
    parameter NUM_LAYERS = 16
) (
    input  wire                                         clk,
    input  wire [NUM_LAYERS*`HMD_LANES*2*`HMD_IQ_W-1:0] coef,
    input  wire [                      `HMD_BEAT_W-1:0] samples_next,
    input  wire                                         samples_hold,
    input  wire                                         sum_valid,
    input  wire                                         sum_first,
    input  wire                                         sum_tx,
    input  wire                                         sum_pass,
    input  wire [          NUM_LAYERS*`HMD_SHIFT_W-1:0] row_shifts,
    input  wire [          `HMD_LANES*`HMD_SHIFT_W-1:0] antenna_shifts,
    output wire [                      `HMD_BEAT_W-1:0] results,
    output wire [                     2*`HMD_LANES-1:0] saturated
);

  localparam LANES = `HMD_LANES;
  localparam IQ_W = `HMD_IQ_W;
  localparam SHIFT_W = `HMD_SHIFT_W;
  localparam PRODUCT_W = 2 * IQ_W + 1;
  localparam ACC_W = `HMD_ACC_W;

  // Row r multiplies lane c of the samples by word r*16 + c of the
  // coefficients. An uplink row sums its 16 lanes, one layer. A downlink row
  // holds 16 / NUM_LAYERS antennas of NUM_LAYERS lanes each, summed part way
  // up the same tree. The first two levels of the tree share a cycle, so the
  // sums come out 2 + $clog2(16) cycles after the samples, and the results
  // two cycles after the sums.
  localparam ANT_PER_ROW = LANES / NUM_LAYERS;
  localparam GROUP_LEVELS = $clog2(NUM_LAYERS);
  localparam ROW_LEVELS = $clog2(ANT_PER_ROW);
  localparam GROUP_W = PRODUCT_W + GROUP_LEVELS;
  localparam TREE_W = GROUP_W + ROW_LEVELS;
  localparam OUT_ROWS = LANES;

  // The lanes are added in pairs ahead of the tree, within each antenna, or
  // antenna by antenna where an antenna has one lane
  localparam PAIR_LANES = (NUM_LAYERS > 1) ? 1 : 0;
  localparam GROUP_TERMS = PAIR_LANES ? NUM_LAYERS / 2 : 1;
  localparam ROW_TERMS = PAIR_LANES ? ANT_PER_ROW : ANT_PER_ROW / 2;
  localparam DELAY_LEVELS = PAIR_LANES ? ROW_LEVELS : ROW_LEVELS - 1;

  genvar row;
  genvar lane;
  genvar antenna;

  // Register the coefficients
  // The slot buffer reads them into a register of its own, but the route
  // and the first multiplier stage together need more than the cycle, so
  // they are registered again here and the samples wait one cycle for them.
  // The pairs added ahead of the tree give that cycle back, which keeps the
  // Jacobi loop at 13 cycles, prime to every element cost.
  reg [NUM_LAYERS*LANES*2*IQ_W-1:0] coef_reg;

  always @(posedge clk) begin
    coef_reg <= coef;
  end

  // Multiply and sum each row
  wire [NUM_LAYERS*TREE_W-1:0] sum_re;
  wire [NUM_LAYERS*TREE_W-1:0] sum_im;
  wire [ OUT_ROWS*GROUP_W-1:0] antenna_re;
  wire [ OUT_ROWS*GROUP_W-1:0] antenna_im;

  generate
    for (row = 0; row < NUM_LAYERS; row = row + 1) begin : g_row
      wire [LANES*PRODUCT_W-1:0] products_re;
      wire [LANES*PRODUCT_W-1:0] products_im;
      wire [ANT_PER_ROW*GROUP_W-1:0] part_re;
      wire [ANT_PER_ROW*GROUP_W-1:0] part_im;

      reg [`HMD_BEAT_W-1:0] samples_reg;
      reg [`HMD_BEAT_W-1:0] operands_reg;

      always @(posedge clk) begin
        if (!samples_hold) begin
          samples_reg <= samples_next;
        end
        operands_reg <= samples_reg;
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam COEF_LSB = (row * LANES + lane) * 2 * IQ_W;

        hmd_cmul #(
            .A_WIDTH(IQ_W),
            .B_WIDTH(IQ_W)
        ) u_cmul (
            .clk   (clk),
            .en    (1'b1),
            .conj_a(1'b0),
            .a_re  (coef_reg[COEF_LSB+:IQ_W]),
            .a_im  (coef_reg[COEF_LSB+IQ_W+:IQ_W]),
            .b_re  (operands_reg[2*lane*IQ_W+:IQ_W]),
            .b_im  (operands_reg[(2*lane+1)*IQ_W+:IQ_W]),
            .p_re  (products_re[lane*PRODUCT_W+:PRODUCT_W]),
            .p_im  (products_im[lane*PRODUCT_W+:PRODUCT_W])
        );
      end

      // Sum the lanes of each antenna, then the antennas of the row
      if (PAIR_LANES) begin : g_lane_pairs
        wire [LANES/2*(PRODUCT_W+1)-1:0] pairs_re;
        wire [LANES/2*(PRODUCT_W+1)-1:0] pairs_im;

        for (lane = 0; lane < LANES / 2; lane = lane + 1) begin : g_pair
          wire [PRODUCT_W-1:0] even_re;
          wire [PRODUCT_W-1:0] even_im;
          wire [PRODUCT_W-1:0] odd_re;
          wire [PRODUCT_W-1:0] odd_im;

          assign even_re = products_re[2*lane*PRODUCT_W+:PRODUCT_W];
          assign even_im = products_im[2*lane*PRODUCT_W+:PRODUCT_W];
          assign odd_re = products_re[(2*lane+1)*PRODUCT_W+:PRODUCT_W];
          assign odd_im = products_im[(2*lane+1)*PRODUCT_W+:PRODUCT_W];

          assign pairs_re[lane*(PRODUCT_W+1)+:PRODUCT_W+1] = {even_re[PRODUCT_W-1], even_re}
                                                          + {odd_re[PRODUCT_W-1], odd_re};
          assign pairs_im[lane*(PRODUCT_W+1)+:PRODUCT_W+1] = {even_im[PRODUCT_W-1], even_im}
                                                          + {odd_im[PRODUCT_W-1], odd_im};
        end

        for (antenna = 0; antenna < ANT_PER_ROW; antenna = antenna + 1) begin : g_part
          hmd_add_tree #(
              .N    (GROUP_TERMS),
              .WIDTH(PRODUCT_W + 1)
          ) u_part_re (
              .clk  (clk),
              .en   (1'b1),
              .terms(pairs_re[antenna*GROUP_TERMS*(PRODUCT_W+1)+:GROUP_TERMS*(PRODUCT_W+1)]),
              .sum  (part_re[antenna*GROUP_W+:GROUP_W])
          );

          hmd_add_tree #(
              .N    (GROUP_TERMS),
              .WIDTH(PRODUCT_W + 1)
          ) u_part_im (
              .clk  (clk),
              .en   (1'b1),
              .terms(pairs_im[antenna*GROUP_TERMS*(PRODUCT_W+1)+:GROUP_TERMS*(PRODUCT_W+1)]),
              .sum  (part_im[antenna*GROUP_W+:GROUP_W])
          );
        end

        hmd_add_tree #(
            .N    (ROW_TERMS),
            .WIDTH(GROUP_W)
        ) u_tree_re (
            .clk  (clk),
            .en   (1'b1),
            .terms(part_re),
            .sum  (sum_re[row*TREE_W+:TREE_W])
        );

        hmd_add_tree #(
            .N    (ROW_TERMS),
            .WIDTH(GROUP_W)
        ) u_tree_im (
            .clk  (clk),
            .en   (1'b1),
            .terms(part_im),
            .sum  (sum_im[row*TREE_W+:TREE_W])
        );
      end else begin : g_antenna_pairs
        wire [ROW_TERMS*(GROUP_W+1)-1:0] pairs_re;
        wire [ROW_TERMS*(GROUP_W+1)-1:0] pairs_im;

        assign part_re = products_re;
        assign part_im = products_im;

        for (antenna = 0; antenna < ROW_TERMS; antenna = antenna + 1) begin : g_pair
          wire [GROUP_W-1:0] even_re;
          wire [GROUP_W-1:0] even_im;
          wire [GROUP_W-1:0] odd_re;
          wire [GROUP_W-1:0] odd_im;

          assign even_re = part_re[2*antenna*GROUP_W+:GROUP_W];
          assign even_im = part_im[2*antenna*GROUP_W+:GROUP_W];
          assign odd_re = part_re[(2*antenna+1)*GROUP_W+:GROUP_W];
          assign odd_im = part_im[(2*antenna+1)*GROUP_W+:GROUP_W];

          assign pairs_re[antenna*(GROUP_W+1)+:GROUP_W+1] = {even_re[GROUP_W-1], even_re}
                                                         + {odd_re[GROUP_W-1], odd_re};
          assign pairs_im[antenna*(GROUP_W+1)+:GROUP_W+1] = {even_im[GROUP_W-1], even_im}
                                                         + {odd_im[GROUP_W-1], odd_im};
        end

        hmd_add_tree #(
            .N    (ROW_TERMS),
            .WIDTH(GROUP_W + 1)
        ) u_tree_re (
            .clk  (clk),
            .en   (1'b1),
            .terms(pairs_re),
            .sum  (sum_re[row*TREE_W+:TREE_W])
        );

        hmd_add_tree #(
            .N    (ROW_TERMS),
            .WIDTH(GROUP_W + 1)
        ) u_tree_im (
            .clk  (clk),
            .en   (1'b1),
            .terms(pairs_im),
            .sum  (sum_im[row*TREE_W+:TREE_W])
        );
      end

      // Delay the antenna sums to the row sums
      if (DELAY_LEVELS == 0) begin : g_aligned
        assign antenna_re[row*ANT_PER_ROW*GROUP_W+:ANT_PER_ROW*GROUP_W] = part_re;
        assign antenna_im[row*ANT_PER_ROW*GROUP_W+:ANT_PER_ROW*GROUP_W] = part_im;
      end else begin : g_delayed
        reg [DELAY_LEVELS*ANT_PER_ROW*GROUP_W-1:0] delay_re_reg;
        reg [DELAY_LEVELS*ANT_PER_ROW*GROUP_W-1:0] delay_im_reg;

        if (DELAY_LEVELS == 1) begin : g_one
          always @(posedge clk) begin
            delay_re_reg <= part_re;
            delay_im_reg <= part_im;
          end
        end else begin : g_more
          always @(posedge clk) begin
            delay_re_reg <= {delay_re_reg[(DELAY_LEVELS-1)*ANT_PER_ROW*GROUP_W-1:0], part_re};
            delay_im_reg <= {delay_im_reg[(DELAY_LEVELS-1)*ANT_PER_ROW*GROUP_W-1:0], part_im};
          end
        end

        assign antenna_re[row*ANT_PER_ROW*GROUP_W+:ANT_PER_ROW*GROUP_W] =
            delay_re_reg[(DELAY_LEVELS-1)*ANT_PER_ROW*GROUP_W+:ANT_PER_ROW*GROUP_W];
        assign antenna_im[row*ANT_PER_ROW*GROUP_W+:ANT_PER_ROW*GROUP_W] =
            delay_im_reg[(DELAY_LEVELS-1)*ANT_PER_ROW*GROUP_W+:ANT_PER_ROW*GROUP_W];
      end
    end
  endgenerate

  // Accumulate uplink rows over the active blocks, or load antenna sums
  // Disabled antennas need no mask. Their coefficients are zero, and so is
  // the rounded sum. A Jacobi pass goes to a register of its own, so that
  // it can fall between two beats of an element without disturbing its sum.
  wire [2*OUT_ROWS*ACC_W-1:0] acc_bus;
  wire [OUT_ROWS*SHIFT_W-1:0] shift_bus;

  generate
    for (row = 0; row < OUT_ROWS; row = row + 1) begin : g_acc
      wire [GROUP_W-1:0] antenna_part_re;
      wire [GROUP_W-1:0] antenna_part_im;
      wire [  ACC_W-1:0] antenna_term_re;
      wire [  ACC_W-1:0] antenna_term_im;
      wire [SHIFT_W-1:0] tx_shift;
      reg  [  ACC_W-1:0] acc_re_reg;
      reg  [  ACC_W-1:0] acc_im_reg;
      reg  [SHIFT_W-1:0] row_shift_reg;

      assign antenna_part_re = antenna_re[row*GROUP_W+:GROUP_W];
      assign antenna_part_im = antenna_im[row*GROUP_W+:GROUP_W];
      assign antenna_term_re = {{(ACC_W - GROUP_W) {antenna_part_re[GROUP_W-1]}}, antenna_part_re};
      assign antenna_term_im = {{(ACC_W - GROUP_W) {antenna_part_im[GROUP_W-1]}}, antenna_part_im};
      assign tx_shift = antenna_shifts[row*SHIFT_W+:SHIFT_W];

      if (row < NUM_LAYERS) begin : g_row_sum
        wire [TREE_W-1:0] row_re;
        wire [TREE_W-1:0] row_im;
        wire [ ACC_W-1:0] term_re;
        wire [ ACC_W-1:0] term_im;
        reg  [TREE_W-1:0] pass_re_reg;
        reg  [TREE_W-1:0] pass_im_reg;
        reg               pass_out_reg;

        assign row_re = sum_re[row*TREE_W+:TREE_W];
        assign row_im = sum_im[row*TREE_W+:TREE_W];
        assign term_re = sum_tx ? antenna_term_re : {{(ACC_W - TREE_W) {row_re[TREE_W-1]}}, row_re};
        assign term_im = sum_tx ? antenna_term_im : {{(ACC_W - TREE_W) {row_im[TREE_W-1]}}, row_im};

        always @(posedge clk) begin
          if (sum_valid && sum_pass) begin
            pass_re_reg <= row_re;
            pass_im_reg <= row_im;
          end else if (sum_valid) begin
            if (sum_first) begin
              acc_re_reg <= term_re;
              acc_im_reg <= term_im;
            end else begin
              acc_re_reg <= acc_re_reg + term_re;
              acc_im_reg <= acc_im_reg + term_im;
            end
          end
          if (sum_valid) begin
            row_shift_reg <= sum_tx ? tx_shift : row_shifts[row*SHIFT_W+:SHIFT_W];
          end
          pass_out_reg <= sum_valid && sum_pass;
        end

        assign acc_bus[2*row*ACC_W+:ACC_W] = pass_out_reg
            ? {{(ACC_W - TREE_W) {pass_re_reg[TREE_W-1]}}, pass_re_reg} : acc_re_reg;
        assign acc_bus[(2*row+1)*ACC_W+:ACC_W] = pass_out_reg
            ? {{(ACC_W - TREE_W) {pass_im_reg[TREE_W-1]}}, pass_im_reg} : acc_im_reg;
      end else begin : g_antenna_only
        always @(posedge clk) begin
          if (sum_valid) begin
            acc_re_reg    <= antenna_term_re;
            acc_im_reg    <= antenna_term_im;
            row_shift_reg <= tx_shift;
          end
        end

        assign acc_bus[2*row*ACC_W+:ACC_W]     = acc_re_reg;
        assign acc_bus[(2*row+1)*ACC_W+:ACC_W] = acc_im_reg;
      end

      assign shift_bus[row*SHIFT_W+:SHIFT_W] = row_shift_reg;
    end
  endgenerate

  // Round each output to sat16(rnd(acc, sh))
  // Layer rows take left shifts down to -24, the matched filter shifts of
  // weak Jacobi layers. Antenna rows stop at the downlink's -6.
  generate
    for (row = 0; row < OUT_ROWS; row = row + 1) begin : g_round
      localparam MAX_LEFT = (row < NUM_LAYERS) ? 24 : 6;

      hmd_round_sat #(
          .IN_WIDTH   (ACC_W),
          .SHIFT_WIDTH(SHIFT_W),
          .MAX_LEFT   (MAX_LEFT),
          .OUT_WIDTH  (IQ_W),
          .OUT_SIGNED (1),
          .SYMMETRIC  (0)
      ) u_round_re (
          .clk      (clk),
          .value    (acc_bus[2*row*ACC_W+:ACC_W]),
          .shift    (shift_bus[row*SHIFT_W+:SHIFT_W]),
          .result   (results[2*row*IQ_W+:IQ_W]),
          .saturated(saturated[2*row])
      );

      hmd_round_sat #(
          .IN_WIDTH   (ACC_W),
          .SHIFT_WIDTH(SHIFT_W),
          .MAX_LEFT   (MAX_LEFT),
          .OUT_WIDTH  (IQ_W),
          .OUT_SIGNED (1),
          .SYMMETRIC  (0)
      ) u_round_im (
          .clk      (clk),
          .value    (acc_bus[(2*row+1)*ACC_W+:ACC_W]),
          .shift    (shift_bus[row*SHIFT_W+:SHIFT_W]),
          .result   (results[(2*row+1)*IQ_W+:IQ_W]),
          .saturated(saturated[2*row+1])
      );
    end
  endgenerate

endmodule
