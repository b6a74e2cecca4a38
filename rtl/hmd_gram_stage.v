// Gram staging and issue

`include "hmd_defs.vh"

module hmd_gram_stage #(
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter SLOTS = NUM_LAYERS / 2,
    parameter PORT_SLOTS = `HMD_MAX_LAYERS / 2,
    parameter TERMS = `HMD_LANES,
    parameter A_WIDTH = `HMD_CHOL_W,
    parameter B_WIDTH = `HMD_WORK_W,
    parameter LAYER_WIDTH = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1,
    parameter STEP_WIDTH = $clog2(NUM_LAYERS + 1)
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  clear,
    input  wire [           `HMD_D_LAYERS_W-1:0] layers,
    input  wire                                  wr_valid,
    input  wire [               LAYER_WIDTH-1:0] wr_layer,
    input  wire [               `HMD_BEAT_W-1:0] wr_data,
    input  wire                                  wr_block_done,
    input  wire                                  wr_group_first,
    input  wire                                  wr_group_last,
    output wire                                  fill_ready,
    input  wire                                  array_busy,
    output wire                                  issue_valid,
    output wire [PORT_SLOTS*TERMS*2*A_WIDTH-1:0] issue_a,
    output wire [PORT_SLOTS*TERMS*2*B_WIDTH-1:0] issue_b,
    output wire [                STEP_WIDTH-1:0] issue_step,
    output wire                                  issue_first,
    output wire                                  issue_last
);

  localparam BEAT_W = `HMD_BEAT_W;
  localparam IQ_W = `HMD_IQ_W;
  localparam [STEP_WIDTH-1:0] STEP_ONE = 1;
  localparam [STEP_WIDTH-1:0] STEP_TWO = 2;
  localparam [`HMD_D_LAYERS_W-1:0] HALF_LAYERS = SLOTS[`HMD_D_LAYERS_W-1:0];

  reg                          fill_full_reg;
  reg                          fill_first_reg;
  reg                          fill_last_reg;
  reg                          comp_busy_reg;
  reg                          comp_first_reg;
  reg                          comp_last_reg;
  reg  [       STEP_WIDTH-1:0] step_reg;
  reg  [       STEP_WIDTH-1:0] step_next;

  wire                         copy;
  wire                         issue_done;
  wire                         second_rows;
  wire [       STEP_WIDTH-1:0] last_step;
  wire [NUM_LAYERS*BEAT_W-1:0] comp_flat;

  genvar column;
  genvar slot;
  genvar term;

  // Fill and copy the block
  // The compute register takes the whole block in one cycle, so the fill
  // register can accept the next block while the array works on this one.
  generate
    for (column = 0; column < NUM_LAYERS; column = column + 1) begin : g_column
      localparam [LAYER_WIDTH-1:0] COLUMN_INDEX = column;

      reg [BEAT_W-1:0] fill_reg;
      reg [BEAT_W-1:0] comp_reg;

      always @(posedge clk) begin
        if (wr_valid && wr_layer == COLUMN_INDEX) begin
          fill_reg <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (copy) begin
          comp_reg <= fill_reg;
        end
      end

      assign comp_flat[column*BEAT_W+:BEAT_W] = comp_reg;
    end
  endgenerate

  // Hand the block to the array
  assign copy       = fill_full_reg && (!comp_busy_reg || issue_done);
  assign fill_ready = !fill_full_reg || copy;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fill_full_reg  <= 1'b0;
      fill_first_reg <= 1'b0;
      fill_last_reg  <= 1'b0;
      comp_busy_reg  <= 1'b0;
      comp_first_reg <= 1'b0;
      comp_last_reg  <= 1'b0;
    end else begin
      fill_full_reg  <= (fill_full_reg && !copy) || (wr_valid && wr_block_done);
      fill_first_reg <= (fill_first_reg && !copy) || (wr_valid && wr_group_first);
      fill_last_reg  <= (fill_last_reg && !copy) || (wr_valid && wr_group_last);
      comp_busy_reg  <= copy || (comp_busy_reg && !issue_done);
      if (copy) begin
        comp_first_reg <= fill_first_reg;
        comp_last_reg  <= fill_last_reg;
      end
    end
  end

  // Schedule the steps
  // Slot s pairs row s with row NUM_LAYERS-1-s. Step 0 and step 1 are the two
  // diagonal entries, so the exponent is known early, then row s and the
  // second row follow. With no more than NUM_LAYERS/2 layers the second row
  // is empty and step 1 is skipped.
  assign second_rows = layers > HALF_LAYERS;
  assign last_step   = (layers == 1) ? {STEP_WIDTH{1'b0}} : layers[STEP_WIDTH-1:0];
  assign issue_valid = comp_busy_reg && !array_busy;
  assign issue_done  = issue_valid && step_reg == last_step;

  always @(*) begin
    step_next = step_reg;
    if (issue_done) begin
      step_next = {STEP_WIDTH{1'b0}};
    end else if (issue_valid) begin
      if (step_reg == {STEP_WIDTH{1'b0}} && !second_rows) begin
        step_next = STEP_TWO;
      end else begin
        step_next = step_reg + STEP_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      step_reg <= {STEP_WIDTH{1'b0}};
    end else begin
      step_reg <= step_next;
    end
  end

  assign issue_step  = step_reg;
  assign issue_first = comp_first_reg;
  assign issue_last  = comp_last_reg;

  // Select the operands
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam integer FIRST_ROW = slot;
      localparam integer SECOND_ROW = NUM_LAYERS - 1 - slot;
      localparam integer FIRST_STEPS = NUM_LAYERS - slot;
      localparam [STEP_WIDTH-1:0] FIRST_END = FIRST_STEPS[STEP_WIDTH-1:0];
      localparam [LAYER_WIDTH-1:0] FIRST_INDEX = FIRST_ROW[LAYER_WIDTH-1:0];
      localparam [LAYER_WIDTH-1:0] SECOND_INDEX = SECOND_ROW[LAYER_WIDTH-1:0];
      localparam [STEP_WIDTH-1:0] FIRST_OFFSET = FIRST_ROW[STEP_WIDTH-1:0];

      reg  [LAYER_WIDTH-1:0] a_column;
      reg  [LAYER_WIDTH-1:0] b_column;
      wire [ STEP_WIDTH-1:0] first_column;
      wire [ STEP_WIDTH-1:0] second_column;
      wire                   unused_columns;
      wire [     BEAT_W-1:0] a_word;
      wire [     BEAT_W-1:0] b_word;

      // Pick the columns of the step
      // Column j of row s is step j - s + 1, column j of the second row is
      // step j + 1, and both stay below NUM_LAYERS.
      assign first_column  = step_reg + FIRST_OFFSET - STEP_ONE;
      assign second_column = step_reg - STEP_ONE;

      always @(*) begin
        if (step_reg == {STEP_WIDTH{1'b0}}) begin
          a_column = FIRST_INDEX;
          b_column = FIRST_INDEX;
        end else if (step_reg == STEP_ONE) begin
          a_column = SECOND_INDEX;
          b_column = SECOND_INDEX;
        end else if (step_reg <= FIRST_END) begin
          a_column = FIRST_INDEX;
          b_column = first_column[LAYER_WIDTH-1:0];
        end else begin
          a_column = SECOND_INDEX;
          b_column = second_column[LAYER_WIDTH-1:0];
        end
      end

      assign unused_columns = &{1'b0, first_column, second_column};

      assign a_word = comp_flat[a_column*BEAT_W+:BEAT_W];
      assign b_word = comp_flat[b_column*BEAT_W+:BEAT_W];

      // Sign-extend each term
      for (term = 0; term < TERMS; term = term + 1) begin : g_term
        localparam A_LSB = (slot * TERMS + term) * 2 * A_WIDTH;
        localparam B_LSB = (slot * TERMS + term) * 2 * B_WIDTH;

        wire [IQ_W-1:0] a_re;
        wire [IQ_W-1:0] a_im;
        wire [IQ_W-1:0] b_re;
        wire [IQ_W-1:0] b_im;

        assign a_re = a_word[term*2*IQ_W+:IQ_W];
        assign a_im = a_word[term*2*IQ_W+IQ_W+:IQ_W];
        assign b_re = b_word[term*2*IQ_W+:IQ_W];
        assign b_im = b_word[term*2*IQ_W+IQ_W+:IQ_W];

        assign issue_a[A_LSB+:2*A_WIDTH] = {
          {(A_WIDTH - IQ_W) {a_im[IQ_W-1]}}, a_im, {(A_WIDTH - IQ_W) {a_re[IQ_W-1]}}, a_re
        };
        assign issue_b[B_LSB+:2*B_WIDTH] = {
          {(B_WIDTH - IQ_W) {b_im[IQ_W-1]}}, b_im, {(B_WIDTH - IQ_W) {b_re[IQ_W-1]}}, b_re
        };
      end
    end

    if (SLOTS < PORT_SLOTS) begin : g_narrow
      assign issue_a[PORT_SLOTS*TERMS*2*A_WIDTH-1:SLOTS*TERMS*2*A_WIDTH] = {
        ((PORT_SLOTS - SLOTS) * TERMS * 2 * A_WIDTH) {1'b0}
      };
      assign issue_b[PORT_SLOTS*TERMS*2*B_WIDTH-1:SLOTS*TERMS*2*B_WIDTH] = {
        ((PORT_SLOTS - SLOTS) * TERMS * 2 * B_WIDTH) {1'b0}
      };
    end
  endgenerate

endmodule
