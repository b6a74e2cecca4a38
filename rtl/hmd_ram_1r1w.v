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

`ifndef SYNTHESIS
  `include "hmd_ram_scramble.vh"
`endif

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
    // Scramble unread data
    if (!re) begin
      rdata <= read_scramble(rdata);
    end
`endif
  end

endmodule
