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

  // Access the array
  // A write leaves rdata holding the word of the last read.
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        word_reg[addr] <= wdata;
      end else begin
        rdata <= word_reg[addr];
      end
    end
  end

endmodule
