// Cholesky group record

`include "hmd_defs.vh"

module hmd_chol_group #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter NUM_BLOCKS = NUM_ANT / `HMD_LANES,
    parameter GEN_W = 4,
    parameter DD_W = 32,
    parameter CYCLES_W = 16,
    parameter ROW_INDEX_W = 4,
    parameter KB_ROWS = (NUM_LAYERS < `HMD_KB_MAX_LAYERS) ? NUM_LAYERS : `HMD_KB_MAX_LAYERS
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire        [              `HMD_NUM_CTX-1:0] kill,
    // Take into this store
    input  wire                                         take,
    input  wire        [               `HMD_DESC_W-1:0] take_desc,
    input  wire        [                `HMD_TOK_W-1:0] take_tok,
    input  wire signed [            `HMD_BFP_EXP_W-1:0] take_f,
    input  wire                                         take_ce_slot,
    input  wire                                         take_jacobi,
    input  wire                                         take_kbest,
    input  wire        [                     GEN_W-1:0] take_gen,
    // Group state
    input  wire                                         complete,
    output wire                                         busy,
    output wire                                         killed,
    output wire        [                `HMD_CTX_W-1:0] ctx,
    // Settings
    output wire        [                `HMD_TOK_W-1:0] tok,
    output wire        [                     GEN_W-1:0] gen,
    output wire signed [            `HMD_BFP_EXP_W-1:0] f,
    output wire                                         ce_slot,
    output wire        [           `HMD_D_LAYERS_W-1:0] layers,
    output wire        [                NUM_BLOCKS-1:0] blocks,
    output wire                                         dir,
    output wire                                         mode,
    output wire                                         jacobi,
    output wire                                         kbest,
    output wire        [             `HMD_D_ITER_W-1:0] iter,
    output wire        [               `HMD_D_JW_W-1:0] weight,
    output wire                                         outsel,
    output wire        [            `HMD_D_GSIZE_W-1:0] gsize,
    output wire        [              `HMD_D_REG_W-1:0] reg_value,
    output wire        [             `HMD_D_LLRS_W-1:0] llr_scale,
    output wire        [              `HMD_D_MOD_W-1:0] mod,
    output wire        [   NUM_LAYERS*`HMD_POWER_W-1:0] power,
    // Front stage and copies from the factorization
    input  wire                                         leave_front,
    output wire                                         in_front,
    input  wire                                         fact_ns,
    input  wire        [NUM_LAYERS*`HMD_RCP_MANT_W-1:0] fact_ms_vec,
    input  wire        [ NUM_LAYERS*`HMD_RCP_EXP_W-1:0] fact_k_vec,
    output wire                                         near_singular,
    output wire        [NUM_LAYERS*`HMD_RCP_MANT_W-1:0] ms_vec,
    output wire        [ NUM_LAYERS*`HMD_RCP_EXP_W-1:0] k_vec,
    // Sorted order and clamped pivots of a K-best group
    input  wire        [       KB_ROWS*ROW_INDEX_W-1:0] fact_perm_vec,
    input  wire        [     KB_ROWS*`HMD_RCP_IN_W-1:0] fact_pivot_vec,
    output wire        [       KB_ROWS*ROW_INDEX_W-1:0] perm_vec,
    output wire        [     KB_ROWS*`HMD_RCP_IN_W-1:0] pivot_vec,
    // Noise term of a K-best group and its reciprocal
    output wire        [          `HMD_R_KB_S2_W-1:0] s2,
    output wire                                         noise_req,
    input  wire                                         noise_grant,
    input  wire                                         rsp_valid,
    input  wire        [            `HMD_RCP_TAG_W-1:0] rsp_tag,
    input  wire        [            `HMD_RCP_EXP_W-1:0] rsp_exp,
    input  wire        [           `HMD_RCP_MANT_W-1:0] rsp_recip,
    output wire                                         noise_ready,
    output wire        [            `HMD_RCP_EXP_W-1:0] noise_kr,
    output wire        [           `HMD_RCP_MANT_W-1:0] noise_mr,
    // dd values of the forward substitution
    input  wire                                         dd_done,
    input  wire        [           NUM_LAYERS*DD_W-1:0] dd_in,
    output wire                                         dd_ready,
    output wire        [           NUM_LAYERS*DD_W-1:0] dd_vec,
    // Channel-estimate slot
    input  wire                                         ce_done,
    output wire                                         ce_released,
    output wire                                         ce_release,
    // Build estimate
    input  wire                                         estimate_load,
    input  wire        [                  CYCLES_W-1:0] estimate_build,
    input  wire        [                  CYCLES_W-1:0] estimate_apply,
    output wire        [                  CYCLES_W-1:0] remaining,
    output wire        [                  CYCLES_W-1:0] finish,
    output wire        [                  CYCLES_W-1:0] charge,
    output wire        [                  CYCLES_W-1:0] apply
);

  localparam MANT_W = `HMD_RCP_MANT_W;
  localparam EXP_W = `HMD_RCP_EXP_W;

  genvar unit;

  // Settings
  reg [`HMD_TOK_W-1:0] tok_reg;
  reg [GEN_W-1:0] gen_reg;
  reg signed [`HMD_BFP_EXP_W-1:0] f_reg;
  reg ce_slot_reg;
  reg [`HMD_D_LAYERS_W-1:0] layers_reg;
  reg [NUM_BLOCKS-1:0] blocks_reg;
  reg dir_reg;
  reg mode_reg;
  reg jacobi_reg;
  reg kbest_reg;
  reg [`HMD_D_ITER_W-1:0] iter_reg;
  reg [`HMD_D_JW_W-1:0] weight_reg;
  reg outsel_reg;
  reg [`HMD_D_GSIZE_W-1:0] gsize_reg;
  reg [`HMD_D_REG_W-1:0] reg_value_reg;
  reg [`HMD_D_LLRS_W-1:0] llr_scale_reg;
  reg [`HMD_D_MOD_W-1:0] mod_reg;
  reg [NUM_LAYERS*`HMD_POWER_W-1:0] power_reg;

  always @(posedge clk) begin
    if (take) begin
      tok_reg       <= take_tok;
      gen_reg       <= take_gen;
      f_reg         <= take_f;
      ce_slot_reg   <= take_ce_slot;
      layers_reg    <= take_desc[`HMD_D_LAYERS_LSB+:`HMD_D_LAYERS_W];
      dir_reg       <= take_desc[`HMD_D_DIR_BIT];
      mode_reg      <= take_desc[`HMD_D_MODE_BIT];
      jacobi_reg    <= take_jacobi;
      kbest_reg     <= take_kbest;
      iter_reg      <= take_desc[`HMD_D_ITER_LSB+:`HMD_D_ITER_W];
      weight_reg    <= take_desc[`HMD_D_JW_LSB+:`HMD_D_JW_W];
      outsel_reg    <= take_desc[`HMD_D_OUTSEL_BIT];
      gsize_reg     <= take_desc[`HMD_D_GSIZE_LSB+:`HMD_D_GSIZE_W];
      reg_value_reg <= take_desc[`HMD_D_REG_LSB+:`HMD_D_REG_W];
      llr_scale_reg <= take_desc[`HMD_D_LLRS_LSB+:`HMD_D_LLRS_W];
      mod_reg       <= take_desc[`HMD_D_MOD_LSB+:`HMD_D_MOD_W];
      power_reg     <= take_desc[`HMD_D_POWER_LSB+:NUM_LAYERS*`HMD_POWER_W];
    end
  end

  // A block is active when any of its antennas is enabled
  generate
    for (unit = 0; unit < NUM_BLOCKS; unit = unit + 1) begin : g_block
      always @(posedge clk) begin
        if (take) begin
          blocks_reg[unit] <= |take_desc[`HMD_D_MASK_LSB+`HMD_LANES*unit+:`HMD_LANES];
        end
      end
    end
  endgenerate

  assign tok       = tok_reg;
  assign gen       = gen_reg;
  assign f         = f_reg;
  assign ce_slot   = ce_slot_reg;
  assign layers    = layers_reg;
  assign blocks    = blocks_reg;
  assign dir       = dir_reg;
  assign mode      = mode_reg;
  assign jacobi    = jacobi_reg;
  assign kbest     = kbest_reg;
  assign iter      = iter_reg;
  assign weight    = weight_reg;
  assign outsel    = outsel_reg;
  assign gsize     = gsize_reg;
  assign reg_value = reg_value_reg;
  assign llr_scale = llr_scale_reg;
  assign mod       = mod_reg;
  assign power     = power_reg;

  // Group state
  reg busy_reg;
  reg front_reg;

  assign ctx = tok_reg[`HMD_T_CTX_LSB+:`HMD_CTX_W];
  assign killed = busy_reg && kill[ctx];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      front_reg <= 1'b0;
    end else if (take) begin
      busy_reg  <= 1'b1;
      front_reg <= 1'b1;
    end else if (killed || complete) begin
      busy_reg  <= 1'b0;
      front_reg <= 1'b0;
    end else if (leave_front) begin
      front_reg <= 1'b0;
    end
  end

  assign busy     = busy_reg;
  assign in_front = front_reg;

  // Copy the pivots and the clamp flag as the group leaves the front stage
  reg ns_reg;
  reg [NUM_LAYERS*MANT_W-1:0] ms_reg;
  reg [NUM_LAYERS*EXP_W-1:0] k_reg;

  always @(posedge clk) begin
    if (front_reg) begin
      ns_reg <= fact_ns;
    end
    if (front_reg && leave_front) begin
      ms_reg <= fact_ms_vec;
      k_reg  <= fact_k_vec;
    end
  end

  assign near_singular = front_reg ? fact_ns : ns_reg;
  assign ms_vec        = ms_reg;
  assign k_vec         = k_reg;

  // Copy the sorted order and the clamped pivots with them
  reg [KB_ROWS*ROW_INDEX_W-1:0] perm_reg;
  reg [KB_ROWS*`HMD_RCP_IN_W-1:0] pivot_reg;

  always @(posedge clk) begin
    if (front_reg && leave_front) begin
      perm_reg  <= fact_perm_vec;
      pivot_reg <= fact_pivot_vec;
    end
  end

  assign perm_vec  = perm_reg;
  assign pivot_vec = pivot_reg;

  // Noise term s2 = usat32(rnd(reg, 2f - 16)), formed the cycle after the take
  localparam S2_W = `HMD_R_KB_S2_W;
  localparam SHIFT_W = 7;
  localparam [SHIFT_W-1:0] S2_OFFSET = 16;
  localparam RCP_TAG_ROW_W = `HMD_RCP_TAG_W - GEN_W;

  reg settle_reg;
  reg noise_req_reg;
  reg noise_ready_reg;
  reg [S2_W-1:0] s2_reg;
  reg [`HMD_RCP_EXP_W-1:0] noise_kr_reg;
  reg [`HMD_RCP_MANT_W-1:0] noise_mr_reg;

  wire signed [SHIFT_W-1:0] s2_shift;
  wire [SHIFT_W-1:0] s2_left;
  wire [SHIFT_W-1:0] s2_right;
  wire [2*S2_W-1:0] s2_wide;
  wire [S2_W:0] s2_biased;
  wire [S2_W:0] s2_rounded;
  wire [S2_W-1:0] s2_value;
  wire noise_hit;

  assign s2_shift  = {{(SHIFT_W - `HMD_BFP_EXP_W - 1) {f_reg[`HMD_BFP_EXP_W-1]}}, f_reg, 1'b0} - S2_OFFSET;
  assign s2_left   = -s2_shift;
  assign s2_right  = s2_shift - 1'b1;
  assign s2_wide   = {{S2_W{1'b0}}, reg_value_reg} << s2_left;
  assign s2_biased = {1'b0, reg_value_reg} + ({{S2_W{1'b0}}, 1'b1} << s2_right);
  assign s2_rounded = s2_biased >> s2_shift;
  assign s2_value  = (s2_shift > 0) ? s2_rounded[S2_W-1:0]
      : ((s2_wide[2*S2_W-1:S2_W] != {S2_W{1'b0}}) ? {S2_W{1'b1}} : s2_wide[S2_W-1:0]);

  // One reciprocal request per group, tagged with the row above every pivot
  assign noise_hit = busy_reg && kbest_reg && !noise_ready_reg && rsp_valid
      && (rsp_tag == {gen_reg, {RCP_TAG_ROW_W{1'b1}}});

  always @(posedge clk) begin
    if (!rst_n) begin
      settle_reg      <= 1'b0;
      noise_req_reg   <= 1'b0;
      noise_ready_reg <= 1'b0;
    end else begin
      settle_reg <= take;
      if (take) begin
        noise_req_reg   <= 1'b0;
        noise_ready_reg <= 1'b0;
      end else begin
        if (settle_reg) begin
          noise_req_reg <= kbest_reg && busy_reg && !killed;
        end else if (noise_grant || killed) begin
          noise_req_reg <= 1'b0;
        end
        if (noise_hit) begin
          noise_ready_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (settle_reg) begin
      s2_reg <= s2_value;
    end
    if (noise_hit) begin
      noise_kr_reg <= rsp_exp;
      noise_mr_reg <= rsp_recip;
    end
  end

  assign s2          = s2_reg;
  assign noise_req   = noise_req_reg;
  assign noise_ready = noise_ready_reg;
  assign noise_kr    = noise_kr_reg;
  assign noise_mr    = noise_mr_reg;

  // Copy dd as the forward substitution completes it
  reg dd_ready_reg;
  reg [NUM_LAYERS*DD_W-1:0] dd_reg;

  always @(posedge clk) begin
    if (!rst_n || take) begin
      dd_ready_reg <= 1'b0;
    end else if (busy_reg && dd_done) begin
      dd_ready_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (busy_reg && dd_done) begin
      dd_reg <= dd_in;
    end
  end

  assign dd_ready = dd_ready_reg;
  assign dd_vec   = dd_reg;

  // Channel-estimate slot, released once by the reads or by a kill
  reg released_reg;
  reg release_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      released_reg <= 1'b0;
      release_reg  <= 1'b0;
    end else begin
      release_reg <= busy_reg && !released_reg && (killed || ce_done);
      if (take) begin
        released_reg <= 1'b0;
      end else if (busy_reg && (killed || ce_done)) begin
        released_reg <= 1'b1;
      end
    end
  end

  assign ce_released = released_reg;
  assign ce_release  = release_reg;

  // Build estimate
  // The sum and the larger of the build and apply times are formed a cycle
  // after the load, from registers. Finish is the predicted end of this
  // group's apply if it starts as soon as its W is ready. It stops at the
  // apply estimate, because none of that apply starts while the group waits
  // in the build for a W slot, and the work ahead of it is counted down in
  // the queued apply cycles already.
  reg load_reg;
  reg [CYCLES_W-1:0] remaining_reg;
  reg [CYCLES_W-1:0] finish_reg;
  reg [CYCLES_W-1:0] charge_reg;
  reg [CYCLES_W-1:0] build_reg;
  reg [CYCLES_W-1:0] apply_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_reg <= 1'b0;
    end else begin
      load_reg <= estimate_load;
    end
  end

  // Count down the build and the predicted finish
  always @(posedge clk) begin
    if (!rst_n) begin
      remaining_reg <= {CYCLES_W{1'b0}};
      finish_reg    <= {CYCLES_W{1'b0}};
    end else begin
      if (estimate_load) begin
        remaining_reg <= estimate_build;
      end else if (remaining_reg != {CYCLES_W{1'b0}}) begin
        remaining_reg <= remaining_reg - 1'b1;
      end

      if (load_reg) begin
        finish_reg <= remaining_reg + apply_reg;
      end else if (finish_reg > apply_reg) begin
        finish_reg <= finish_reg - 1'b1;
      end
    end
  end

  // Hold the loaded times
  always @(posedge clk) begin
    if (estimate_load) begin
      build_reg <= estimate_build;
      apply_reg <= estimate_apply;
    end

    if (load_reg) begin
      charge_reg <= (apply_reg > build_reg) ? apply_reg : build_reg;
    end
  end

  assign remaining = remaining_reg;
  assign finish    = finish_reg;
  assign charge    = charge_reg;
  assign apply     = apply_reg;

  // Descriptor fields used elsewhere
  wire unused_group;

  assign unused_group = &{1'b0, take_desc, s2_rounded[S2_W]};

endmodule
