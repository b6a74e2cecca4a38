// K-best child selection

module hmd_kbest_sel #(
    parameter CHILDREN = 22,
    parameter KEEP = 10,
    parameter KEY_W = 40,
    parameter WORD_W = 120
) (
    input  wire                       clk,
    input  wire [ CHILDREN*KEY_W-1:0] s_key,
    input  wire [       CHILDREN-1:0] s_key_valid,
    input  wire [CHILDREN*WORD_W-1:0] s_word,
    output wire [    KEEP*WORD_W-1:0] m_word
);

  // Keys and valid bits enter in one cycle and the words one cycle later. A
  // child's rank is the number of valid children that come before it in
  // (key, child number) order, and output r takes the valid child of rank r.
  localparam PAIRS = CHILDREN * (CHILDREN - 1) / 2;
  localparam RANK_W = $clog2(CHILDREN);

  genvar first;
  genvar second;
  genvar child;
  genvar rank;

  // Index of the pair first < second
  function automatic integer pair_index;
    input integer low;
    input integer high;
    begin
      pair_index = low * CHILDREN - (low * (low + 1)) / 2 + (high - low - 1);
    end
  endfunction

  // Compare every pair of keys
  // The lower child number wins a tie, so the pair first < second needs
  // only key[first] <= key[second].
  wire [   PAIRS-1:0] order_bus;
  reg  [CHILDREN-1:0] valid_reg;

  generate
    for (first = 0; first < CHILDREN; first = first + 1) begin : g_first
      for (second = first + 1; second < CHILDREN; second = second + 1) begin : g_second
        reg order_reg;

        always @(posedge clk) begin
          order_reg <= ($signed(s_key[first*KEY_W+:KEY_W]) <= $signed(s_key[second*KEY_W+:KEY_W]));
        end

        assign order_bus[pair_index(first, second)] = order_reg;
      end
    end
  endgenerate

  always @(posedge clk) begin
    valid_reg <= s_key_valid;
  end

  // Rank every child
  wire [CHILDREN*RANK_W-1:0] rank_bus;

  generate
    for (child = 0; child < CHILDREN; child = child + 1) begin : g_rank
      reg [RANK_W-1:0] count;
      integer other;

      always @(*) begin
        count = {RANK_W{1'b0}};
        for (other = 0; other < CHILDREN; other = other + 1) begin
          if (other < child) begin
            count = count +
                {{(RANK_W - 1) {1'b0}}, valid_reg[other] && order_bus[pair_index(other, child)]};
          end else if (other > child) begin
            count = count +
                {{(RANK_W - 1) {1'b0}}, valid_reg[other] && !order_bus[pair_index(child, other)]};
          end
        end
      end

      assign rank_bus[child*RANK_W+:RANK_W] = count;
    end
  endgenerate

  // Route the child of each kept rank
  generate
    for (rank = 0; rank < KEEP; rank = rank + 1) begin : g_route
      localparam [RANK_W-1:0] RANK_VALUE = rank;

      reg [WORD_W-1:0] word;
      reg [WORD_W-1:0] word_reg;
      integer source;

      always @(*) begin
        word = {WORD_W{1'b0}};
        for (source = 0; source < CHILDREN; source = source + 1) begin
          if (valid_reg[source] && rank_bus[source*RANK_W+:RANK_W] == RANK_VALUE) begin
            word = word | s_word[source*WORD_W+:WORD_W];
          end
        end
      end

      always @(posedge clk) begin
        word_reg <= word;
      end

      assign m_word[rank*WORD_W+:WORD_W] = word_reg;
    end
  endgenerate

endmodule
