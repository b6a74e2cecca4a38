// Ingest admission order

`include "hmd_defs.vh"

module hmd_ingest_order (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [`HMD_NUM_CTX-1:0] ctx_valid,
    input  wire [`HMD_NUM_CTX-1:0] ctx_dir,
    input  wire [`HMD_NUM_CTX-1:0] ce_ended,
    input  wire [`HMD_NUM_CTX-1:0] rx_ended,
    input  wire [`HMD_NUM_CTX-1:0] sym_ended,
    // Oldest unfinished job of each port and the job behind it
    output reg                     ce_oldest_valid,
    output reg  [  `HMD_CTX_W-1:0] ce_oldest_ctx,
    output reg                     ce_behind_valid,
    output reg  [  `HMD_CTX_W-1:0] ce_behind_ctx,
    output reg                     rx_oldest_valid,
    output reg  [  `HMD_CTX_W-1:0] rx_oldest_ctx,
    output reg                     rx_behind_valid,
    output reg  [  `HMD_CTX_W-1:0] rx_behind_ctx,
    output reg                     sym_oldest_valid,
    output reg  [  `HMD_CTX_W-1:0] sym_oldest_ctx,
    output reg                     sym_behind_valid,
    output reg  [  `HMD_CTX_W-1:0] sym_behind_ctx,
    // Sample buffer writer
    output wire [`HMD_NUM_CTX-1:0] writer_ended,
    output wire                    writer_rx,
    output wire                    writer_sym,
    output wire [  `HMD_CTX_W-1:0] writer_ctx_out
);

  localparam CTX_W = `HMD_CTX_W;
  localparam NUM_CTX = `HMD_NUM_CTX;
  localparam ORDER_DEPTH = `HMD_NUM_CTX;
  localparam ORDER_COUNT_W = 3;
  localparam ORDER_INDEX_W = CTX_W;

  reg     [      NUM_CTX-1:0] ctx_valid_old_reg;
  reg     [        CTX_W-1:0] order_ctx_reg        [0:ORDER_DEPTH-1];
  reg     [        CTX_W-1:0] order_ctx_next       [0:ORDER_DEPTH-1];
  reg     [ORDER_COUNT_W-1:0] order_count_reg;
  reg     [ORDER_COUNT_W-1:0] order_count_next;
  reg     [        CTX_W-1:0] admit_ctx;
  reg     [        CTX_W-1:0] scan_ctx;
  reg                         writer_valid;
  reg     [        CTX_W-1:0] writer_ctx;

  wire    [      NUM_CTX-1:0] admitted;
  reg                         writer_rx_reg;
  reg                         writer_sym_reg;
  reg     [        CTX_W-1:0] writer_ctx_reg;

  integer                     admit_index;
  integer                     order_index;
  integer                     copy_index;
  integer                     scan_index;

  // Track admission order
  // The list holds the admitted contexts, oldest first, and drops a context
  // when it is freed. It names the oldest unfinished job of every port, and
  // the job that writes the sample buffer, which may use either the RX or
  // the SYM port.
  assign admitted = ctx_valid & ~ctx_valid_old_reg;

  always @(*) begin
    admit_ctx = {CTX_W{1'b0}};
    for (admit_index = NUM_CTX - 1; admit_index >= 0; admit_index = admit_index - 1) begin
      if (admitted[admit_index]) begin
        admit_ctx = admit_index[CTX_W-1:0];
      end
    end
  end

  always @(*) begin
    order_count_next = {ORDER_COUNT_W{1'b0}};
    for (order_index = 0; order_index < ORDER_DEPTH; order_index = order_index + 1) begin
      order_ctx_next[order_index] = order_ctx_reg[order_index];
    end

    for (order_index = 0; order_index < ORDER_DEPTH; order_index = order_index + 1) begin
      if ((order_index < order_count_reg) && ctx_valid[order_ctx_reg[order_index]]) begin
        order_ctx_next[order_count_next[ORDER_INDEX_W-1:0]] = order_ctx_reg[order_index];
        order_count_next = order_count_next + 1'b1;
      end
    end

    if ((admitted != {NUM_CTX{1'b0}}) && (order_count_next < ORDER_DEPTH)) begin
      order_ctx_next[order_count_next[ORDER_INDEX_W-1:0]] = admit_ctx;
      order_count_next = order_count_next + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_old_reg <= {NUM_CTX{1'b0}};
      order_count_reg   <= {ORDER_COUNT_W{1'b0}};
    end else begin
      ctx_valid_old_reg <= ctx_valid;
      order_count_reg   <= order_count_next;
    end
  end

  always @(posedge clk) begin
    for (copy_index = 0; copy_index < ORDER_DEPTH; copy_index = copy_index + 1) begin
      order_ctx_reg[copy_index] <= order_ctx_next[copy_index];
    end
  end

  // Find the oldest unfinished jobs and the jobs behind them
  // Scan from the youngest entry so that the oldest match is kept, and the
  // match it replaces is the one behind it.
  always @(*) begin
    ce_oldest_valid  = 1'b0;
    ce_oldest_ctx    = {CTX_W{1'b0}};
    rx_oldest_valid  = 1'b0;
    rx_oldest_ctx    = {CTX_W{1'b0}};
    sym_oldest_valid = 1'b0;
    sym_oldest_ctx   = {CTX_W{1'b0}};
    ce_behind_valid  = 1'b0;
    ce_behind_ctx    = {CTX_W{1'b0}};
    rx_behind_valid  = 1'b0;
    rx_behind_ctx    = {CTX_W{1'b0}};
    sym_behind_valid = 1'b0;
    sym_behind_ctx   = {CTX_W{1'b0}};
    writer_valid     = 1'b0;
    writer_ctx       = {CTX_W{1'b0}};

    for (scan_index = ORDER_DEPTH - 1; scan_index >= 0; scan_index = scan_index - 1) begin
      scan_ctx = order_ctx_reg[scan_index];
      if ((scan_index < order_count_reg) && ctx_valid[scan_ctx]) begin
        if (!ce_ended[scan_ctx]) begin
          ce_behind_valid = ce_oldest_valid;
          ce_behind_ctx   = ce_oldest_ctx;
          ce_oldest_valid = 1'b1;
          ce_oldest_ctx   = scan_ctx;
        end
        if ((ctx_dir[scan_ctx] == `HMD_DIR_UL) && !rx_ended[scan_ctx]) begin
          rx_behind_valid = rx_oldest_valid;
          rx_behind_ctx   = rx_oldest_ctx;
          rx_oldest_valid = 1'b1;
          rx_oldest_ctx   = scan_ctx;
        end
        if ((ctx_dir[scan_ctx] == `HMD_DIR_DL) && !sym_ended[scan_ctx]) begin
          sym_behind_valid = sym_oldest_valid;
          sym_behind_ctx   = sym_oldest_ctx;
          sym_oldest_valid = 1'b1;
          sym_oldest_ctx   = scan_ctx;
        end
        if (!writer_ended[scan_ctx]) begin
          writer_valid = 1'b1;
          writer_ctx   = scan_ctx;
        end
      end
    end
  end

  // Pick the writing port
  // A job leaves the sample buffer's writer when it ends on its writing port
  // or its context is freed. The choice is registered to keep the context
  // scan off the ports' judging logic. It lags by one cycle, which is safe
  // because a job that has ended on its port is no longer that port's head,
  // so the old writer cannot match a head in that cycle.
  assign writer_ended = ~ctx_valid | (ctx_dir & sym_ended) | (~ctx_dir & rx_ended);

  always @(posedge clk) begin
    if (!rst_n) begin
      writer_rx_reg  <= 1'b0;
      writer_sym_reg <= 1'b0;
    end else begin
      writer_rx_reg  <= writer_valid && (ctx_dir[writer_ctx] == `HMD_DIR_UL);
      writer_sym_reg <= writer_valid && (ctx_dir[writer_ctx] == `HMD_DIR_DL);
    end
  end

  always @(posedge clk) begin
    writer_ctx_reg <= writer_ctx;
  end

  assign writer_rx      = writer_rx_reg;
  assign writer_sym     = writer_sym_reg;
  assign writer_ctx_out = writer_ctx_reg;

endmodule
