// Pipelined adder tree

module hmd_add_tree #(
    parameter N = 16,
    parameter WIDTH = 32,
    // Derived, leave at default
    parameter SUM_WIDTH = WIDTH + $clog2(N)
) (
    input  wire                 clk,
    input  wire                 en,
    input  wire [  N*WIDTH-1:0] terms,
    output wire [SUM_WIDTH-1:0] sum
);

  // Latency is one cycle per adder level, $clog2(N), and zero for N = 1.
  localparam LATENCY = $clog2(N);

  genvar level;
  genvar node;

  // Build the tree levels
  // Level l holds ceil(N / 2^l) two's complement nodes of WIDTH + l bits. An
  // odd node at the end of a level is passed up sign-extended and registered
  // like the others, so every path has the same latency.
  generate
    for (level = 0; level <= LATENCY; level = level + 1) begin : g_level
      localparam COUNT = (N + (1 << level) - 1) >> level;
      localparam NODE_WIDTH = WIDTH + level;

      wire [COUNT*NODE_WIDTH-1:0] value;

      if (level == 0) begin : g_leaves
        assign value = terms;
      end else begin : g_adders
        localparam PREV_COUNT = (N + (1 << (level - 1)) - 1) >> (level - 1);
        localparam PREV_WIDTH = NODE_WIDTH - 1;

        for (node = 0; node < COUNT; node = node + 1) begin : g_node
          wire [PREV_WIDTH-1:0] left;
          wire [NODE_WIDTH-1:0] sum_next;
          reg  [NODE_WIDTH-1:0] sum_reg;

          assign left = g_level[level-1].value[2*node*PREV_WIDTH+:PREV_WIDTH];

          if (2 * node + 1 < PREV_COUNT) begin : g_pair
            wire [PREV_WIDTH-1:0] right;

            assign right    = g_level[level-1].value[(2*node+1)*PREV_WIDTH+:PREV_WIDTH];
            assign sum_next = {left[PREV_WIDTH-1], left} + {right[PREV_WIDTH-1], right};
          end else begin : g_single
            assign sum_next = {left[PREV_WIDTH-1], left};
          end

          always @(posedge clk) begin
            if (en) begin
              sum_reg <= sum_next;
            end
          end

          assign value[node*NODE_WIDTH+:NODE_WIDTH] = sum_reg;
        end
      end
    end
  endgenerate

  assign sum = g_level[LATENCY].value;

  // Tie off clock and enable
  generate
    if (LATENCY == 0) begin : g_unregistered
      wire unused_pipeline;

      assign unused_pipeline = &{1'b0, clk, en};
    end
  endgenerate

endmodule
