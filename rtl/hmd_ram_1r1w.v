// One-read one-write RAM

module hmd_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    // Derived, leave at default
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                  clk,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] waddr,
    input  wire [     WIDTH-1:0] wdata,
    input  wire                  re,
    input  wire [ADDR_WIDTH-1:0] raddr,
    output reg  [     WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] word_reg[0:DEPTH-1];

  // Write the word
  always @(posedge clk) begin
    if (we) begin
      word_reg[waddr] <= wdata;
    end
  end

  // Read the word
  // rdata is valid only in the cycle after a read. A read of the address
  // being written in the same cycle returns the old word.
  always @(posedge clk) begin
    if (re) begin
      rdata <= word_reg[raddr];
    end
`ifndef SYNTHESIS
    if (!re) begin : b_scramble
      // The macros leave their read data undefined after a cycle without a
      // read, so simulation flips a random nonzero pattern into rdata in
      // every such cycle. A word kept in rdata then fails a test.
      reg     [WIDTH-1:0] pattern;
      reg     [     31:0] draw;
      integer             index;

      draw = 32'd0;
      for (index = 0; index < WIDTH; index = index + 1) begin
        if (index % 32 == 0) begin
          draw = $random;
        end
        pattern[index] = draw[index%32];
      end
      if (pattern == {WIDTH{1'b0}}) begin
        pattern[0] = 1'b1;
      end
      rdata <= rdata ^ pattern;
    end
`endif
  end

endmodule
