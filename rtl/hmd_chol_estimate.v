// Cholesky build estimate

`include "hmd_defs.vh"

module hmd_chol_estimate #(
    parameter NUM_LAYERS = 16,
    parameter CYCLES_W = 16,
    // Derived, leave at default
    parameter BLOCK_COUNT_W = 3,
    parameter POS_W = 7
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 take,
    // Newest group
    input  wire [          `HMD_D_LAYERS_W-1:0] layers,
    input  wire                                 dir,
    input  wire                                 jacobi,
    input  wire                                 kbest,
    input  wire [            `HMD_D_ITER_W-1:0] iter,
    input  wire [           `HMD_D_GSIZE_W-1:0] gsize,
    input  wire [            BLOCK_COUNT_W-1:0] active_blocks,
    input  wire [                    POS_W-1:0] row_cycles,
    // Groups in the build
    input  wire [         `HMD_CHOL_STORES-1:0] busy,
    input  wire                                 head,
    input  wire                                 newest,
    input  wire [`HMD_CHOL_STORES*CYCLES_W-1:0] remaining,
    input  wire [`HMD_CHOL_STORES*CYCLES_W-1:0] finish,
    input  wire [`HMD_CHOL_STORES*CYCLES_W-1:0] charge,
    input  wire [`HMD_CHOL_STORES*CYCLES_W-1:0] apply,
    // Estimate of the newest group, loaded into its record
    output wire [         `HMD_CHOL_STORES-1:0] estimate_load,
    output wire [                 CYCLES_W-1:0] estimate_build,
    output wire [                 CYCLES_W-1:0] estimate_apply,
    // Estimate gate
    output wire [                 CYCLES_W-1:0] build_pending_cycles,
    output wire [                 CYCLES_W-1:0] build_short_cycles
);

  localparam ELEMENT_W = 4;
  localparam DEMAP_WAYS_W = 2;
  localparam [ELEMENT_W-1:0] ESTIMATE_CYCLES = 2;
  localparam ESTIMATE_DELAY = 2;
  localparam [`HMD_CHOL_STORES-1:0] NO_STORE = 0;
  localparam [`HMD_CHOL_STORES-1:0] STORE0_HOT = 1;
  localparam [`HMD_CHOL_STORES-1:0] STORE1_HOT = 2;

  // Build time estimate for the CE gate: pivots, rows and a fixed tail
  // that covers the forward tail, the last W writes and the parameter step.
  localparam [CYCLES_W-1:0] PIVOT_CYCLES = 17;
  localparam [CYCLES_W-1:0] TAIL_CYCLES = 50;
  localparam [CYCLES_W-1:0] PRECODE_CYCLES = 30 + `HMD_LANES;
  localparam [CYCLES_W-1:0] APPLY_UNIT = 168;

  // A Jacobi build writes one W row a cycle, the antenna blocks and R, and
  // waits for the pivots before the parameter step.
  localparam [CYCLES_W-1:0] JACOBI_TAIL_CYCLES = 30;
  localparam [CYCLES_W-1:0] LAYER_ROWS = NUM_LAYERS[CYCLES_W-1:0];

  // A K-best build sorts before every column, finishes its last forward row,
  // copies Z into W a row at a time and writes one record row a layer
  localparam [CYCLES_W-1:0] KB_PIVOT_CYCLES = 27;
  localparam [CYCLES_W-1:0] KB_TAIL_CYCLES = 30;

  // A K-best element takes at least the search interval in apply, and the
  // next group's output waits for the search to drain
  localparam [ELEMENT_W-1:0] KB_INTERVAL = `HMD_KB_INTERVAL;
  localparam [CYCLES_W-1:0] KB_DRAIN_CYCLES = `HMD_KB_TAIL_CYCLES;

  // The largest build estimate of a group of one or two estimate beats:
  // two layers at one antenna block or one layer at two, each at the row
  // period of two blocks (their chunks at the scheduler's NUM_LAYERS / 2
  // slots, or its floor of 8 cycles), in each mode
  localparam [CYCLES_W-1:0] BLOCK_LANES = `HMD_LANES;
  localparam [CYCLES_W-1:0] SHORT_CHUNKS = 2 * BLOCK_LANES / (LAYER_ROWS / 2);
  localparam [CYCLES_W-1:0] SHORT_ROW = (SHORT_CHUNKS > 8) ? SHORT_CHUNKS : 8;
  localparam [CYCLES_W-1:0] SHORT_EXACT = PIVOT_CYCLES * 2 + SHORT_ROW * 2 + TAIL_CYCLES + PRECODE_CYCLES;
  localparam [CYCLES_W-1:0] SHORT_KBEST = KB_PIVOT_CYCLES * 2 + SHORT_ROW * 3 + KB_TAIL_CYCLES;
  localparam [CYCLES_W-1:0] SHORT_JACOBI = ((LAYER_ROWS * 3 > PIVOT_CYCLES * 2) ? LAYER_ROWS * 3 : PIVOT_CYCLES * 2)
      + JACOBI_TAIL_CYCLES;
  localparam [CYCLES_W-1:0] SHORT_SEARCH = (SHORT_EXACT > SHORT_KBEST) ? SHORT_EXACT : SHORT_KBEST;
  localparam [CYCLES_W-1:0] SHORT_BUILD = (SHORT_SEARCH > SHORT_JACOBI) ? SHORT_SEARCH : SHORT_JACOBI;

  // Build estimate of the newest group, formed the cycle after its take
  reg estimate_reg;
  reg [ESTIMATE_DELAY:1] estimate_delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      estimate_reg       <= 1'b0;
      estimate_delay_reg <= {ESTIMATE_DELAY{1'b0}};
    end else begin
      estimate_reg       <= take;
      estimate_delay_reg <= {estimate_delay_reg[1], estimate_reg};
    end
  end

  assign estimate_load = estimate_reg ? (newest ? STORE1_HOT : STORE0_HOT) : NO_STORE;

  // Cycles of the apply array per resource element
  wire [ELEMENT_W-1:0] demap_cycles;
  wire [ELEMENT_W-1:0] matrix_cycles;
  wire [ELEMENT_W-1:0] element_cycles;
  assign demap_cycles = {1'b0, layers[`HMD_D_LAYERS_W-1:DEMAP_WAYS_W]}
      + {{(ELEMENT_W - 1) {1'b0}}, |layers[DEMAP_WAYS_W-1:0]};
  assign matrix_cycles = {{(ELEMENT_W - BLOCK_COUNT_W) {1'b0}}, active_blocks}
      + (jacobi ? {{(ELEMENT_W - `HMD_D_ITER_W) {1'b0}}, iter} + ESTIMATE_CYCLES : {ELEMENT_W{1'b0}});
  assign element_cycles = (!dir && (demap_cycles > matrix_cycles)) ? demap_cycles : matrix_cycles;

  // Cycles per K-best element, apart from the other modes' path
  wire [ELEMENT_W-1:0] kb_element_cycles;
  assign kb_element_cycles = ({{(ELEMENT_W - BLOCK_COUNT_W) {1'b0}}, active_blocks} > KB_INTERVAL)
      ? {{(ELEMENT_W - BLOCK_COUNT_W) {1'b0}}, active_blocks} : KB_INTERVAL;

  // Widen the counts to the cycle width
  wire [CYCLES_W-1:0] layer_count;
  wire [CYCLES_W-1:0] block_total;
  wire [CYCLES_W-1:0] row_total;
  wire [CYCLES_W-1:0] element_total;
  wire [CYCLES_W-1:0] kb_element_total;

  assign layer_count      = {{(CYCLES_W - `HMD_D_LAYERS_W) {1'b0}}, layers};
  assign block_total      = {{(CYCLES_W - BLOCK_COUNT_W) {1'b0}}, active_blocks};
  assign row_total        = {{(CYCLES_W - POS_W) {1'b0}}, row_cycles};
  assign element_total    = {{(CYCLES_W - ELEMENT_W) {1'b0}}, element_cycles};
  assign kb_element_total = {{(CYCLES_W - ELEMENT_W) {1'b0}}, kb_element_cycles};

  wire [CYCLES_W-1:0] jacobi_rows;
  wire [CYCLES_W-1:0] jacobi_pivots;

  assign jacobi_rows   = LAYER_ROWS * (block_total + 1'b1);
  assign jacobi_pivots = PIVOT_CYCLES * layer_count;

  // Estimate the build of the group
  wire [CYCLES_W-1:0] exact_build;
  wire [CYCLES_W-1:0] jacobi_build;
  wire [CYCLES_W-1:0] kbest_build;

  assign exact_build = PIVOT_CYCLES * layer_count + row_total * layer_count + TAIL_CYCLES
      + (dir ? PRECODE_CYCLES : {CYCLES_W{1'b0}});
  assign jacobi_build = ((jacobi_rows > jacobi_pivots) ? jacobi_rows : jacobi_pivots) + JACOBI_TAIL_CYCLES;
  assign kbest_build = KB_PIVOT_CYCLES * layer_count + row_total * (layer_count + 1'b1) + KB_TAIL_CYCLES;
  assign estimate_build = jacobi ? jacobi_build : kbest ? kbest_build : exact_build;

  // Estimate the apply of the group
  // A K-best group is charged its apply and the search drain, because the
  // next group's output leaves only after the search has drained.
  wire [CYCLES_W-1:0] exact_apply;
  wire [CYCLES_W-1:0] kbest_apply;

  assign exact_apply = (APPLY_UNIT * element_total) << gsize;
  assign kbest_apply = ((APPLY_UNIT * kb_element_total) << gsize) + KB_DRAIN_CYCLES;
  assign estimate_apply = kbest ? kbest_apply : exact_apply;

  // Pending cycles for the estimate gate
  // With one group, its build left and the larger of its apply and build,
  // because the next group's apply starts when this group's apply and the
  // next group's build have both ended, and the next group of the same job
  // needs about the same build. With two, the newest group's apply starts
  // when the head's apply and the newest group's build have both ended. The
  // sums are formed from registers.
  //
  // The short report is the same work ahead of a group of one or two
  // estimate beats, whose build is at most the short build above. It
  // judges a beat inside a group at the CE port, which can start such a
  // group, and it counts the youngest group at its apply where its own
  // build estimate is longer.
  reg [CYCLES_W-1:0] base_reg;
  reg [CYCLES_W-1:0] charge_reg;
  reg [CYCLES_W-1:0] short_charge_reg;

  wire both_busy;
  wire youngest;
  wire forming;
  wire [CYCLES_W-1:0] h_finish;
  wire [CYCLES_W-1:0] y_remaining;
  wire [CYCLES_W-1:0] y_apply;

  assign both_busy   = &busy;
  assign youngest    = both_busy ? newest : busy[1];
  assign h_finish    = finish[head*CYCLES_W+:CYCLES_W];
  assign y_remaining = remaining[youngest*CYCLES_W+:CYCLES_W];
  assign y_apply     = apply[youngest*CYCLES_W+:CYCLES_W];

  always @(posedge clk) begin
    base_reg         <= (both_busy && (h_finish > y_remaining)) ? h_finish : y_remaining;
    charge_reg       <= charge[youngest*CYCLES_W+:CYCLES_W];
    short_charge_reg <= (y_apply > SHORT_BUILD) ? y_apply : SHORT_BUILD;
  end

  // Report the most work while the estimate is formed, so that the estimate
  // gate never sees a gap between the Gram stage and the build.
  assign forming = estimate_reg || (|estimate_delay_reg);
  assign build_pending_cycles = !(|busy) ? {CYCLES_W{1'b0}} : forming ? {CYCLES_W{1'b1}} : base_reg + charge_reg;
  assign build_short_cycles = !(|busy) ? {CYCLES_W{1'b0}} : forming ? {CYCLES_W{1'b1}} : base_reg + short_charge_reg;

endmodule
