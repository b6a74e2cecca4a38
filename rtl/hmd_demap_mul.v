// Pipelined signed multiplier

module hmd_demap_mul #(
    parameter A_WIDTH = 16,
    parameter B_WIDTH = 16,
    parameter CHUNKS  = 2,
    // Derived, leave at default
    parameter P_WIDTH = A_WIDTH + B_WIDTH
) (
    input  wire                      clk,
    input  wire signed [A_WIDTH-1:0] a,
    input  wire signed [B_WIDTH-1:0] b,
    output wire signed [P_WIDTH-1:0] p
);

  // b is cut into CHUNKS slices, the top one signed and the others unsigned.
  // Stage 1 registers one partial product per slice, and the adder tree sums
  // them one level per stage, so the latency is 1 + $clog2(CHUNKS).
  localparam CHUNK_WIDTH = (B_WIDTH + CHUNKS - 1) / CHUNKS;
  localparam PAD_WIDTH = CHUNK_WIDTH * CHUNKS;
  localparam PART_WIDTH = A_WIDTH + CHUNK_WIDTH + 1;
  localparam SUM_WIDTH = P_WIDTH + $clog2(CHUNKS);

  wire signed [PAD_WIDTH-1:0] b_pad;
  wire [CHUNKS*P_WIDTH-1:0] terms;
  wire [SUM_WIDTH-1:0] sum;

  genvar chunk;

  assign b_pad = {{(PAD_WIDTH - B_WIDTH) {b[B_WIDTH-1]}}, b};

  // Form partial products
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      wire signed [CHUNK_WIDTH:0] slice;
      wire signed [P_WIDTH-1:0] part_wide;
      reg signed [PART_WIDTH-1:0] part_reg;

      if (chunk == CHUNKS - 1) begin : g_top
        assign slice = {b_pad[PAD_WIDTH-1], b_pad[chunk*CHUNK_WIDTH+:CHUNK_WIDTH]};
      end else begin : g_low
        assign slice = {1'b0, b_pad[chunk*CHUNK_WIDTH+:CHUNK_WIDTH]};
      end

      always @(posedge clk) begin
        part_reg <= a * slice;
      end

      assign part_wide = {{(P_WIDTH - PART_WIDTH) {part_reg[PART_WIDTH-1]}}, part_reg};
      assign terms[chunk*P_WIDTH+:P_WIDTH] = part_wide <<< (chunk * CHUNK_WIDTH);
    end
  endgenerate

  // Sum the partial products
  hmd_add_tree #(
      .N    (CHUNKS),
      .WIDTH(P_WIDTH)
  ) u_sum (
      .clk  (clk),
      .en   (1'b1),
      .terms(terms),
      .sum  (sum)
  );

  assign p = sum[P_WIDTH-1:0];

  wire unused_sum;
  assign unused_sum = ^sum;

endmodule
