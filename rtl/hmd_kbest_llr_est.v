// K-best estimate of the best candidate at one level

`include "hmd_defs.vh"

module hmd_kbest_llr_est #(
    parameter LANE = 0,
    // Derived, leave at default
    parameter LEVELS = `HMD_KB_MAX_LAYERS,
    parameter PHASE_W = 2
) (
    input  wire                               clk,
    input  wire                               q0_entry,
    input  wire [                PHASE_W-1:0] q0_phase,
    input  wire [LEVELS*`HMD_KB_SV_LEV_W-1:0] q0_best_levels,
    input  wire [                       31:0] q0_y,
    input  wire [   2*LEVELS*`HMD_KB_C_W-1:0] c_levels,
    output wire [          2*`HMD_KB_B_W-1:0] estimate
);

  localparam C_W = `HMD_KB_C_W;
  localparam LEV_W = `HMD_KB_SV_LEV_W;
  localparam N_W = LEV_W / 2;
  localparam RS_PART_W = `HMD_KB_RS_W;
  localparam IQ_W = `HMD_IQ_W;
  localparam B_W = `HMD_KB_B_W;
  localparam T_W = `HMD_KB_T_W;
  localparam GI_W = `HMD_KB_GI_W;
  localparam K_W = 5;
  localparam ENTRY_W = 1;
  localparam LEVEL_INDEX_W = 3;
  localparam ABOVE = LEVELS - 1;

  // Carry the entry and phase to the stages that read constants
  localparam CTL_W = ENTRY_W + PHASE_W;
  localparam STAGES = 7;

  reg [STAGES*CTL_W-1:0] ctl_pipe_reg;

  always @(posedge clk) begin
    ctl_pipe_reg <= {ctl_pipe_reg[(STAGES-1)*CTL_W-1:0], q0_entry, q0_phase};
  end

  // Level and entry of a stage
  function automatic [ENTRY_W+LEVEL_INDEX_W-1:0] slot_of;
    input [CTL_W-1:0] ctl;
    begin
      slot_of = {ctl[CTL_W-1], ctl[PHASE_W-1:0], LANE[0]};
    end
  endfunction

  function automatic [CTL_W-1:0] ctl_at;
    input integer stage;
    begin
      ctl_at = ctl_pipe_reg[(stage-1)*CTL_W+:CTL_W];
    end
  endfunction

  // Form the products of Rs with the best candidate's levels above
  // The real part adds Rs_re * -nI and Rs_im * nQ, the imaginary part
  // Rs_re * -nQ and Rs_im * -nI, so that every term of the sum is added.
  localparam PRODUCT_W = RS_PART_W + N_W;
  localparam TERMS = 2 * ABOVE + 1;
  localparam TERM_W = T_W;
  localparam SUM_W = TERM_W + $clog2(TERMS);

  reg  [ABOVE*4*PRODUCT_W-1:0] product_reg;
  reg  [           2*IQ_W-1:0] y_reg;
  wire [                  2:0] q0_level;
  wire [              C_W-1:0] q0_const;

  assign q0_level = {q0_phase, LANE[0]};
  assign q0_const = c_levels[{q0_entry, q0_level}*C_W+:C_W];

  always @(posedge clk) begin : b_products
    integer u;
    reg signed [RS_PART_W-1:0] rs_re;
    reg signed [RS_PART_W-1:0] rs_im;
    reg signed [N_W-1:0] n_re;
    reg signed [N_W-1:0] n_im;
    reg signed [N_W-1:0] neg_re;
    reg signed [N_W-1:0] neg_im;

    for (u = 0; u < ABOVE; u = u + 1) begin
      rs_re = q0_const[`HMD_KB_C_RS_LSB+2*RS_PART_W*u+:RS_PART_W];
      rs_im = q0_const[`HMD_KB_C_RS_LSB+2*RS_PART_W*u+RS_PART_W+:RS_PART_W];
      n_re  = q0_best_levels[LEV_W*u+:N_W];
      n_im  = q0_best_levels[LEV_W*u+N_W+:N_W];
      if (u[LEVEL_INDEX_W-1:0] >= q0_level) begin
        rs_re = {RS_PART_W{1'b0}};
        rs_im = {RS_PART_W{1'b0}};
      end
      neg_re = -n_re;
      neg_im = -n_im;
      product_reg[(4*u+0)*PRODUCT_W+:PRODUCT_W] <= rs_re * neg_re;
      product_reg[(4*u+1)*PRODUCT_W+:PRODUCT_W] <= rs_im * n_im;
      product_reg[(4*u+2)*PRODUCT_W+:PRODUCT_W] <= rs_re * neg_im;
      product_reg[(4*u+3)*PRODUCT_W+:PRODUCT_W] <= rs_im * neg_re;
    end
    y_reg <= q0_y;
  end

  // Sum the target t = ỹ * 2^4 - sum of Rs * n
  wire [TERMS*TERM_W-1:0] re_terms;
  wire [TERMS*TERM_W-1:0] im_terms;
  wire [       SUM_W-1:0] re_sum;
  wire [       SUM_W-1:0] im_sum;

  genvar term;

  generate
    for (term = 0; term < ABOVE; term = term + 1) begin : g_term
      wire [PRODUCT_W-1:0] re_a;
      wire [PRODUCT_W-1:0] re_b;
      wire [PRODUCT_W-1:0] im_a;
      wire [PRODUCT_W-1:0] im_b;

      assign re_a = product_reg[(4*term+0)*PRODUCT_W+:PRODUCT_W];
      assign re_b = product_reg[(4*term+1)*PRODUCT_W+:PRODUCT_W];
      assign im_a = product_reg[(4*term+2)*PRODUCT_W+:PRODUCT_W];
      assign im_b = product_reg[(4*term+3)*PRODUCT_W+:PRODUCT_W];
      assign re_terms[(2*term)*TERM_W+:TERM_W] = {{(TERM_W - PRODUCT_W) {re_a[PRODUCT_W-1]}}, re_a};
      assign re_terms[(2*term+1)*TERM_W+:TERM_W] = {
        {(TERM_W - PRODUCT_W) {re_b[PRODUCT_W-1]}}, re_b
      };
      assign im_terms[(2*term)*TERM_W+:TERM_W] = {{(TERM_W - PRODUCT_W) {im_a[PRODUCT_W-1]}}, im_a};
      assign im_terms[(2*term+1)*TERM_W+:TERM_W] = {
        {(TERM_W - PRODUCT_W) {im_b[PRODUCT_W-1]}}, im_b
      };
    end
  endgenerate

  assign re_terms[(TERMS-1)*TERM_W+:TERM_W] = {
    {(TERM_W - IQ_W - 4) {y_reg[IQ_W-1]}}, y_reg[IQ_W-1:0], 4'b0000
  };
  assign im_terms[(TERMS-1)*TERM_W+:TERM_W] = {
    {(TERM_W - IQ_W - 4) {y_reg[2*IQ_W-1]}}, y_reg[2*IQ_W-1:IQ_W], 4'b0000
  };

  hmd_add_tree #(
      .N    (TERMS),
      .WIDTH(TERM_W)
  ) u_re_tree (
      .clk  (clk),
      .en   (1'b1),
      .terms(re_terms),
      .sum  (re_sum)
  );

  hmd_add_tree #(
      .N    (TERMS),
      .WIDTH(TERM_W)
  ) u_im_tree (
      .clk  (clk),
      .en   (1'b1),
      .terms(im_terms),
      .sum  (im_sum)
  );

  // Saturate t to 24 bits and scale it by gi
  localparam TREE_STAGE = 1 + $clog2(TERMS);
  localparam GAIN_W = T_W + GI_W + 1;

  function automatic [T_W-1:0] sat_target;
    input [SUM_W-1:0] value;
    reg signed [SUM_W-1:0] signed_value;
    begin
      signed_value = value;
      if (signed_value > $signed({{(SUM_W - T_W + 1) {1'b0}}, {(T_W - 1) {1'b1}}})) begin
        sat_target = {1'b0, {(T_W - 1) {1'b1}}};
      end else if (signed_value < $signed({{(SUM_W - T_W + 1) {1'b1}}, {(T_W - 1) {1'b0}}})) begin
        sat_target = {1'b1, {(T_W - 1) {1'b0}}};
      end else begin
        sat_target = value[T_W-1:0];
      end
    end
  endfunction

  wire [C_W-1:0] tree_const;
  wire [GI_W-1:0] gi;
  wire [GAIN_W-1:0] re_gain;
  wire [GAIN_W-1:0] im_gain;

  assign tree_const = c_levels[slot_of(ctl_at(TREE_STAGE))*C_W+:C_W];
  assign gi = tree_const[`HMD_KB_C_GI_LSB+:GI_W];

  hmd_demap_mul #(
      .A_WIDTH(T_W),
      .B_WIDTH(GI_W + 1),
      .CHUNKS (2)
  ) u_re_gain (
      .clk(clk),
      .a  (sat_target(re_sum)),
      .b  ({1'b0, gi}),
      .p  (re_gain)
  );

  hmd_demap_mul #(
      .A_WIDTH(T_W),
      .B_WIDTH(GI_W + 1),
      .CHUNKS (2)
  ) u_im_gain (
      .clk(clk),
      .a  (sat_target(im_sum)),
      .b  ({1'b0, gi}),
      .p  (im_gain)
  );

  // Round by k and clip to [-2^16, 2^16]
  // The product is first shifted to one extra bit, with the clip decided on
  // that value, and the increment of the rounding follows a cycle later.
  localparam GAIN_STAGE = TREE_STAGE + 2;
  localparam SHIFTED_W = GAIN_W + 1;
  localparam KEEP_W = B_W + 1;

  wire [     C_W-1:0] gain_const;
  wire [     K_W-1:0] k_shift;
  reg  [2*KEEP_W-1:0] keep_reg;
  reg  [         1:0] above_reg;
  reg  [         1:0] below_reg;
  reg  [   2*B_W-1:0] b_reg;

  assign gain_const = c_levels[slot_of(ctl_at(GAIN_STAGE))*C_W+:C_W];
  assign k_shift = gain_const[`HMD_KB_C_K_LSB+:K_W];

  always @(posedge clk) begin : b_shift
    integer part;
    reg signed [SHIFTED_W-1:0] wide;
    reg signed [SHIFTED_W-1:0] shifted;

    for (part = 0; part < 2; part = part + 1) begin
      wide = $signed({part == 0 ? re_gain[GAIN_W-1] : im_gain[GAIN_W-1],
                      part == 0 ? re_gain : im_gain});
      if (k_shift == {K_W{1'b0}}) begin
        shifted = wide <<< 1;
      end else begin
        shifted = wide >>> (k_shift - 1'b1);
      end
      above_reg[part] <= shifted > $signed({{(SHIFTED_W - B_W) {1'b0}}, 1'b1, {(B_W - 1) {1'b0}}});
      below_reg[part] <= shifted < -$signed(
          {{(SHIFTED_W - B_W) {1'b0}}, 1'b1, {(B_W - 1) {1'b0}}}
      ) - 1;
      keep_reg[part*KEEP_W+:KEEP_W] <= shifted[KEEP_W-1:0];
    end
  end

  localparam [B_W-1:0] B_MAX = {2'b01, {(B_W - 2) {1'b0}}};
  localparam [B_W-1:0] B_MIN = {2'b11, {(B_W - 2) {1'b0}}};

  genvar clip;

  generate
    for (clip = 0; clip < 2; clip = clip + 1) begin : g_clip
      wire [KEEP_W-1:0] rounded;
      wire              unused_rounded;

      assign rounded = keep_reg[clip*KEEP_W+:KEEP_W] + 1'b1;
      assign unused_rounded = rounded[0];

      always @(posedge clk) begin
        if (above_reg[clip]) begin
          b_reg[clip*B_W+:B_W] <= B_MAX;
        end else if (below_reg[clip]) begin
          b_reg[clip*B_W+:B_W] <= B_MIN;
        end else begin
          b_reg[clip*B_W+:B_W] <= rounded[KEEP_W-1:1];
        end
      end
    end
  endgenerate

  assign estimate = b_reg;

  wire unused_inputs;
  assign unused_inputs = ^{q0_const, tree_const, gain_const, ctl_pipe_reg};

endmodule
