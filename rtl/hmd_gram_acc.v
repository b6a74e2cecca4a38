// Gram accumulators

`include "hmd_defs.vh"

module hmd_gram_acc #(
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter SLOTS = NUM_LAYERS / 2,
    parameter PORT_SLOTS = `HMD_MAX_LAYERS / 2,
    parameter SUM_WIDTH = 48,
    parameter ACC_WIDTH = `HMD_ACC_W,
    parameter STEP_WIDTH = $clog2(NUM_LAYERS + 1)
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              clear,
    input  wire [       `HMD_D_LAYERS_W-1:0] layers,
    input  wire [          `HMD_D_REG_W-1:0] reg_value,
    input  wire                              conj_sums,
    input  wire                              res_valid,
    input  wire [            STEP_WIDTH-1:0] res_step,
    input  wire                              res_first,
    input  wire                              res_last,
    input  wire [PORT_SLOTS*2*SUM_WIDTH-1:0] res_sum,
    output wire                              sum_valid,
    output wire [            STEP_WIDTH-1:0] sum_step,
    output wire [       SLOTS*ACC_WIDTH-1:0] sum_re,
    output wire [       SLOTS*ACC_WIDTH-1:0] sum_im
);

  localparam DEPTH = NUM_LAYERS + 1;
  localparam [`HMD_D_LAYERS_W-1:0] HALF_LAYERS = SLOTS[`HMD_D_LAYERS_W-1:0];
  localparam [`HMD_D_LAYERS_W-1:0] LAYER_ONE = 1;
  localparam [STEP_WIDTH-1:0] STEP_ONE = 1;

  reg                        sum_valid_reg;
  reg  [     STEP_WIDTH-1:0] sum_step_reg;

  wire [`HMD_D_LAYERS_W-1:0] tail;
  wire                       diagonal;
  wire [      ACC_WIDTH-1:0] init_re;

  genvar slot;
  genvar position;

  // Size the ring
  // Each slot keeps its entries in a ring that turns once per result, so the
  // oldest entry is always at position 0 and no read multiplexer is needed.
  // The ring is as long as the block's step count.
  assign tail     = (layers > HALF_LAYERS) ? layers : layers - LAYER_ONE;

  // Add the regularization
  // reg enters the two diagonal steps with the first block of the group.
  assign diagonal = res_step <= STEP_ONE;
  assign init_re  = diagonal ? {{(ACC_WIDTH - `HMD_D_REG_W) {1'b0}}, reg_value} : {ACC_WIDTH{1'b0}};

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [      SUM_WIDTH-1:0] result_re;
      wire [      SUM_WIDTH-1:0] result_im;
      wire [      ACC_WIDTH-1:0] addend_im;
      wire [      ACC_WIDTH-1:0] base_re;
      wire [      ACC_WIDTH-1:0] base_im;
      wire [      ACC_WIDTH-1:0] total_re;
      wire [      ACC_WIDTH-1:0] total_im;
      wire [DEPTH*ACC_WIDTH-1:0] ring_re;
      wire [DEPTH*ACC_WIDTH-1:0] ring_im;
      reg  [      ACC_WIDTH-1:0] sum_re_reg;
      reg  [      ACC_WIDTH-1:0] sum_im_reg;
      wire                       unused_high;

      assign result_re = res_sum[slot*2*SUM_WIDTH+:SUM_WIDTH];
      assign result_im = res_sum[slot*2*SUM_WIDTH+SUM_WIDTH+:SUM_WIDTH];

      // A block sum needs at most 36 bits, so the top bits carry only sign.
      assign unused_high = &{
        1'b0, result_re[SUM_WIDTH-1:ACC_WIDTH], result_im[SUM_WIDTH-1:ACC_WIDTH]
      };

      // Accumulate
      // The downlink subtracts the imaginary part, which forms the conjugate
      // sum exactly.
      assign base_re = res_first ? init_re : ring_re[ACC_WIDTH-1:0];
      assign base_im = res_first ? {ACC_WIDTH{1'b0}} : ring_im[ACC_WIDTH-1:0];
      assign addend_im = result_im[ACC_WIDTH-1:0] ^ {ACC_WIDTH{conj_sums}};
      assign total_re = base_re + result_re[ACC_WIDTH-1:0];
      assign total_im = base_im + addend_im + {{(ACC_WIDTH - 1) {1'b0}}, conj_sums};

      // Turn the ring
      for (position = 0; position < DEPTH; position = position + 1) begin : g_position
        localparam integer POSITION = position;
        localparam [`HMD_D_LAYERS_W-1:0] POSITION_INDEX = POSITION[`HMD_D_LAYERS_W-1:0];

        reg  [ACC_WIDTH-1:0] re_reg;
        reg  [ACC_WIDTH-1:0] im_reg;
        wire [ACC_WIDTH-1:0] next_re;
        wire [ACC_WIDTH-1:0] next_im;

        if (position == DEPTH - 1) begin : g_end
          assign next_re = total_re;
          assign next_im = total_im;
        end else begin : g_inner
          assign next_re = (tail == POSITION_INDEX) ? total_re :
              ring_re[(position+1)*ACC_WIDTH+:ACC_WIDTH];
          assign next_im = (tail == POSITION_INDEX) ? total_im :
              ring_im[(position+1)*ACC_WIDTH+:ACC_WIDTH];
        end

        always @(posedge clk) begin
          if (res_valid) begin
            re_reg <= next_re;
            im_reg <= next_im;
          end
        end

        assign ring_re[position*ACC_WIDTH+:ACC_WIDTH] = re_reg;
        assign ring_im[position*ACC_WIDTH+:ACC_WIDTH] = im_reg;
      end

      // Pass on the final sums
      always @(posedge clk) begin
        if (res_valid && res_last) begin
          sum_re_reg <= total_re;
          sum_im_reg <= total_im;
        end
      end

      assign sum_re[slot*ACC_WIDTH+:ACC_WIDTH] = sum_re_reg;
      assign sum_im[slot*ACC_WIDTH+:ACC_WIDTH] = sum_im_reg;
    end

    if (SLOTS < PORT_SLOTS) begin : g_narrow
      wire unused_slots;

      assign unused_slots = &{1'b0, res_sum[PORT_SLOTS*2*SUM_WIDTH-1:SLOTS*2*SUM_WIDTH]};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= res_valid && res_last;
    end
  end

  always @(posedge clk) begin
    if (res_valid && res_last) begin
      sum_step_reg <= res_step;
    end
  end

  assign sum_valid = sum_valid_reg;
  assign sum_step  = sum_step_reg;

endmodule
