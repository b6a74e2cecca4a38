// Gate-level reset testbench

`timescale 1ps / 1ps
`include "hmd_defs.vh"

module hmd_gate_reset_tb;

  localparam PERIOD = 1739;
  localparam RESET_CYCLES = 8;
  localparam CHECK_CYCLES = 16;
  localparam NUM_CONTROLS = 11;

  reg                    clk;
  reg                    rst_n;
  reg  [           11:0] s_axil_awaddr;
  reg  [            2:0] s_axil_awprot;
  reg                    s_axil_awvalid;
  wire                   s_axil_awready;
  reg  [           31:0] s_axil_wdata;
  reg  [            3:0] s_axil_wstrb;
  reg                    s_axil_wvalid;
  wire                   s_axil_wready;
  wire [            1:0] s_axil_bresp;
  wire                   s_axil_bvalid;
  reg                    s_axil_bready;
  reg  [           11:0] s_axil_araddr;
  reg  [            2:0] s_axil_arprot;
  reg                    s_axil_arvalid;
  wire                   s_axil_arready;
  wire [           31:0] s_axil_rdata;
  wire [            1:0] s_axil_rresp;
  wire                   s_axil_rvalid;
  reg                    s_axil_rready;
  wire                   irq;
  reg                    s_axis_ce_tvalid;
  wire                   s_axis_ce_tready;
  reg  [`HMD_BEAT_W-1:0] s_axis_ce_tdata;
  reg  [ `HMD_UIN_W-1:0] s_axis_ce_tuser;
  reg                    s_axis_ce_tlast;
  reg                    s_axis_rx_tvalid;
  wire                   s_axis_rx_tready;
  reg  [`HMD_BEAT_W-1:0] s_axis_rx_tdata;
  reg  [ `HMD_UIN_W-1:0] s_axis_rx_tuser;
  reg                    s_axis_rx_tlast;
  reg                    s_axis_sym_tvalid;
  wire                   s_axis_sym_tready;
  reg  [`HMD_BEAT_W-1:0] s_axis_sym_tdata;
  reg  [ `HMD_UIN_W-1:0] s_axis_sym_tuser;
  reg                    s_axis_sym_tlast;
  wire                   m_axis_tx_tvalid;
  reg                    m_axis_tx_tready;
  wire [`HMD_BEAT_W-1:0] m_axis_tx_tdata;
  wire [`HMD_KEEP_W-1:0] m_axis_tx_tkeep;
  wire [`HMD_UOUT_W-1:0] m_axis_tx_tuser;
  wire                   m_axis_tx_tlast;
  wire                   m_axis_llr_tvalid;
  reg                    m_axis_llr_tready;
  wire [`HMD_BEAT_W-1:0] m_axis_llr_tdata;
  wire [`HMD_KEEP_W-1:0] m_axis_llr_tkeep;
  wire [`HMD_UOUT_W-1:0] m_axis_llr_tuser;
  wire                   m_axis_llr_tlast;

  hmd_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .irq              (irq),
      .s_axis_ce_tvalid (s_axis_ce_tvalid),
      .s_axis_ce_tready (s_axis_ce_tready),
      .s_axis_ce_tdata  (s_axis_ce_tdata),
      .s_axis_ce_tuser  (s_axis_ce_tuser),
      .s_axis_ce_tlast  (s_axis_ce_tlast),
      .s_axis_rx_tvalid (s_axis_rx_tvalid),
      .s_axis_rx_tready (s_axis_rx_tready),
      .s_axis_rx_tdata  (s_axis_rx_tdata),
      .s_axis_rx_tuser  (s_axis_rx_tuser),
      .s_axis_rx_tlast  (s_axis_rx_tlast),
      .s_axis_sym_tvalid(s_axis_sym_tvalid),
      .s_axis_sym_tready(s_axis_sym_tready),
      .s_axis_sym_tdata (s_axis_sym_tdata),
      .s_axis_sym_tuser (s_axis_sym_tuser),
      .s_axis_sym_tlast (s_axis_sym_tlast),
      .m_axis_tx_tvalid (m_axis_tx_tvalid),
      .m_axis_tx_tready (m_axis_tx_tready),
      .m_axis_tx_tdata  (m_axis_tx_tdata),
      .m_axis_tx_tkeep  (m_axis_tx_tkeep),
      .m_axis_tx_tuser  (m_axis_tx_tuser),
      .m_axis_tx_tlast  (m_axis_tx_tlast),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tkeep (m_axis_llr_tkeep),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast)
  );

  // Control outputs, in the order of their names below
  wire [NUM_CONTROLS-1:0] controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq,
    s_axis_ce_tready,
    s_axis_rx_tready,
    s_axis_sym_tready,
    m_axis_tx_tvalid,
    m_axis_llr_tvalid
  };

  reg [8*NUM_CONTROLS*24-1:0] names;
  integer errors;
  integer cycle;
  integer index;

  initial begin
    names = {
      "AWREADY                 ",
      "WREADY                  ",
      "BVALID                  ",
      "ARREADY                 ",
      "RVALID                  ",
      "irq                     ",
      "s_axis_ce_tready        ",
      "s_axis_rx_tready        ",
      "s_axis_sym_tready       ",
      "m_axis_tx_tvalid        ",
      "m_axis_llr_tvalid       "
    };
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Report every control output that is not a known value
  task check_known;
    input [8*16-1:0] phase;
    begin
      for (index = NUM_CONTROLS - 1; index >= 0; index = index - 1) begin
        if (controls[index] !== 1'b0 && controls[index] !== 1'b1) begin
          $display("[gate_reset] %0s cycle %0d: %0s is %b", phase, cycle,
                   names[8*24*index+:8*24], controls[index]);
          errors = errors + 1;
        end
      end
    end
  endtask

  // Report every ready or valid output that is high in reset
  task check_low;
    begin
      for (index = NUM_CONTROLS - 1; index >= 0; index = index - 1) begin
        if (controls[index] !== 1'b0) begin
          $display("[gate_reset] in reset: %0s is %b, expected 0", names[8*24*index+:8*24],
                   controls[index]);
          errors = errors + 1;
        end
      end
    end
  endtask

  // Stimulus
  // Every input is known and idle, and the sinks are ready. The netlist
  // starts from unknown values in every register and RAM.
  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    s_axil_awaddr = 12'd0;
    s_axil_awprot = 3'd0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = 32'd0;
    s_axil_wstrb = 4'd0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = 12'd0;
    s_axil_arprot = 3'd0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    s_axis_ce_tvalid = 1'b0;
    s_axis_ce_tdata = {`HMD_BEAT_W{1'b0}};
    s_axis_ce_tuser = {`HMD_UIN_W{1'b0}};
    s_axis_ce_tlast = 1'b0;
    s_axis_rx_tvalid = 1'b0;
    s_axis_rx_tdata = {`HMD_BEAT_W{1'b0}};
    s_axis_rx_tuser = {`HMD_UIN_W{1'b0}};
    s_axis_rx_tlast = 1'b0;
    s_axis_sym_tvalid = 1'b0;
    s_axis_sym_tdata = {`HMD_BEAT_W{1'b0}};
    s_axis_sym_tuser = {`HMD_UIN_W{1'b0}};
    s_axis_sym_tlast = 1'b0;
    m_axis_tx_tready = 1'b1;
    m_axis_llr_tready = 1'b1;

    // Hold reset, then check the outputs just before its release
    $display("[gate_reset] reset for %0d cycles", RESET_CYCLES);
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
    end
    #(PERIOD / 4);
    check_low;
    check_known("in reset");

    // Release reset and check every cycle after it
    @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #(PERIOD / 4);
      check_known("after reset");
    end
    if (s_axil_awready !== 1'b1 || s_axil_wready !== 1'b1 || s_axil_arready !== 1'b1) begin
      $display("[gate_reset] AWREADY, WREADY or ARREADY is not high after reset");
      errors = errors + 1;
    end

    if (errors == 0) begin
      $display("PASS gate_reset: every control output known from reset to %0d cycles after it",
               CHECK_CYCLES);
    end else begin
      $display("FAIL gate_reset: %0d unknown or wrong control outputs", errors);
    end
    $finish;
  end

endmodule
