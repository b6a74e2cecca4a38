// Pipelined complex multiplier

module hmd_cmul #(
    parameter A_WIDTH = 16,
    parameter B_WIDTH = 16,
    // Derived, leave at default
    parameter P_WIDTH = A_WIDTH + B_WIDTH + 1
) (
    input  wire                      clk,
    input  wire                      en,
    input  wire                      conj_a,
    input  wire signed [A_WIDTH-1:0] a_re,
    input  wire signed [A_WIDTH-1:0] a_im,
    input  wire signed [B_WIDTH-1:0] b_re,
    input  wire signed [B_WIDTH-1:0] b_im,
    output wire signed [P_WIDTH-1:0] p_re,
    output wire signed [P_WIDTH-1:0] p_im
);

  localparam PRODUCT_WIDTH = A_WIDTH + B_WIDTH;

  wire signed [PRODUCT_WIDTH-1:0] re_re_next;
  wire signed [PRODUCT_WIDTH-1:0] im_im_next;
  wire signed [PRODUCT_WIDTH-1:0] re_im_next;
  wire signed [PRODUCT_WIDTH-1:0] im_re_next;
  reg signed  [PRODUCT_WIDTH-1:0] re_re_reg;
  reg signed  [PRODUCT_WIDTH-1:0] im_im_reg;
  reg signed  [PRODUCT_WIDTH-1:0] re_im_reg;
  reg signed  [PRODUCT_WIDTH-1:0] im_re_reg;
  reg                             conj_a_reg;

  wire signed [      P_WIDTH-1:0] re_re_wide;
  wire signed [      P_WIDTH-1:0] im_im_wide;
  wire signed [      P_WIDTH-1:0] re_im_wide;
  wire signed [      P_WIDTH-1:0] im_re_wide;
  reg signed  [      P_WIDTH-1:0] p_re_next;
  reg signed  [      P_WIDTH-1:0] p_im_next;
  reg signed  [      P_WIDTH-1:0] p_re_reg;
  reg signed  [      P_WIDTH-1:0] p_im_reg;

  // Multiply
  assign re_re_next = a_re * b_re;
  assign im_im_next = a_im * b_im;
  assign re_im_next = a_re * b_im;
  assign im_re_next = a_im * b_re;

  always @(posedge clk) begin
    if (en) begin
      re_re_reg  <= re_re_next;
      im_im_reg  <= im_im_next;
      re_im_reg  <= re_im_next;
      im_re_reg  <= im_re_next;
      conj_a_reg <= conj_a;
    end
  end

  // Sign-extend the products
  assign re_re_wide = $signed({re_re_reg[PRODUCT_WIDTH-1], re_re_reg});
  assign im_im_wide = $signed({im_im_reg[PRODUCT_WIDTH-1], im_im_reg});
  assign re_im_wide = $signed({re_im_reg[PRODUCT_WIDTH-1], re_im_reg});
  assign im_re_wide = $signed({im_re_reg[PRODUCT_WIDTH-1], im_re_reg});

  // Add the products
  // Conjugating a flips the sign of the a_im products. The sign is applied in
  // the adders because negating a_im at the input would need one more bit.
  always @(*) begin
    if (conj_a_reg) begin
      p_re_next = re_re_wide + im_im_wide;
      p_im_next = re_im_wide - im_re_wide;
    end else begin
      p_re_next = re_re_wide - im_im_wide;
      p_im_next = re_im_wide + im_re_wide;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      p_re_reg <= p_re_next;
      p_im_reg <= p_im_next;
    end
  end

  assign p_re = p_re_reg;
  assign p_im = p_im_reg;

endmodule
