// FIFO checker

module hmd_fifo_chk #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32,
    parameter int LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic [      WIDTH-1:0] s_data,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [      WIDTH-1:0] m_data,
    input logic [LEVEL_WIDTH-1:0] level
);

  localparam logic [LEVEL_WIDTH-1:0] FULL_LEVEL = LEVEL_WIDTH'(DEPTH);

  logic                   push;
  logic                   pop;
  logic [LEVEL_WIDTH-1:0] level_expected;
  logic                   unused_data;

  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;
  assign level_expected = level + LEVEL_WIDTH'(push) - LEVEL_WIDTH'(pop);
  assign unused_data = ^s_data;

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Check occupancy
  a_level_range :
  assert property (level <= FULL_LEVEL);

  a_no_push_full :
  assert property (level == FULL_LEVEL |-> !s_ready);

  a_no_pop_empty :
  assert property (level == '0 |-> !m_valid);

  a_valid_level :
  assert property (m_valid == (level != '0));

  a_level_step :
  assert property (1'b1 |=> level == $past(level_expected));

  // Check output handshake
  a_m_stable :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_data));

endmodule

bind hmd_fifo hmd_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_chk (.*);
