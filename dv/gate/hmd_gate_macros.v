// Simulation models of the ASAP7 memory macros

// Single-port macro

module hmd_gate_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = 6
) (
    input  wire                  clk,
    input  wire                  ce_in,
    input  wire                  we_in,
    input  wire [ADDR_WIDTH-1:0] addr_in,
    input  wire [     WIDTH-1:0] wd_in,
    output reg  [     WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] word_reg[0:DEPTH-1];

  // Write or read one word
  // As in the platform's own models, a write also reads the old word of its
  // address, and rd_out is unknown after a cycle with ce_in low.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        word_reg[addr_in] <= wd_in;
      end
      rd_out <= word_reg[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule

// One-read one-write macro

module hmd_gate_regfile #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = 6
) (
    input  wire                  wclk,
    input  wire                  rclk,
    input  wire                  wen_in,
    input  wire                  ren_in,
    input  wire [ADDR_WIDTH-1:0] waddr_in,
    input  wire [ADDR_WIDTH-1:0] raddr_in,
    input  wire [     WIDTH-1:0] wdata_in,
    input  wire [     WIDTH-1:0] wmask_in,
    output reg  [     WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] word_reg[0:DEPTH-1];

  // Write the unmasked bits
  always @(posedge wclk) begin
    if (wen_in) begin
      word_reg[waddr_in] <= (word_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read the word
  // A read of the address being written in the same cycle returns the old
  // word. rdata_out is unknown after a cycle with ren_in low, as in the
  // platform's own models.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= word_reg[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule

module fakeram7_128x64 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [6:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (128),
      .WIDTH     (64),
      .ADDR_WIDTH(7)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_2048x39 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (2048),
      .WIDTH     (39),
      .ADDR_WIDTH(11)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x256 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (256),
      .WIDTH     (256),
      .ADDR_WIDTH(8)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (256),
      .WIDTH     (32),
      .ADDR_WIDTH(8)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x34 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [7:0] addr_in,
    input  wire [33:0] wd_in,
    output wire [33:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (256),
      .WIDTH     (34),
      .ADDR_WIDTH(8)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x21 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [5:0] addr_in,
    input  wire [20:0] wd_in,
    output wire [20:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (64),
      .WIDTH     (21),
      .ADDR_WIDTH(6)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x25 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [5:0] addr_in,
    input  wire [24:0] wd_in,
    output wire [24:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (64),
      .WIDTH     (25),
      .ADDR_WIDTH(6)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x256 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (64),
      .WIDTH     (256),
      .ADDR_WIDTH(6)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x28 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [5:0] addr_in,
    input  wire [27:0] wd_in,
    output wire [27:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (64),
      .WIDTH     (28),
      .ADDR_WIDTH(6)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_256x128 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [7:0] addr_in,
    input  wire [127:0] wd_in,
    output wire [127:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (256),
      .WIDTH     (128),
      .ADDR_WIDTH(8)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_256x64 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [7:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (256),
      .WIDTH     (64),
      .ADDR_WIDTH(8)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_32x46 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [4:0] addr_in,
    input  wire [45:0] wd_in,
    output wire [45:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (32),
      .WIDTH     (46),
      .ADDR_WIDTH(5)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_512x8 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [8:0] addr_in,
    input  wire [7:0] wd_in,
    output wire [7:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (512),
      .WIDTH     (8),
      .ADDR_WIDTH(9)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_64x20 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [5:0] addr_in,
    input  wire [19:0] wd_in,
    output wire [19:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (64),
      .WIDTH     (20),
      .ADDR_WIDTH(6)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram_64x22 (
    input  wire clk,
    input  wire ce_in,
    input  wire we_in,
    input  wire [5:0] addr_in,
    input  wire [21:0] wd_in,
    output wire [21:0] rd_out
);

  hmd_gate_ram_sp #(
      .DEPTH     (64),
      .WIDTH     (22),
      .ADDR_WIDTH(6)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeregfile_128x64 (
    input  wire wclk,
    input  wire rclk,
    input  wire wen_in,
    input  wire ren_in,
    input  wire [6:0] waddr_in,
    input  wire [6:0] raddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output wire [63:0] rdata_out
);

  hmd_gate_regfile #(
      .DEPTH     (128),
      .WIDTH     (64),
      .ADDR_WIDTH(7)
  ) u_regfile (
      .wclk     (wclk),
      .rclk     (rclk),
      .wen_in   (wen_in),
      .ren_in   (ren_in),
      .waddr_in (waddr_in),
      .raddr_in (raddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_32x46 (
    input  wire wclk,
    input  wire rclk,
    input  wire wen_in,
    input  wire ren_in,
    input  wire [4:0] waddr_in,
    input  wire [4:0] raddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    output wire [45:0] rdata_out
);

  hmd_gate_regfile #(
      .DEPTH     (32),
      .WIDTH     (46),
      .ADDR_WIDTH(5)
  ) u_regfile (
      .wclk     (wclk),
      .rclk     (rclk),
      .wen_in   (wen_in),
      .ren_in   (ren_in),
      .waddr_in (waddr_in),
      .raddr_in (raddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_64x64 (
    input  wire wclk,
    input  wire rclk,
    input  wire wen_in,
    input  wire ren_in,
    input  wire [5:0] waddr_in,
    input  wire [5:0] raddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output wire [63:0] rdata_out
);

  hmd_gate_regfile #(
      .DEPTH     (64),
      .WIDTH     (64),
      .ADDR_WIDTH(6)
  ) u_regfile (
      .wclk     (wclk),
      .rclk     (rclk),
      .wen_in   (wen_in),
      .ren_in   (ren_in),
      .waddr_in (waddr_in),
      .raddr_in (raddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );

endmodule
