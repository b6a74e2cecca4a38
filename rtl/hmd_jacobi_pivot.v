// Jacobi diagonal reciprocals

`include "hmd_defs.vh"

module hmd_jacobi_pivot #(
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter ROW_INDEX_W = 4,
    parameter GEN_W = `HMD_RCP_TAG_W - ROW_INDEX_W,
    parameter DD_OUT_W = 32
) (
    input  wire                                  clk,
    input  wire                                  clear,
    input  wire                                  take,
    input  wire                                  run,
    input  wire [                     GEN_W-1:0] gen,
    input  wire [           `HMD_D_LAYERS_W-1:0] layers,
    input  wire [                NUM_LAYERS-1:0] layer_mask,
    input  wire [    NUM_LAYERS*`HMD_CHOL_W-1:0] diagonal,
    // Reciprocal requests
    output wire                                  req_valid,
    input  wire                                  req_ready,
    output wire [             `HMD_RCP_IN_W-1:0] req_value,
    output wire [            `HMD_RCP_TAG_W-1:0] req_tag,
    input  wire                                  rsp_valid,
    input  wire [            `HMD_RCP_TAG_W-1:0] rsp_tag,
    input  wire [            `HMD_RCP_EXP_W-1:0] rsp_exp,
    input  wire [           `HMD_RCP_MANT_W-1:0] rsp_recip,
    // Results of every layer
    output wire                                  accept,
    output wire [               ROW_INDEX_W-1:0] accept_layer,
    output wire [                NUM_LAYERS-1:0] mr_valid,
    output wire [NUM_LAYERS*`HMD_RCP_MANT_W-1:0] mr_vec,
    output wire [ NUM_LAYERS*`HMD_RCP_EXP_W-1:0] k_vec,
    output wire [       NUM_LAYERS*DD_OUT_W-1:0] dd_vec,
    output wire                                  dd_ready
);

  localparam C_W = `HMD_CHOL_W;
  localparam MANT_W = `HMD_RCP_MANT_W;
  localparam EXP_W = `HMD_RCP_EXP_W;
  localparam ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;
  localparam DD_SHIFT = 10;
  localparam DD_W = MANT_W + DD_SHIFT + 1;
  localparam [C_W-1:0] DIAG_MIN = `HMD_JAC_DIAG_MIN;

  genvar layer;
  integer req_index;

  wire [ROW_W-1:0] rsp_layer;

  // Request the reciprocal of P[l] = max(A[l][l], 2^5), one layer a cycle
  // The requests carry the generation with its top bit inverted, so that the
  // pivot results of the same group, which the factorization tags with the
  // plain generation, never match them.
  reg [`HMD_D_LAYERS_W-1:0] req_next_reg;
  reg req_valid_reg;
  reg [`HMD_RCP_IN_W-1:0] req_value_reg;
  reg [`HMD_RCP_TAG_W-1:0] req_tag_reg;
  reg [C_W-1:0] req_diagonal;

  wire [GEN_W-1:0] tag_gen;
  wire req_load;

  assign tag_gen  = {!gen[GEN_W-1], gen[GEN_W-2:0]};
  assign req_load = run && (req_next_reg < layers) && (!req_valid_reg || req_ready);

  always @(*) begin
    req_diagonal = {C_W{1'b0}};
    for (req_index = 0; req_index < NUM_LAYERS; req_index = req_index + 1) begin
      if (req_next_reg[ROW_W-1:0] == req_index[ROW_W-1:0]) begin
        req_diagonal = diagonal[req_index*C_W+:C_W];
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
      req_next_reg <= {`HMD_D_LAYERS_W{1'b0}};
    end else if (req_load) begin
      req_next_reg <= req_next_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (req_load) begin
      req_value_reg <= (req_diagonal[C_W-1] || (req_diagonal < DIAG_MIN))
          ? {{(`HMD_RCP_IN_W - C_W) {1'b0}}, DIAG_MIN} : {{(`HMD_RCP_IN_W - C_W) {1'b0}}, req_diagonal};
      req_tag_reg <= {tag_gen, req_next_reg[ROW_INDEX_W-1:0]};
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
  wire [DD_W-1:0] dd_bias;
  wire [DD_W-1:0] dd_sum;
  wire [DD_W-1:0] dd_shifted;
  wire [DD_OUT_W-1:0] dd_value;

  assign rsp_layer = rsp_tag_reg[ROW_W-1:0];
  assign accept = run && rsp_valid_reg && (rsp_tag_reg[`HMD_RCP_TAG_W-1:ROW_INDEX_W] == tag_gen)
      && ({1'b0, rsp_tag_reg[ROW_INDEX_W-1:0]} < layers)
      && !mr_valid[rsp_layer];

  assign dd_bias = (rsp_exp_reg == {EXP_W{1'b0}}) ? {DD_W{1'b0}}
      : ({{(DD_W - 1) {1'b0}}, 1'b1} << {rsp_exp_reg, 1'b0}) >> 1;
  assign dd_sum = {1'b0, rsp_recip_reg, {DD_SHIFT{1'b0}}} + dd_bias;
  assign dd_shifted = dd_sum >> {rsp_exp_reg, 1'b0};
  assign dd_value = (dd_shifted[DD_W-1:DD_OUT_W] != {(DD_W - DD_OUT_W) {1'b0}}) ? {DD_OUT_W{1'b1}}
      : dd_shifted[DD_OUT_W-1:0];


  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_layer
      localparam [ROW_W-1:0] LAYER_ID = layer;

      reg valid_reg;
      reg [MANT_W-1:0] mr_reg;
      reg [EXP_W-1:0] k_reg;
      reg [DD_OUT_W-1:0] dd_reg;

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
      assign dd_vec[layer*DD_OUT_W+:DD_OUT_W] = dd_reg;
    end
  endgenerate

  // Report dd once every layer has its result
  reg dd_ready_reg;

  always @(posedge clk) begin
    if (clear || take) begin
      dd_ready_reg <= 1'b0;
    end else begin
      dd_ready_reg <= run && ((mr_valid | ~layer_mask) == {NUM_LAYERS{1'b1}});
    end
  end

  assign dd_ready = dd_ready_reg;

  generate
    if (ROW_W < ROW_INDEX_W) begin : g_narrow_layer
      assign accept_layer = {{(ROW_INDEX_W - ROW_W) {1'b0}}, rsp_layer};
    end else begin : g_full_layer
      assign accept_layer = rsp_layer;
    end
  endgenerate

endmodule
