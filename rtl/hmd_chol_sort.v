// K-best pivot choice

`include "hmd_defs.vh"

module hmd_chol_sort #(
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter SLOTS = NUM_LAYERS / 2,
    parameter UPPER = NUM_LAYERS * (NUM_LAYERS + 1) / 2,
    parameter A_WORD_W = 2 * `HMD_CHOL_W,
    parameter ROW_INDEX_W = 4,
    parameter PART_W = 42,
    parameter TH_W = `HMD_CHOL_W + `HMD_PIVOT_REL_SHIFT,
    parameter KB_ROWS = (NUM_LAYERS < `HMD_KB_MAX_LAYERS) ? NUM_LAYERS : `HMD_KB_MAX_LAYERS
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  flush,
    // Group start
    input  wire                                  take,
    input  wire        [     UPPER*A_WORD_W-1:0] take_a,
    input  wire                                  kbest,
    input  wire        [    `HMD_D_LAYERS_W-1:0] layers,
    input  wire        [       KB_ROWS*TH_W-1:0] th_vec,
    // Column writes of the factorization
    input  wire                                  lcol_we,
    input  wire                                  lcol_pass,
    input  wire        [     SLOTS*A_WORD_W-1:0] lcol_data,
    // Pivot choice before each column
    input  wire                                  compare,
    input  wire        [        ROW_INDEX_W-1:0] col,
    output wire        [         NUM_LAYERS-1:0] open,
    output wire                                  pick,
    output wire signed [             PART_W-1:0] pick_pivot,
    output wire        [               TH_W-1:0] pick_th,
    output wire        [        ROW_INDEX_W-1:0] read_layer,
    // Sorted order, by position
    output wire        [KB_ROWS*ROW_INDEX_W-1:0] perm_vec
);

  localparam C_W = `HMD_CHOL_W;
  localparam KB_ROW_W = (KB_ROWS > 1) ? $clog2(KB_ROWS) : 1;
  localparam PIVOT_SHIFT = 16;
  localparam WAYS = 8;
  localparam SQUARE_W = 2 * C_W;
  localparam SQUARE_SPLIT = 9;
  localparam HIGH_W = C_W + C_W - SQUARE_SPLIT;
  localparam LOW_W = C_W + SQUARE_SPLIT + 1;

  genvar lane;
  genvar row;

  function integer diagonal_index;
    input integer i;
    begin
      diagonal_index = i * NUM_LAYERS - i * (i - 1) / 2;
    end
  endfunction

  // Diagonals a[u] = A[u][u] * 2^16 - sum of |Lc[u][k]|^2
  // Each lane squares its L column word over two stages, and the open
  // diagonals are final one cycle after the last pass.
  reg [1:0] square_valid_reg;
  reg [1:0] square_pass_reg;
  reg [SLOTS*2*SQUARE_W-1:0] square_reg;
  reg [SLOTS*2*(HIGH_W+LOW_W)-1:0] piece_reg;
  wire [WAYS*PART_W-1:0] diag;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      square_valid_reg <= 2'b00;
    end else begin
      square_valid_reg <= {square_valid_reg[0], lcol_we && kbest};
    end
    square_pass_reg <= {square_pass_reg[0], lcol_pass};
  end

  generate
    for (lane = 0; lane < 2 * SLOTS; lane = lane + 1) begin : g_square
      localparam PIECE_BASE = lane * (HIGH_W + LOW_W);

      wire signed [C_W-1:0] value;
      wire signed [HIGH_W-1:0] high;
      wire signed [LOW_W-1:0] low;

      assign value = lcol_data[lane*C_W+:C_W];
      assign high  = piece_reg[PIECE_BASE+:HIGH_W];
      assign low   = piece_reg[PIECE_BASE+HIGH_W+:LOW_W];

      always @(posedge clk) begin
        piece_reg[PIECE_BASE+:HIGH_W] <= value * $signed(value[C_W-1:SQUARE_SPLIT]);
        piece_reg[PIECE_BASE+HIGH_W+:LOW_W] <= value * $signed({1'b0, value[SQUARE_SPLIT-1:0]});
        square_reg[lane*SQUARE_W+:SQUARE_W] <= {high[SQUARE_W-SQUARE_SPLIT-1:0], {SQUARE_SPLIT{1'b0}}}
            + {{(SQUARE_W - LOW_W) {low[LOW_W-1]}}, low};
      end
    end

    for (row = 0; row < WAYS; row = row + 1) begin : g_diag
      if (row < KB_ROWS) begin : g_used
        localparam LANE = row % SLOTS;
        localparam PASS_ID = (row >= SLOTS) ? 1 : 0;
        localparam [0:0] PASS = PASS_ID;

        reg signed [PART_W-1:0] diag_reg;

        wire [C_W-1:0] take_diag;

        assign take_diag = take_a[diagonal_index(row)*A_WORD_W+:C_W];

        always @(posedge clk) begin
          if (take) begin
            diag_reg <= {
              {(PART_W - C_W - PIVOT_SHIFT) {take_diag[C_W-1]}}, take_diag, {PIVOT_SHIFT{1'b0}}
            };
          end else if (square_valid_reg[1] && (square_pass_reg[1] == PASS)) begin
            diag_reg <= diag_reg - {{(PART_W - SQUARE_W) {1'b0}}, square_reg[(2*LANE)*SQUARE_W+:SQUARE_W]}
                - {{(PART_W - SQUARE_W) {1'b0}}, square_reg[(2*LANE+1)*SQUARE_W+:SQUARE_W]};
          end
        end

        assign diag[row*PART_W+:PART_W] = diag_reg;
      end else begin : g_pad
        assign diag[row*PART_W+:PART_W] = {PART_W{1'b0}};
      end
    end
  endgenerate

  // Smallest open diagonal, the lowest layer on a tie, one level a stage
  localparam ENTRY_W = 1 + ROW_INDEX_W + PART_W + TH_W;
  localparam E_TH = 0;
  localparam E_KEY = TH_W;
  localparam E_INDEX = TH_W + PART_W;
  localparam E_VALID = TH_W + PART_W + ROW_INDEX_W;

  function [ENTRY_W-1:0] smaller;
    input [ENTRY_W-1:0] low_entry;
    input [ENTRY_W-1:0] high_entry;
    reg signed [PART_W-1:0] low_key;
    reg signed [PART_W-1:0] high_key;
    begin
      low_key  = low_entry[E_KEY+:PART_W];
      high_key = high_entry[E_KEY+:PART_W];
      if (low_entry[E_VALID] && (!high_entry[E_VALID] || (low_key <= high_key))) begin
        smaller = low_entry;
      end else begin
        smaller = high_entry;
      end
    end
  endfunction

  reg [2:0] level_valid_reg;
  reg [4*ENTRY_W-1:0] level1_reg;
  reg [2*ENTRY_W-1:0] level2_reg;
  reg [ENTRY_W-1:0] level3_reg;
  reg [WAYS*ENTRY_W-1:0] entries;

  wire [ROW_INDEX_W-1:0] pick_layer;

  integer entry;
  integer way;

  always @(*) begin
    entries = {WAYS * ENTRY_W{1'b0}};
    for (entry = 0; entry < KB_ROWS; entry = entry + 1) begin
      entries[entry*ENTRY_W+E_VALID] = open[entry];
      entries[entry*ENTRY_W+E_INDEX+:ROW_INDEX_W] = entry[ROW_INDEX_W-1:0];
      entries[entry*ENTRY_W+E_KEY+:PART_W] = diag[entry*PART_W+:PART_W];
      entries[entry*ENTRY_W+E_TH+:TH_W] = th_vec[entry*TH_W+:TH_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      level_valid_reg <= 3'b000;
    end else begin
      level_valid_reg <= {level_valid_reg[1:0], compare};
    end
  end

  always @(posedge clk) begin
    for (way = 0; way < 4; way = way + 1) begin
      level1_reg[way*ENTRY_W+:ENTRY_W] <=
          smaller(entries[(2*way)*ENTRY_W+:ENTRY_W], entries[(2*way+1)*ENTRY_W+:ENTRY_W]);
    end
    for (way = 0; way < 2; way = way + 1) begin
      level2_reg[way*ENTRY_W+:ENTRY_W] <=
          smaller(level1_reg[(2*way)*ENTRY_W+:ENTRY_W], level1_reg[(2*way+1)*ENTRY_W+:ENTRY_W]);
    end
    level3_reg <= smaller(level2_reg[0+:ENTRY_W], level2_reg[ENTRY_W+:ENTRY_W]);
  end

  assign pick       = level_valid_reg[2];
  assign pick_layer = level3_reg[E_INDEX+:ROW_INDEX_W];
  assign pick_pivot = level3_reg[E_KEY+:PART_W];
  assign pick_th    = level3_reg[E_TH+:TH_W];

  // Open layers: below L and not chosen yet
  reg [KB_ROWS-1:0] chosen_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || take) begin
      chosen_reg <= {KB_ROWS{1'b0}};
    end else if (pick) begin
      chosen_reg[pick_layer[KB_ROW_W-1:0]] <= 1'b1;
    end
  end

  generate
    for (row = 0; row < NUM_LAYERS; row = row + 1) begin : g_open
      if (row < KB_ROWS) begin : g_used
        assign open[row] = !chosen_reg[row] && (row < layers);
      end else begin : g_none
        assign open[row] = 1'b0;
      end
    end
  endgenerate

  // Layer of the column reads
  reg [ROW_INDEX_W-1:0] read_layer_reg;

  always @(posedge clk) begin
    if (pick) begin
      read_layer_reg <= pick_layer;
    end
  end

  assign read_layer = read_layer_reg;

  // Layer of each position
  generate
    for (row = 0; row < KB_ROWS; row = row + 1) begin : g_position
      reg [ROW_INDEX_W-1:0] layer_reg;

      always @(posedge clk) begin
        if (pick && (col == row)) begin
          layer_reg <= pick_layer;
        end
      end

      assign perm_vec[row*ROW_INDEX_W+:ROW_INDEX_W] = layer_reg;
    end
  endgenerate

  // Unread words of A and the valid bit of the pick
  wire unused_sort;

  assign unused_sort = &{1'b0, take_a, level3_reg[E_VALID]};

endmodule
