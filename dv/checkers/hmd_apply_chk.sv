// Apply checker

`include "hmd_defs.vh"

module hmd_apply_chk #(
    parameter int OUT_DEPTH = `HMD_OUT_DEPTH,
    parameter int LOOP_DELAY = 13,
    parameter int LOOP_W    = 7,
    parameter int KB_DEPTH  = `HMD_KB_STORE_DEPTH,
    parameter int COUNT_W   = $clog2(OUT_DEPTH + KB_DEPTH + 1) + 1,
    parameter int CREDIT_W  = $clog2(OUT_DEPTH + 1),
    parameter int KB_CREDIT_W = $clog2(KB_DEPTH + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          3:0] kill,
    input logic                 app_valid,
    input logic                 app_take,
    input logic                 app_slot,
    input logic                 info_slot,
    input logic                 app_release,
    input logic                 app_release_slot,
    input logic                 samp_valid,
    input logic                 samp_ready,
    input logic [          1:0] samp_ctx,
    input logic [          9:0] samp_group,
    input logic                 out_elem_done,
    input logic [          1:0] out_elem_ctx,
    input logic                 out_elem_entry,
    input logic                 out_credit,
    input logic                 active_reg,
    input logic                 cur_slot_reg,
    input logic [          1:0] cur_ctx_reg,
    input logic [          9:0] cur_group_reg,
    input logic                 boundary_reg,
    input logic                 accept,
    input logic                 take,
    input logic                 start,
    input logic                 stop,
    input logic                 stepping_reg,
    input logic                 array_issue,
    input logic                 issue_done,
    input logic                 demap_free,
    input logic [ CREDIT_W-1:0] credit_reg,
    input logic [ CREDIT_W-1:0] backlog_beats,
    input logic [4*COUNT_W-1:0] ctx_count_reg,
    input logic [2*COUNT_W-1:0] entry_count_reg,
    input logic                  beat,
    input logic                  ret_valid,
    input logic                  ret_final,
    input logic                  ret_entry,
    input logic                  final_free,
    input logic                  beat_jacobi,
    input logic [LOOP_DELAY-1:0] reservations,
    input logic [         15:0] app_remaining,
    input logic [         12:0] remaining_reg,
    input logic                  group_end,
    input logic [          6:0] drain_start,
    input logic [          6:0] pending_reg,
    input logic [ 2*LOOP_W-1:0] loop_count,
    input logic                  jacobi_valid,
    input logic                  jacobi_entry,
    input logic                  res_valid_reg,
    input logic                  res_jacobi,
    input logic                  kb_rec_ready,
    input logic                  kb_rec_ready_slot,
    input logic                  kb_credit,
    input logic [KB_CREDIT_W-1:0] kb_credit_reg,
    input logic                  info_kbest,
    input logic                  beat_kbest,
    input logic                  kb_free,
    input logic                  m_xa_valid,
    input logic                  m_xa_kbest,
    input logic                  m_xa_tx,
    input logic                  m_xa_entry,
    input logic                  m_xa_elem_last
);

  // Slot hand-over
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) app_take |-> app_valid && !active_reg);

  // The take uses the record registered in the cycle before
  a_take_slot :
  assert property (@(posedge clk) disable iff (!rst_n) app_take |-> app_slot == info_slot);

  a_release_not_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      app_release |-> !active_reg || (app_release_slot != cur_slot_reg));

  // A processed beat belongs to the group of the slot it is applied with
  a_beat_of_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> samp_ctx == cur_ctx_reg && samp_group == cur_group_reg);

  // No element of a killed context is started
  a_no_killed_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      samp_valid && samp_ready && start |-> !kill[samp_ctx]);

  // A downlink element that has started runs to its last block first
  a_stop_on_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_reg && kill[cur_ctx_reg] && !stepping_reg |-> stop && !accept);

  a_no_beat_while_stepping :
  assert property (@(posedge clk) disable iff (!rst_n) stepping_reg |-> !accept && !take && active_reg);

  a_step_issued :
  assert property (@(posedge clk) disable iff (!rst_n) stepping_reg |-> array_issue);

  // An element reaches the demapper only once it is free
  a_demap_paced :
  assert property (@(posedge clk) disable iff (!rst_n) issue_done && !beat_kbest |-> demap_free);

  // Output buffer credits never exceed the buffer
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_reg <= CREDIT_W'(OUT_DEPTH));

  a_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n) out_credit |-> credit_reg < CREDIT_W'(OUT_DEPTH));

  // The backlog for the estimate gate is the credit in use
  a_backlog_credit :
  assert property (@(posedge clk) disable iff (!rst_n) backlog_beats + credit_reg == CREDIT_W'(OUT_DEPTH));

  // Elements leave only after they were counted in
  for (genvar c = 0; c < 4; c++) begin : g_ctx
    a_ctx_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_elem_done && out_elem_ctx == 2'(c) |-> ctx_count_reg[c*COUNT_W+:COUNT_W] != '0);
  end

  for (genvar e = 0; e < 2; e++) begin : g_entry
    a_entry_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_elem_done && out_elem_entry == 1'(e) |-> entry_count_reg[e*COUNT_W+:COUNT_W] != '0);
  end

  // Jacobi loop
  // A result comes back exactly when its issue reserved the cycle, and it
  // always issues then.
  a_return_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid == reservations[0]);

  a_return_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> !beat && !stepping_reg);

  // A slot is released only when none of its elements is left in the loop
  a_release_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      app_release |-> loop_count[app_release_slot*LOOP_W+:LOOP_W] == '0);

  for (genvar e = 0; e < 2; e++) begin : g_loop
    a_loop_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        jacobi_valid && jacobi_entry == 1'(e) |-> loop_count[e*LOOP_W+:LOOP_W] != '0);

    a_pass_in_loop :
    assert property (@(posedge clk) disable iff (!rst_n)
        ret_valid && ret_entry == 1'(e) |-> loop_count[e*LOOP_W+:LOOP_W] != '0);
  end

  // Remaining apply work
  // The report for the estimate gate never runs ahead of the array. It is
  // zero only with no group in apply and the loop empty, it covers every
  // reserved return, and at a Jacobi group's end it covers the K + 1 loop
  // delays until the group's final pass.
  a_remaining_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      app_remaining == '0 |-> !active_reg && reservations == '0);

  a_remaining_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !active_reg |-> remaining_reg == '0);

  for (genvar r = 0; r < LOOP_DELAY; r++) begin : g_reserved
    a_remaining_return :
    assert property (@(posedge clk) disable iff (!rst_n) reservations[r] |-> app_remaining > 16'(r));
  end

  a_remaining_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_end && beat_jacobi |-> app_remaining > 16'(drain_start));

  // Every counted return is in the loop, so the count empties with it
  a_pending_loop :
  assert property (@(posedge clk) disable iff (!rst_n) reservations == '0 |-> pending_reg == '0);

  // Jacobi results never meet exact or downlink results on the xa bus
  a_xa_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(jacobi_valid && res_valid_reg && !res_jacobi));

  // A Jacobi element's final result is followed by the next exact or
  // downlink result only after the demapper is done with it
  a_final_paced :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_done && !beat_jacobi |-> final_free);

  // K-best slots
  // A K-best slot is taken only once the search holds its record, which the
  // search's registered ready says by naming the slot of the decoded offer.
  a_kb_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      app_take && info_kbest |-> kb_rec_ready && kb_rec_ready_slot == info_slot);

  // K-best store credits never go below zero or above the store
  a_kb_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) kb_credit_reg <= KB_CREDIT_W'(KB_DEPTH));

  a_kb_credit_start :
  assert property (@(posedge clk) disable iff (!rst_n) start && beat_kbest |-> kb_credit_reg != '0);

  a_kb_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n) kb_credit |-> kb_credit_reg < KB_CREDIT_W'(KB_DEPTH));

  // K-best elements issue and leave at least four cycles apart
  a_kb_paced :
  assert property (@(posedge clk) disable iff (!rst_n) issue_done && beat_kbest |-> kb_free);

  // Reset clears the pacing, so the elements before it do not count
  logic       xa_kbest;
  logic [2:0] xa_kbest_recent;

  assign xa_kbest = m_xa_valid && m_xa_kbest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xa_kbest_recent <= '0;
    end else begin
      xa_kbest_recent <= {xa_kbest_recent[1:0], xa_kbest};
    end
  end

  a_kb_interval :
  assert property (@(posedge clk) disable iff (!rst_n) xa_kbest |-> xa_kbest_recent == '0);

  // The K-best flag marks exactly the elements of K-best slots, one beat
  // each. An entry is taken again only after its elements have left, so the
  // flag of its last take names the group of every element on the bus.
  logic [1:0] entry_kbest_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_kbest_reg <= '0;
    end else if (take) begin
      entry_kbest_reg[info_slot] <= info_kbest;
    end
  end

  a_xa_kbest_slot :
  assert property (@(posedge clk) disable iff (!rst_n) m_xa_valid |-> m_xa_kbest == entry_kbest_reg[m_xa_entry]);

  a_xa_kbest_beat :
  assert property (@(posedge clk) disable iff (!rst_n) xa_kbest |-> m_xa_elem_last && !m_xa_tx);

  logic unused_inputs;
  assign unused_inputs = ^{take, boundary_reg, ret_final};

endmodule

bind hmd_apply hmd_apply_chk #(
    .OUT_DEPTH(OUT_DEPTH),
    .COUNT_W  (COUNT_W),
    .CREDIT_W (CREDIT_W),
    .LOOP_DELAY(LOOP_DELAY),
    .LOOP_W   (LOOP_W),
    .KB_DEPTH (KB_DEPTH),
    .KB_CREDIT_W(KB_CREDIT_W)
) u_apply_chk (
    .*,
    .demap_free     (u_pace.demap_free),
    .kb_free        (u_pace.kb_free),
    .credit_reg     (u_credit.credit_reg),
    .kb_credit_reg  (u_credit.kb_credit_reg),
    .ctx_count_reg  (u_credit.ctx_count_reg),
    .entry_count_reg(u_credit.entry_count_reg),
    .drain_start    (u_reserve.drain_start),
    .pending_reg    (u_reserve.pending_reg),
    .jacobi_valid   (u_result.jacobi_valid),
    .jacobi_entry   (u_result.jacobi_entry),
    .res_valid_reg  (u_result.res_valid_reg),
    .res_jacobi     (u_result.res_jacobi)
);
