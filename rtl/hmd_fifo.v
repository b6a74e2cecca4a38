// Synchronous FIFO

module hmd_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 32,
    // Derived, leave at default
    parameter PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [      WIDTH-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [      WIDTH-1:0] m_data,
    output wire [LEVEL_WIDTH-1:0] level
);

  localparam integer LAST = DEPTH - 1;
  localparam [PTR_WIDTH-1:0] LAST_INDEX = LAST[PTR_WIDTH-1:0];
  localparam [LEVEL_WIDTH-1:0] FULL_LEVEL = DEPTH[LEVEL_WIDTH-1:0];

  reg  [      WIDTH-1:0] entry_reg      [0:DEPTH-1];
  reg  [  PTR_WIDTH-1:0] write_ptr_reg;
  reg  [  PTR_WIDTH-1:0] write_ptr_next;
  reg  [  PTR_WIDTH-1:0] read_ptr_reg;
  reg  [  PTR_WIDTH-1:0] read_ptr_next;
  reg  [LEVEL_WIDTH-1:0] level_reg;
  reg  [LEVEL_WIDTH-1:0] level_next;
  reg                    s_ready_reg;
  reg                    m_valid_reg;

  wire                   push;
  wire                   pop;

  // Qualify the handshakes
  // s_ready is a function of the level alone, and a full FIFO refuses a push
  // even in a cycle where it is popped. This keeps m_ready off the s_ready path.
  assign push = s_valid && s_ready_reg;
  assign pop  = m_valid_reg && m_ready;

  // Advance pointers and level
  always @(*) begin
    write_ptr_next = write_ptr_reg;
    read_ptr_next  = read_ptr_reg;
    level_next     = level_reg;

    if (push) begin
      write_ptr_next = (write_ptr_reg == LAST_INDEX) ? {PTR_WIDTH{1'b0}} : write_ptr_reg + 1'b1;
    end

    if (pop) begin
      read_ptr_next = (read_ptr_reg == LAST_INDEX) ? {PTR_WIDTH{1'b0}} : read_ptr_reg + 1'b1;
    end

    if (push && !pop) begin
      level_next = level_reg + 1'b1;
    end else if (pop && !push) begin
      level_next = level_reg - 1'b1;
    end
  end

  // Register control state
  // s_ready stays low during reset and in the first cycle after it.
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_WIDTH{1'b0}};
      read_ptr_reg  <= {PTR_WIDTH{1'b0}};
      level_reg     <= {LEVEL_WIDTH{1'b0}};
      s_ready_reg   <= 1'b0;
      m_valid_reg   <= 1'b0;
    end else begin
      write_ptr_reg <= write_ptr_next;
      read_ptr_reg  <= read_ptr_next;
      level_reg     <= level_next;
      s_ready_reg   <= (level_next != FULL_LEVEL);
      m_valid_reg   <= (level_next != {LEVEL_WIDTH{1'b0}});
    end
  end

  // Write the entry
  always @(posedge clk) begin
    if (push) begin
      entry_reg[write_ptr_reg] <= s_data;
    end
  end

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = entry_reg[read_ptr_reg];
  assign level   = level_reg;

endmodule
