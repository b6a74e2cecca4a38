// Cholesky group record

`include "hmd_defs.vh"

module hmd_chol_group #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter NUM_BLOCKS = NUM_ANT / `HMD_LANES,
    parameter GEN_W = 4,
    parameter DD_W = 32,
    parameter CYCLES_W = 16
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
    output wire        [                  CYCLES_W-1:0] charge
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
  // group's apply if it starts as soon as its W is ready.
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
      end else if (finish_reg != {CYCLES_W{1'b0}}) begin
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

  // Descriptor fields used elsewhere
  wire unused_group;

  assign unused_group = &{1'b0, take_desc};

endmodule
