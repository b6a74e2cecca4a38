// Single-port RAM

module hmd_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    // Derived, leave at default
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output reg  [     WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] word_reg[0:DEPTH-1];

`ifndef SYNTHESIS
  `include "hmd_ram_scramble.vh"
`endif

  // Access the array
  // rdata is valid only in the cycle after a read, an access with we low.
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        word_reg[addr] <= wdata;
      end else begin
        rdata <= word_reg[addr];
      end
    end
`ifndef SYNTHESIS
    // Scramble unread data
    if (!en || we) begin
      rdata <= read_scramble(rdata);
    end
`endif
  end

endmodule
