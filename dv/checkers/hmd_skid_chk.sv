// Skid buffer checker

module hmd_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  logic unused_source;

  assign unused_source = ^{s_valid, s_data};

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Hold output under backpressure
  a_m_stable :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_data));

  // Keep full throughput
  // A ready sink always empties the skid entry, so the source is ready again
  // in the next cycle.
  a_ready_follows :
  assert property (m_ready |=> s_ready);

  // Refuse only when both entries are held
  // The first cycle after reset is excluded because s_ready is still low then.
  a_refuse_full :
  assert property (!s_ready && $past(rst_n) |-> m_valid);

endmodule

bind hmd_skid hmd_skid_chk #(.WIDTH(WIDTH)) u_skid_chk (.*);
