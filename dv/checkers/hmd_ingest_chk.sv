// Ingest checker

`include "hmd_defs.vh"

module hmd_ingest_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         m_ce_valid,
    input logic         m_ce_ready,
    input logic [511:0] m_ce_data,
    input logic [ 26:0] m_ce_tok,
    input logic [  1:0] m_ce_block,
    input logic [  3:0] m_ce_layer,
    input logic         m_ce_last,
    input logic         m_samp_valid,
    input logic [  1:0] m_samp_ctx,
    input logic         samp_re_first,
    input logic [  3:0] kill,
    input logic [  3:0] admitted,
    input logic [  2:0] order_count_reg,
    input logic         gram_idle,
    input logic [ 15:0] queued_apply_cycles,
    input logic [ 15:0] queued_tail_cycles,
    input logic [ 15:0] build_pending_cycles,
    input logic [ 15:0] build_short_cycles,
    input logic         ce_gate_cut,
    input logic         ce_gate_known,
    input logic         ce_gate_kbest,
    input logic [  6:0] ce_gate_beats,
    input logic         ce_beat_valid,
    input logic         ce_drop_valid,
    input logic         ce_group_open,
    input logic         ce_out_valid,
    input logic         ce_exit_done,
    input logic         ce_gate_ahead,
    input logic         ce_input_fire,
    input logic         ce_mark,
    input logic         s_axis_ce_tready,
    input logic         s_axis_rx_tready,
    input logic         s_axis_sym_tready
);

  localparam int GateLimit = `HMD_CE_GATE_CYCLES;
  localparam int KbTail = `HMD_KB_TAIL_CYCLES;

  logic [  1:0] ce_ctx;
  logic [ 15:0] tail_ahead_reg;
  logic         strict_admitted;
  logic         short_admitted;
  logic         own_admitted;
  logic [545:0] ce_payload;
  logic [545:0] ce_payload_old;
  logic [  1:0] ce_ctx_old;
  logic         ce_waiting_old;

  assign ce_ctx = m_ce_tok[2:1];

  // Take the tail of the cycle before, one lower
  // The gate registers the limits that the tail sets and judges the work of
  // its own cycle against them. A tail of 0 stays 0.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_ahead_reg <= '0;
    end else if (queued_tail_cycles != '0) begin
      tail_ahead_reg <= queued_tail_cycles - 16'd1;
    end else begin
      tail_ahead_reg <= '0;
    end
  end

  // Predict the time until apply is free for a group
  // The search tail is counted once, as the larger of the tail ahead and a
  // K-best group's own search, less the group's estimate beats. The build's
  // short report is the work ahead of a group of one or two estimate beats.
  function automatic logic admits(input logic kbest, input int beats, input logic [15:0] build);
    int tail;
    int counted;
    tail = int'(tail_ahead_reg);
    counted = (kbest && (KbTail > tail)) ? KbTail : tail;
    counted = (counted > beats) ? counted - beats : 0;
    return int'(queued_apply_cycles) - tail + int'(build) + counted <= GateLimit;
  endfunction

  assign strict_admitted = admits(1'b1, 0, build_pending_cycles);
  assign short_admitted = admits(1'b1, 0, build_short_cycles);
  assign own_admitted = admits(ce_gate_kbest, int'(ce_gate_beats), build_pending_cycles);
  assign ce_payload = {m_ce_last, m_ce_layer, m_ce_block, m_ce_tok, m_ce_data};

  always_ff @(posedge clk) begin
    ce_payload_old <= ce_payload;
    ce_ctx_old     <= ce_ctx;
    ce_waiting_old <= rst_n && m_ce_valid && !m_ce_ready;
  end

  // Ready low in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !s_axis_ce_tready && !s_axis_rx_tready && !s_axis_sym_tready &&
          !m_ce_valid && !m_samp_valid);

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Channel estimates to the Gram stage
  // A beat waiting for the Gram stage stays unless its context is killed.
  a_ce_held :
  assert property (ce_waiting_old |->
      kill[ce_ctx_old] || (m_ce_valid && (ce_payload == ce_payload_old)));

  a_ce_not_killed :
  assert property (m_ce_valid |-> !kill[ce_ctx]);

  // A new group starts only with the Gram stage and the register before it empty
  a_ce_gate_idle :
  assert property (ce_beat_valid && !ce_group_open |-> gram_idle && !ce_out_valid);

  // The CE port takes a group's first beat only with the same stage empty
  a_ce_ahead_idle :
  assert property (ce_gate_ahead |-> gram_idle && !ce_out_valid && !ce_beat_valid);

  // Hold a beat inside a group while the strictest group would wait
  // A K-best group of no beats is the strictest group, judged with the work
  // ahead of a group of one or two estimate beats, and the head's group in
  // progress is not counted.
  a_ce_cut_strictest :
  assert property (ce_gate_cut == short_admitted);

  // Judge the strictest group without a known head, the head's own from the
  // cycle after its load
  a_ce_ahead_strictest :
  assert property (!ce_gate_known |->
      ce_gate_ahead == (gram_idle && strict_admitted && !ce_out_valid && !ce_beat_valid));

  a_ce_ahead_own :
  assert property (ce_gate_known |->
      ce_gate_ahead == (gram_idle && own_admitted && !ce_out_valid && !ce_beat_valid));

  // A beat that can start a group enters the CE port only behind an empty
  // Gram stage and register, so its group cannot wait there after its
  // handshake
  a_ce_mark_taken_idle :
  assert property (ce_input_fire && ce_mark |-> $past(gram_idle && !ce_out_valid));

  // A group leaving the register and a group dropped at the port are never
  // reported in the same cycle
  a_ce_done_apart :
  assert property (!(ce_exit_done && ce_drop_valid));

  // No killed element starts
  a_samp_not_killed :
  assert property (m_samp_valid && samp_re_first |-> !kill[m_samp_ctx]);

  // One admission a cycle
  a_one_admission :
  assert property ($onehot0(admitted));

  a_order_depth :
  assert property (order_count_reg <= 3'd4);

endmodule

bind hmd_ingest hmd_ingest_chk u_ingest_chk (
    .*,
    .admitted       (u_order.admitted),
    .order_count_reg(u_order.order_count_reg),
    .ce_group_open  (u_ce_port.group_open_reg),
    .ce_out_valid   (u_ce_gate.out_valid_reg),
    .ce_exit_done   (u_ce_gate.exit_done),
    .ce_input_fire  (u_ce_port.input_fire),
    .ce_mark        (u_ce_port.mark_reg)
);

bind hmd_ingest hmd_axis_chk #(
    .DATA_W(512),
    .USER_W(24),
    .KEEP_W(1)
) u_ce_axis_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_axis_ce_tvalid),
    .tready(s_axis_ce_tready),
    .tdata (s_axis_ce_tdata),
    .tuser (s_axis_ce_tuser),
    .tlast (s_axis_ce_tlast),
    .tkeep (1'b1)
);

bind hmd_ingest hmd_axis_chk #(
    .DATA_W(512),
    .USER_W(24),
    .KEEP_W(1)
) u_rx_axis_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_axis_rx_tvalid),
    .tready(s_axis_rx_tready),
    .tdata (s_axis_rx_tdata),
    .tuser (s_axis_rx_tuser),
    .tlast (s_axis_rx_tlast),
    .tkeep (1'b1)
);

bind hmd_ingest hmd_axis_chk #(
    .DATA_W(512),
    .USER_W(24),
    .KEEP_W(1)
) u_sym_axis_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_axis_sym_tvalid),
    .tready(s_axis_sym_tready),
    .tdata (s_axis_sym_tdata),
    .tuser (s_axis_sym_tuser),
    .tlast (s_axis_sym_tlast),
    .tkeep (1'b1)
);
