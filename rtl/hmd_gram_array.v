// Matrix array

`include "hmd_defs.vh"

module hmd_gram_array #(
    parameter SLOTS = 8,
    // Derived, leave at default
    parameter PORT_SLOTS = `HMD_MAX_LAYERS / 2,
    parameter TERMS = `HMD_LANES,
    parameter A_WIDTH = `HMD_CHOL_W,
    parameter B_WIDTH = `HMD_WORK_W,
    parameter SUM_WIDTH = 48,
    parameter TAG_WIDTH = 8
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  flush_gram,
    input  wire                                  op_valid,
    input  wire                                  op_gram,
    input  wire                                  op_conj_a,
    input  wire [PORT_SLOTS*TERMS*2*A_WIDTH-1:0] op_a,
    input  wire [PORT_SLOTS*TERMS*2*B_WIDTH-1:0] op_b,
    input  wire [                 TAG_WIDTH-1:0] op_tag,
    output wire                                  res_valid,
    output wire                                  res_gram,
    output wire [                 TAG_WIDTH-1:0] res_tag,
    output wire [    PORT_SLOTS*2*SUM_WIDTH-1:0] res_sum
);

  localparam LATENCY = `HMD_ARR_LAT;
  localparam PRODUCT_WIDTH = A_WIDTH + B_WIDTH + 1;
  localparam TREE_LATENCY = $clog2(TERMS);
  localparam TREE_WIDTH = PRODUCT_WIDTH + TREE_LATENCY;
  localparam OUT_STAGES = LATENCY - 3 - TREE_LATENCY;
  localparam A_BITS = SLOTS * TERMS * 2 * A_WIDTH;
  localparam B_BITS = SLOTS * TERMS * 2 * B_WIDTH;

  reg  [   A_BITS-1:0] a_reg;
  reg  [   B_BITS-1:0] b_reg;
  reg                  conj_a_reg;
  reg  [  LATENCY-1:0] valid_pipe_reg;
  reg  [  LATENCY-1:0] gram_pipe_reg;
  reg  [TAG_WIDTH-1:0] tag_pipe_reg   [0:LATENCY-1];

  wire [  LATENCY-2:0] pipe_keep;

  genvar slot;
  genvar term;
  genvar stage;

  // Register the operands
  // They load only on an op, so the multipliers see steady inputs when idle.
  always @(posedge clk) begin
    if (op_valid) begin
      a_reg      <= op_a[A_BITS-1:0];
      b_reg      <= op_b[B_BITS-1:0];
      conj_a_reg <= op_conj_a;
    end
  end

  // Track the ops
  // A flush drops the Gram ops in flight, including one entering this cycle.
  assign pipe_keep = ~(gram_pipe_reg[LATENCY-2:0] &{(LATENCY - 1) {flush_gram}});

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
      gram_pipe_reg  <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {
        valid_pipe_reg[LATENCY-2:0] & pipe_keep, op_valid && !(op_gram && flush_gram)
      };
      gram_pipe_reg <= {gram_pipe_reg[LATENCY-2:0], op_gram};
    end
  end

  always @(posedge clk) begin
    tag_pipe_reg[0] <= op_tag;
  end

  generate
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin : g_tag
      always @(posedge clk) begin
        tag_pipe_reg[stage] <= tag_pipe_reg[stage-1];
      end
    end
  endgenerate

  assign res_valid = valid_pipe_reg[LATENCY-1];
  assign res_gram  = gram_pipe_reg[LATENCY-1];
  assign res_tag   = tag_pipe_reg[LATENCY-1];

  // Form the dot products
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [TERMS*PRODUCT_WIDTH-1:0] product_re;
      wire [TERMS*PRODUCT_WIDTH-1:0] product_im;
      wire [         TREE_WIDTH-1:0] tree_re;
      wire [         TREE_WIDTH-1:0] tree_im;
      reg  [          SUM_WIDTH-1:0] sum_re_reg [0:OUT_STAGES-1];
      reg  [          SUM_WIDTH-1:0] sum_im_reg [0:OUT_STAGES-1];

      // Multiply
      for (term = 0; term < TERMS; term = term + 1) begin : g_term
        localparam A_LSB = (slot * TERMS + term) * 2 * A_WIDTH;
        localparam B_LSB = (slot * TERMS + term) * 2 * B_WIDTH;

        hmd_cmul #(
            .A_WIDTH(A_WIDTH),
            .B_WIDTH(B_WIDTH)
        ) u_cmul (
            .clk   (clk),
            .en    (1'b1),
            .conj_a(conj_a_reg),
            .a_re  (a_reg[A_LSB+:A_WIDTH]),
            .a_im  (a_reg[A_LSB+A_WIDTH+:A_WIDTH]),
            .b_re  (b_reg[B_LSB+:B_WIDTH]),
            .b_im  (b_reg[B_LSB+B_WIDTH+:B_WIDTH]),
            .p_re  (product_re[term*PRODUCT_WIDTH+:PRODUCT_WIDTH]),
            .p_im  (product_im[term*PRODUCT_WIDTH+:PRODUCT_WIDTH])
        );
      end

      // Sum the terms
      hmd_add_tree #(
          .N    (TERMS),
          .WIDTH(PRODUCT_WIDTH)
      ) u_tree_re (
          .clk  (clk),
          .en   (1'b1),
          .terms(product_re),
          .sum  (tree_re)
      );

      hmd_add_tree #(
          .N    (TERMS),
          .WIDTH(PRODUCT_WIDTH)
      ) u_tree_im (
          .clk  (clk),
          .en   (1'b1),
          .terms(product_im),
          .sum  (tree_im)
      );

      // Register the sums
      always @(posedge clk) begin
        sum_re_reg[0] <= {{(SUM_WIDTH - TREE_WIDTH) {tree_re[TREE_WIDTH-1]}}, tree_re};
        sum_im_reg[0] <= {{(SUM_WIDTH - TREE_WIDTH) {tree_im[TREE_WIDTH-1]}}, tree_im};
      end

      for (stage = 1; stage < OUT_STAGES; stage = stage + 1) begin : g_out
        always @(posedge clk) begin
          sum_re_reg[stage] <= sum_re_reg[stage-1];
          sum_im_reg[stage] <= sum_im_reg[stage-1];
        end
      end

      assign res_sum[slot*2*SUM_WIDTH+:2*SUM_WIDTH] = {
        sum_im_reg[OUT_STAGES-1], sum_re_reg[OUT_STAGES-1]
      };
    end

    // Tie off the slots beyond the build size
    if (SLOTS < PORT_SLOTS) begin : g_narrow
      wire unused_ops;

      assign unused_ops = &{1'b0, op_a[PORT_SLOTS*TERMS*2*A_WIDTH-1:A_BITS],
                            op_b[PORT_SLOTS*TERMS*2*B_WIDTH-1:B_BITS]};
      assign res_sum[PORT_SLOTS*2*SUM_WIDTH-1:SLOTS*2*SUM_WIDTH] = {
        ((PORT_SLOTS - SLOTS) * 2 * SUM_WIDTH) {1'b0}
      };
    end
  endgenerate

endmodule
