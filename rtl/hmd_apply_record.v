// Apply record decode

`include "hmd_defs.vh"

module hmd_apply_record #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter LEN_W = 4,
    parameter BYTES_W = 8,
    parameter NEED_W = 3,
    parameter COST_W = 4,
    parameter PASSES_W = 3,
    parameter BLOCK_W = $clog2(`HMD_MAX_BLOCKS),
    parameter STEPS_W = BLOCK_W,
    parameter ORDER_W = `HMD_MAX_BLOCKS * BLOCK_W,
    parameter CYCLES_W = 13
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [    `HMD_NUM_CTX-1:0] kill,
    input  wire                        take,
    input  wire                        app_valid,
    input  wire                        app_slot,
    input  wire [      `HMD_REC_W-1:0] app_rec,
    output wire                        info_valid,
    output wire                        info_slot,
    output wire [      `HMD_CTX_W-1:0] info_ctx,
    output wire [  `HMD_U_GROUP_W-1:0] info_group,
    output wire                        info_tx,
    output wire                        info_jacobi,
    output wire                        info_kbest,
    output wire [   `HMD_R_ITER_W-1:0] info_iter,
    output wire [ `HMD_D_LAYERS_W-1:0] info_layers,
    output wire [NUM_LAYERS*LEN_W-1:0] info_len,
    output wire [         BYTES_W-1:0] info_bytes,
    output wire [          NEED_W-1:0] info_need,
    output wire [          COST_W-1:0] info_cost,
    output wire [        PASSES_W-1:0] info_passes,
    output wire [         ORDER_W-1:0] info_order,
    output wire [         STEPS_W-1:0] info_steps,
    output wire [        CYCLES_W-1:0] info_cycles
);

  localparam NUM_BLOCKS = NUM_ANT / `HMD_LANES;
  localparam CTX_W = `HMD_CTX_W;
  localparam ITER_W = `HMD_R_ITER_W;
  localparam LAYERS_W = `HMD_D_LAYERS_W;
  localparam MOD_W = 2;
  localparam BLOCK_COUNT_W = $clog2(`HMD_MAX_BLOCKS + 1);
  localparam PASSES_WIDE_W = LAYERS_W + 1;
  localparam [`HMD_MAX_BLOCKS-1:0] BLOCK_MASK = {`HMD_MAX_BLOCKS{1'b1}} >> (`HMD_MAX_BLOCKS - NUM_BLOCKS);

  // An uplink element of more than one beat of bytes takes two output beats
  localparam [BYTES_W-1:0] BEAT_BYTES = `HMD_KEEP_W;
  localparam [LEN_W-1:0] SYMBOL_BYTES = 4;
  localparam [LEN_W-1:0] QPSK_BYTES = 2;
  localparam [NEED_W-1:0] NEED_ONE = 1;
  localparam [NEED_W-1:0] NEED_TWO = 2;
  localparam [COST_W-1:0] ESTIMATE_COST = 2;
  localparam [COST_W-1:0] KB_INTERVAL = `HMD_KB_INTERVAL;

  // Apply cycles of one element cost unit over a group of 14 x 12 elements
  localparam [CYCLES_W-1:0] GROUP_ELEMENTS_12 = `HMD_SYMBOLS * 12;

  // The demapper takes up to four layers a cycle
  localparam DEMAP_WAYS = (NUM_LAYERS < 4) ? NUM_LAYERS : 4;
  localparam WAYS_LOG2 = $clog2(DEMAP_WAYS);
  localparam integer WAYS_LESS_ONE = DEMAP_WAYS - 1;
  localparam [PASSES_WIDE_W-1:0] WAYS_ROUND = WAYS_LESS_ONE[PASSES_WIDE_W-1:0];

  // Fields of the record
  // A near-singular group of a Jacobi job was built as an exact group, and
  // it is applied as one.
  wire [       LAYERS_W-1:0] rec_layers;
  wire [`HMD_MAX_BLOCKS-1:0] rec_block_bits;
  wire [ `HMD_R_GSIZE_W-1:0] rec_gsize;
  wire                       rec_tx;
  wire                       rec_jacobi;
  wire                       rec_kbest;
  wire [         ITER_W-1:0] rec_iter;

  assign rec_layers     = app_rec[`HMD_R_LAYERS_LSB+:LAYERS_W];
  assign rec_block_bits = app_rec[`HMD_R_BLOCKS_LSB+:`HMD_MAX_BLOCKS] & BLOCK_MASK;
  assign rec_gsize      = app_rec[`HMD_R_GSIZE_LSB+:`HMD_R_GSIZE_W];
  assign rec_tx         = app_rec[`HMD_R_DIR_BIT];
  assign rec_kbest      = app_rec[`HMD_R_KBEST_BIT] && !rec_tx;
  assign rec_jacobi     = app_rec[`HMD_R_MODE_BIT] && !rec_tx && !app_rec[`HMD_R_NS_BIT] && !rec_kbest;
  assign rec_iter       = app_rec[`HMD_R_ITER_LSB+:ITER_W];

  // Size the element and list the active blocks in ascending order
  reg [NUM_LAYERS*LEN_W-1:0] rec_len;
  reg [         BYTES_W-1:0] rec_bytes;
  reg [   BLOCK_COUNT_W-1:0] rec_blocks;
  reg [         ORDER_W-1:0] rec_order;

  always @(*) begin : b_record
    integer l;
    integer b;

    rec_len   = {(NUM_LAYERS * LEN_W) {1'b0}};
    rec_bytes = {BYTES_W{1'b0}};
    for (l = 0; l < NUM_LAYERS; l = l + 1) begin
      if (l < rec_layers) begin
        if (app_rec[`HMD_R_OUTSEL_BIT]) begin
          rec_len[l*LEN_W+:LEN_W] = SYMBOL_BYTES;
        end else begin
          rec_len[l*LEN_W+:LEN_W] = {1'b0, app_rec[`HMD_R_MOD_LSB+MOD_W*l+:MOD_W], 1'b0} + QPSK_BYTES;
        end
      end
      rec_bytes = rec_bytes + {{(BYTES_W - LEN_W) {1'b0}}, rec_len[l*LEN_W+:LEN_W]};
    end

    rec_blocks = {BLOCK_COUNT_W{1'b0}};
    rec_order  = {ORDER_W{1'b0}};
    for (b = 0; b < `HMD_MAX_BLOCKS; b = b + 1) begin
      if (rec_block_bits[b]) begin
        rec_order[rec_blocks[BLOCK_W-1:0]*BLOCK_W+:BLOCK_W] = b[BLOCK_W-1:0];
      end
      rec_blocks = rec_blocks + {{(BLOCK_COUNT_W - 1) {1'b0}}, rec_block_bits[b]};
    end
  end

  // Work out the cost of one element
  // The demapper spends one cycle per group of layers on an uplink element
  // and one per block of a downlink element. An element holds the array for
  // the larger of its array issues and its demapper cycles. A Jacobi element
  // issues its blocks, the initial estimate and K iterations. A K-best
  // element skips the demapper and is paced by the search interval instead.
  wire [PASSES_WIDE_W-1:0] rec_passes_wide;
  wire [     PASSES_W-1:0] rec_passes;
  wire [       COST_W-1:0] rec_block_cost;
  wire [       COST_W-1:0] rec_loop_cost;
  wire [       COST_W-1:0] rec_exact_cost;
  wire [       COST_W-1:0] rec_cost;
  wire [       NEED_W-1:0] rec_need;
  wire [     CYCLES_W-1:0] rec_cycles;

  assign rec_passes_wide = ({1'b0, rec_layers} + WAYS_ROUND) >> WAYS_LOG2;
  assign rec_passes = rec_passes_wide[PASSES_W-1:0];
  assign rec_block_cost = {{(COST_W - BLOCK_COUNT_W) {1'b0}}, rec_blocks};
  assign rec_loop_cost   = rec_jacobi
      ? rec_block_cost + {{(COST_W - ITER_W) {1'b0}}, rec_iter} + ESTIMATE_COST
      : rec_block_cost;
  assign rec_exact_cost = rec_tx ? rec_block_cost
                        : ({1'b0, rec_passes} > rec_loop_cost) ? {1'b0, rec_passes} : rec_loop_cost;
  assign rec_cost = !rec_kbest ? rec_exact_cost
                  : (rec_block_cost > KB_INTERVAL) ? rec_block_cost : KB_INTERVAL;
  assign rec_need = rec_tx ? rec_blocks : (rec_bytes > BEAT_BYTES) ? NEED_TWO : NEED_ONE;

  // Count 14 x S elements at their cost
  assign rec_cycles = ({{(CYCLES_W - COST_W) {1'b0}}, rec_cost} * GROUP_ELEMENTS_12) << rec_gsize;

  // Register the record
  // The take decision uses these values one cycle after the record appears.
  // A slot offered, not killed and not taken in one cycle is still offered
  // in the next, so the registered record is the one on app_rec then.
  reg                        valid_reg;
  reg                        slot_reg;
  reg [           CTX_W-1:0] ctx_reg;
  reg [  `HMD_U_GROUP_W-1:0] group_reg;
  reg                        tx_reg;
  reg                        jacobi_reg;
  reg                        kbest_reg;
  reg [          ITER_W-1:0] iter_reg;
  reg [        LAYERS_W-1:0] layers_reg;
  reg [NUM_LAYERS*LEN_W-1:0] len_reg;
  reg [         BYTES_W-1:0] bytes_reg;
  reg [          NEED_W-1:0] need_reg;
  reg [          COST_W-1:0] cost_reg;
  reg [        PASSES_W-1:0] passes_reg;
  reg [         ORDER_W-1:0] order_reg;
  reg [         STEPS_W-1:0] steps_reg;
  reg [        CYCLES_W-1:0] cycles_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= app_valid && !kill[app_rec[`HMD_R_CTX_LSB+:CTX_W]] && !take;
    end
  end

  always @(posedge clk) begin
    slot_reg   <= app_slot;
    ctx_reg    <= app_rec[`HMD_R_CTX_LSB+:CTX_W];
    group_reg  <= app_rec[`HMD_R_GROUP_LSB+:`HMD_U_GROUP_W];
    tx_reg     <= rec_tx;
    jacobi_reg <= rec_jacobi;
    kbest_reg  <= rec_kbest;
    iter_reg   <= rec_iter;
    layers_reg <= rec_layers;
    len_reg    <= rec_len;
    bytes_reg  <= rec_bytes;
    need_reg   <= rec_need;
    cost_reg   <= rec_cost;
    passes_reg <= rec_tx ? {{(PASSES_W - 1) {1'b0}}, 1'b1} : rec_passes;
    order_reg  <= rec_order;
    steps_reg  <= rec_blocks[STEPS_W-1:0] - {{(STEPS_W - 1) {1'b0}}, 1'b1};
    cycles_reg <= rec_cycles;
  end

  assign info_valid  = valid_reg;
  assign info_slot   = slot_reg;
  assign info_ctx    = ctx_reg;
  assign info_group  = group_reg;
  assign info_tx     = tx_reg;
  assign info_jacobi = jacobi_reg;
  assign info_kbest  = kbest_reg;
  assign info_iter   = iter_reg;
  assign info_layers = layers_reg;
  assign info_len    = len_reg;
  assign info_bytes  = bytes_reg;
  assign info_need   = need_reg;
  assign info_cost   = cost_reg;
  assign info_passes = passes_reg;
  assign info_order  = order_reg;
  assign info_steps  = steps_reg;
  assign info_cycles = cycles_reg;

  wire unused_record;
  assign unused_record = ^{app_rec, rec_passes_wide};

endmodule
