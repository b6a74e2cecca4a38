// Apply output credits and element counts

`include "hmd_defs.vh"

module hmd_apply_credit #(
    parameter OUT_DEPTH = `HMD_OUT_DEPTH,
    parameter NEED_W = 3,
    // Derived, leave at default
    parameter KB_DEPTH = `HMD_KB_STORE_DEPTH,
    parameter COUNT_W = $clog2(OUT_DEPTH + KB_DEPTH + 1) + 1,
    parameter CREDIT_W = $clog2(OUT_DEPTH + 1),
    parameter KB_CREDIT_W = $clog2(KB_DEPTH + 1)
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    info_slot,
    input  wire                    info_kbest,
    input  wire [      NEED_W-1:0] info_need,
    input  wire                    start,
    input  wire                    start_slot,
    input  wire [  `HMD_CTX_W-1:0] start_ctx,
    input  wire                    start_kbest,
    input  wire [      NEED_W-1:0] start_need,
    input  wire                    cancel,
    input  wire                    cur_slot,
    input  wire [  `HMD_CTX_W-1:0] cur_ctx,
    input  wire                    cur_kbest,
    input  wire [      NEED_W-1:0] cur_need,
    input  wire                    out_credit,
    input  wire                    kb_credit,
    input  wire                    out_elem_done,
    input  wire [  `HMD_CTX_W-1:0] out_elem_ctx,
    input  wire                    out_elem_entry,
    output wire                    take_credit,
    output wire                    cur_credit,
    output wire                    entry_free,
    output wire [`HMD_NUM_CTX-1:0] ctx_counted,
    output wire [    CREDIT_W-1:0] out_backlog
);

  localparam CTX_W = `HMD_CTX_W;
  localparam NUM_CTX = `HMD_NUM_CTX;
  localparam SLOTS = 2;
  localparam integer OUT_CREDITS = OUT_DEPTH;
  localparam [CREDIT_W-1:0] CREDITS = OUT_CREDITS[CREDIT_W-1:0];
  localparam integer KB_STORE_CREDITS = KB_DEPTH;
  localparam [KB_CREDIT_W-1:0] KB_CREDITS = KB_STORE_CREDITS[KB_CREDIT_W-1:0];

  reg  [       CREDIT_W-1:0] credit_reg;
  reg  [    KB_CREDIT_W-1:0] kb_credit_reg;
  reg  [NUM_CTX*COUNT_W-1:0] ctx_count_reg;
  reg  [  SLOTS*COUNT_W-1:0] entry_count_reg;
  wire                       kb_credit_free;

  // Check the credits of the element's store
  // A K-best element leaves apply for the search and takes one credit of
  // the K-best store instead of room in the output buffer.
  assign kb_credit_free = kb_credit_reg != {KB_CREDIT_W{1'b0}};
  assign take_credit = info_kbest ? kb_credit_free : (credit_reg >= {{(CREDIT_W - NEED_W) {1'b0}}, info_need});
  assign cur_credit = cur_kbest ? kb_credit_free : (credit_reg >= {{(CREDIT_W - NEED_W) {1'b0}}, cur_need});
  assign entry_free = entry_count_reg[info_slot*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}};

  // Count output buffer credits in beats
  wire [CREDIT_W-1:0] start_beats;
  wire [CREDIT_W-1:0] cancel_beats;

  assign start_beats  = (start && !start_kbest) ? {{(CREDIT_W - NEED_W) {1'b0}}, start_need} : {CREDIT_W{1'b0}};
  assign cancel_beats = (cancel && !cur_kbest) ? {{(CREDIT_W - NEED_W) {1'b0}}, cur_need} : {CREDIT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= CREDITS;
    end else begin
      credit_reg <= credit_reg - start_beats + cancel_beats + {{(CREDIT_W - 1) {1'b0}}, out_credit};
    end
  end

  // Count the beats owed to the output buffer
  // The count mirrors the credits in use, in a register of its own, so that
  // the estimate gate reads it without a subtraction in front of its sum.
  reg [CREDIT_W-1:0] backlog_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      backlog_reg <= {CREDIT_W{1'b0}};
    end else begin
      backlog_reg <= backlog_reg + start_beats - cancel_beats - {{(CREDIT_W - 1) {1'b0}}, out_credit};
    end
  end

  assign out_backlog = backlog_reg;

  // Count K-best store credits in elements
  wire kb_start;
  wire kb_cancel;

  assign kb_start  = start && start_kbest;
  assign kb_cancel = cancel && cur_kbest;

  always @(posedge clk) begin
    if (!rst_n) begin
      kb_credit_reg <= KB_CREDITS;
    end else begin
      kb_credit_reg <= kb_credit_reg - {{(KB_CREDIT_W - 1) {1'b0}}, kb_start}
          + {{(KB_CREDIT_W - 1) {1'b0}}, kb_cancel} + {{(KB_CREDIT_W - 1) {1'b0}}, kb_credit};
    end
  end

  // Count elements in flight
  // An element counts from its first beat until egress reports it done,
  // from the output buffer or from the K-best store. A slot is taken again
  // only at zero, so its demapper and search entries keep the previous
  // group's values to the end.
  always @(posedge clk) begin : b_counts
    integer c;

    if (!rst_n) begin
      ctx_count_reg   <= {(NUM_CTX * COUNT_W) {1'b0}};
      entry_count_reg <= {(SLOTS * COUNT_W) {1'b0}};
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        ctx_count_reg[c*COUNT_W+:COUNT_W] <= ctx_count_reg[c*COUNT_W+:COUNT_W]
            + {{(COUNT_W - 1) {1'b0}}, start && (start_ctx == c[CTX_W-1:0])}
            - {{(COUNT_W - 1) {1'b0}}, cancel && (cur_ctx == c[CTX_W-1:0])}
            - {{(COUNT_W - 1) {1'b0}}, out_elem_done && (out_elem_ctx == c[CTX_W-1:0])};
      end
      for (c = 0; c < SLOTS; c = c + 1) begin
        entry_count_reg[c*COUNT_W+:COUNT_W] <= entry_count_reg[c*COUNT_W+:COUNT_W]
            + {{(COUNT_W - 1) {1'b0}}, start && (start_slot == c[0])}
            - {{(COUNT_W - 1) {1'b0}}, cancel && (cur_slot == c[0])}
            - {{(COUNT_W - 1) {1'b0}}, out_elem_done && (out_elem_entry == c[0])};
      end
    end
  end

  // Mark the contexts with elements in flight
  genvar ctx;

  generate
    for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin : g_counted
      assign ctx_counted[ctx] = ctx_count_reg[ctx*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}};
    end
  endgenerate

endmodule
