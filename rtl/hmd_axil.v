// AXI4-Lite register slave

module hmd_axil #(
    parameter ADDR_WIDTH = 12,
    parameter DATA_WIDTH = 32,
    // Derived, leave at default
    parameter STRB_WIDTH = DATA_WIDTH / 8
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [ADDR_WIDTH-1:0] s_axil_awaddr,
    input  wire [           2:0] s_axil_awprot,
    input  wire                  s_axil_awvalid,
    output wire                  s_axil_awready,
    input  wire [DATA_WIDTH-1:0] s_axil_wdata,
    input  wire [STRB_WIDTH-1:0] s_axil_wstrb,
    input  wire                  s_axil_wvalid,
    output wire                  s_axil_wready,
    output wire [           1:0] s_axil_bresp,
    output wire                  s_axil_bvalid,
    input  wire                  s_axil_bready,
    input  wire [ADDR_WIDTH-1:0] s_axil_araddr,
    input  wire [           2:0] s_axil_arprot,
    input  wire                  s_axil_arvalid,
    output wire                  s_axil_arready,
    output wire [DATA_WIDTH-1:0] s_axil_rdata,
    output wire [           1:0] s_axil_rresp,
    output wire                  s_axil_rvalid,
    input  wire                  s_axil_rready,
    output wire                  m_wr_valid,
    input  wire                  m_wr_ready,
    input  wire                  m_wr_error,
    output wire [ADDR_WIDTH-1:0] m_wr_addr,
    output wire [DATA_WIDTH-1:0] m_wr_data,
    output wire [STRB_WIDTH-1:0] m_wr_strb,
    output wire                  m_rd_valid,
    output wire [ADDR_WIDTH-1:0] m_rd_addr,
    input  wire [DATA_WIDTH-1:0] m_rd_data,
    input  wire                  m_rd_error
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  reg                   aw_full_reg;
  reg  [ADDR_WIDTH-1:0] aw_addr_reg;
  reg                   w_full_reg;
  reg  [DATA_WIDTH-1:0] w_data_reg;
  reg  [STRB_WIDTH-1:0] w_strb_reg;
  reg                   b_valid_reg;
  reg  [           1:0] b_resp_reg;
  reg                   ar_full_reg;
  reg  [ADDR_WIDTH-1:0] ar_addr_reg;
  reg                   r_valid_reg;
  reg  [           1:0] r_resp_reg;
  reg  [DATA_WIDTH-1:0] r_data_reg;

  wire                  aw_fire;
  wire                  w_fire;
  wire                  b_fire;
  wire                  ar_fire;
  wire                  r_fire;
  wire                  wr_fire;
  wire                  rd_fire;

  // Handshakes
  // The readies and valids are gated with rst_n so that they are low in
  // every cycle of reset and the readies are high in the first cycle after.
  assign s_axil_awready = rst_n && !aw_full_reg;
  assign s_axil_wready  = rst_n && !w_full_reg;
  assign s_axil_arready = rst_n && !ar_full_reg;
  assign s_axil_bvalid  = rst_n && b_valid_reg;
  assign s_axil_rvalid  = rst_n && r_valid_reg;

  assign aw_fire        = s_axil_awvalid && s_axil_awready;
  assign w_fire         = s_axil_wvalid && s_axil_wready;
  assign b_fire         = b_valid_reg && s_axil_bready;
  assign ar_fire        = s_axil_arvalid && s_axil_arready;
  assign r_fire         = r_valid_reg && s_axil_rready;

  // Register access
  // A write goes out once both halves are held and the previous response has
  // been taken, and stays out until the register file accepts it.
  assign m_wr_valid     = aw_full_reg && w_full_reg && !b_valid_reg;
  assign m_wr_addr      = aw_addr_reg;
  assign m_wr_data      = w_data_reg;
  assign m_wr_strb      = w_strb_reg;
  assign wr_fire        = m_wr_valid && m_wr_ready;

  assign m_rd_valid     = ar_full_reg && !r_valid_reg;
  assign m_rd_addr      = ar_addr_reg;
  assign rd_fire        = m_rd_valid;

  // Write channel
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
      b_resp_reg  <= RESP_OKAY;
    end else begin
      if (aw_fire) begin
        aw_full_reg <= 1'b1;
      end else if (wr_fire) begin
        aw_full_reg <= 1'b0;
      end

      if (w_fire) begin
        w_full_reg <= 1'b1;
      end else if (wr_fire) begin
        w_full_reg <= 1'b0;
      end

      if (wr_fire) begin
        b_valid_reg <= 1'b1;
        b_resp_reg  <= m_wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (b_fire) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_reg <= s_axil_awaddr;
    end

    if (w_fire) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // Read channel
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_full_reg <= 1'b0;
      r_valid_reg <= 1'b0;
      r_resp_reg  <= RESP_OKAY;
      r_data_reg  <= {DATA_WIDTH{1'b0}};
    end else begin
      if (ar_fire) begin
        ar_full_reg <= 1'b1;
      end else if (rd_fire) begin
        ar_full_reg <= 1'b0;
      end

      if (rd_fire) begin
        r_valid_reg <= 1'b1;
        r_resp_reg  <= m_rd_error ? RESP_SLVERR : RESP_OKAY;
        r_data_reg  <= m_rd_error ? {DATA_WIDTH{1'b0}} : m_rd_data;
      end else if (r_fire) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_fire) begin
      ar_addr_reg <= s_axil_araddr;
    end
  end

  assign s_axil_bresp = b_resp_reg;
  assign s_axil_rdata = r_data_reg;
  assign s_axil_rresp = r_resp_reg;

  // Unused inputs
  wire unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

endmodule
