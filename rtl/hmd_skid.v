// Two-entry skid buffer

module hmd_skid #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              m_valid_reg;
  reg              m_valid_next;
  reg  [WIDTH-1:0] m_data_reg;
  reg  [WIDTH-1:0] m_data_next;
  reg              skid_valid_reg;
  reg              skid_valid_next;
  reg  [WIDTH-1:0] skid_data_reg;
  reg  [WIDTH-1:0] skid_data_next;
  reg              s_ready_reg;

  wire             s_fire;
  wire             m_load;

  assign s_fire = s_valid && s_ready_reg;
  assign m_load = m_ready || !m_valid_reg;

  // Route the beat to output or skid
  always @(*) begin
    m_valid_next    = m_valid_reg;
    m_data_next     = m_data_reg;
    skid_valid_next = skid_valid_reg;
    skid_data_next  = skid_data_reg;

    if (m_load) begin
      if (skid_valid_reg) begin
        m_valid_next    = 1'b1;
        m_data_next     = skid_data_reg;
        skid_valid_next = 1'b0;
      end else begin
        m_valid_next = s_fire;
        if (s_fire) begin
          m_data_next = s_data;
        end
      end
    end else if (s_fire) begin
      skid_valid_next = 1'b1;
      skid_data_next  = s_data;
    end
  end

  // Register control state
  // s_ready has a flop of its own instead of being the inverted skid valid, so
  // that it can stay low during reset and in the first cycle after it.
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg    <= 1'b0;
      skid_valid_reg <= 1'b0;
      s_ready_reg    <= 1'b0;
    end else begin
      m_valid_reg    <= m_valid_next;
      skid_valid_reg <= skid_valid_next;
      s_ready_reg    <= !skid_valid_next;
    end
  end

  // Register data
  always @(posedge clk) begin
    m_data_reg    <= m_data_next;
    skid_data_reg <= skid_data_next;
  end

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = m_data_reg;

endmodule
