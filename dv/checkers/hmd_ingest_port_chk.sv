// Ingest port checker

module hmd_ingest_port_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       s_tvalid,
    input logic       s_tready,
    input logic [7:0] in_tag,
    input logic       window_drop,
    input logic       head_valid_reg,
    input logic [7:0] head_tag_reg,
    input logic       open_head,
    input logic       open_late,
    input logic       win_open_reg,
    input logic [7:0] win_tag_reg,
    input logic       take,
    input logic       group_open_reg,
    input logic       gate_open,
    input logic       err_valid,
    input logic       job_done,
    input logic       tag_error
);

  logic       win_open_old;
  logic [7:0] win_tag_old;
  logic       opened_old;

  always_ff @(posedge clk) begin
    win_open_old <= win_open_reg;
    win_tag_old  <= win_tag_reg;
    opened_old   <= open_head || open_late;
  end

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // A transfer needs a window or a head
  a_transfer_judged :
  assert property (s_tvalid && s_tready |-> window_drop || head_valid_reg);

  a_take_tagged :
  assert property (take |-> !window_drop && head_valid_reg && (in_tag == head_tag_reg));

  a_tag_error_waits :
  assert property (s_tvalid && tag_error |-> !s_tready);

  // One window per port
  // A window opens or changes its tag only when a job ends on the port.
  a_window_opens :
  assert property (!win_open_old && win_open_reg |-> opened_old);

  a_window_replaced :
  assert property (win_open_old && win_open_reg && (win_tag_reg != win_tag_old) |-> opened_old);

  // Every error ends the head
  a_error_ends_job :
  assert property (err_valid |-> job_done);

  // Gate on the first beat of a group
  a_gate_first_beat :
  assert property (take && !group_open_reg |-> gate_open);

endmodule

bind hmd_ingest_port hmd_ingest_port_chk u_port_chk (.*);
