// Top-level job and context checker

module hmd_top_chk #(
    parameter int NUM_CTX = 4,
    parameter int CTX_W = 2,
    parameter int SEARCH_COUNT_W = 12,
    parameter int TAIL_W = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               admit_valid,
    input logic [  CTX_W-1:0] admit_ctx,
    input logic [NUM_CTX-1:0] ctx_valid,
    input logic [NUM_CTX-1:0] kill,
    input logic [NUM_CTX-1:0] ctx_dir,
    input logic               eoj_sent,
    input logic [  CTX_W-1:0] eoj_ctx,
    input logic               beat_valid,
    input logic               beat_tx,
    input logic [  CTX_W-1:0] beat_ctx,
    input logic               kb_beat_valid,
    input logic [  CTX_W-1:0] kb_beat_ctx,
    input logic               xa_valid,
    input logic               xa_kbest,
    input logic               xa_tx,
    input logic               llr_eoj_taken,
    input logic               tx_eoj_taken,
    input logic [  CTX_W-1:0] ce_job_ctx,
    input logic               ce_job_done,
    input logic [  CTX_W-1:0] ce_job_done_ctx,
    input logic [  CTX_W-1:0] rx_job_ctx,
    input logic               rx_job_done,
    input logic [  CTX_W-1:0] rx_job_done_ctx,
    input logic [  CTX_W-1:0] sym_job_ctx,
    input logic               sym_job_done,
    input logic [  CTX_W-1:0] sym_job_done_ctx,
    input logic               ce_group_done,
    input logic [  CTX_W-1:0] ce_group_ctx,
    input logic               gram_group_drop,
    input logic [  CTX_W-1:0] gram_drop_ctx,
    input logic               bld_group_done,
    input logic [  CTX_W-1:0] bld_group_ctx,
    input logic               bld_group_last,
    input logic               app_group_done,
    input logic [  CTX_W-1:0] app_group_ctx,
    input logic               app_valid,
    input logic               app_slot,
    input logic               app_kbest,
    input logic               app_take,
    input logic               kb_rec_ready,
    input logic               kb_rec_ready_slot,
    input logic [SEARCH_COUNT_W-1:0] kb_search_count,
    input logic                      kb_tail_counted,
    input logic [        TAIL_W-1:0] kb_tail_left
);

  logic [NUM_CTX-1:0] eoj_owed_reg;
  logic [       15:0] built_reg   [NUM_CTX];
  logic [       15:0] applied_reg [NUM_CTX];
  logic               unused_last;

  assign unused_last = bld_group_last;

  // Track each context use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eoj_owed_reg <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        built_reg[c]   <= '0;
        applied_reg[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (admit_valid && admit_ctx == CTX_W'(c)) begin
          eoj_owed_reg[c] <= 1'b1;
          built_reg[c]    <= '0;
          applied_reg[c]  <= '0;
        end else begin
          if (eoj_sent && eoj_ctx == CTX_W'(c)) begin
            eoj_owed_reg[c] <= 1'b0;
          end
          if (bld_group_done && bld_group_ctx == CTX_W'(c)) begin
            built_reg[c] <= built_reg[c] + 16'd1;
          end
          if (app_group_done && app_group_ctx == CTX_W'(c)) begin
            applied_reg[c] <= applied_reg[c] + 16'd1;
          end
        end
      end
    end
  end

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // One end-of-job beat per admitted job
  // hmd_seq's own checker covers the kill level and the freeing of contexts,
  // so this one checks only what spans several units.
  a_admit_eoj_paid :
  assert property (admit_valid |-> !eoj_owed_reg[admit_ctx]);

  a_eoj_owed :
  assert property (eoj_sent |-> eoj_owed_reg[eoj_ctx]);

  generate
    for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
      // Apply never finishes more groups of a job than the build has released
      a_applied_after_built :
      assert property (applied_reg[c] <= built_reg[c]);
    end
  endgenerate

  // Port progress agrees with the sequencer's heads
  a_ce_done_head :
  assert property (ce_job_done |-> ce_job_done_ctx == ce_job_ctx);

  a_rx_done_head :
  assert property (rx_job_done |-> rx_job_done_ctx == rx_job_ctx);

  a_sym_done_head :
  assert property (sym_job_done |-> sym_job_done_ctx == sym_job_ctx);

  // Work of a context only while it is held
  a_ce_group_context :
  assert property (ce_group_done |-> ctx_valid[ce_group_ctx]);

  a_gram_drop_killed :
  assert property (gram_group_drop |-> kill[gram_drop_ctx]);

  a_build_context :
  assert property (bld_group_done |-> ctx_valid[bld_group_ctx]);

  a_apply_context :
  assert property (app_group_done |-> ctx_valid[app_group_ctx]);

  // Each output beat and end-of-job beat leaves on its job's own port
  a_beat_direction :
  assert property (beat_valid |-> ctx_valid[beat_ctx] && beat_tx == ctx_dir[beat_ctx]);

  // K-best beats belong to uplink jobs, and a K-best element is no TX block
  a_kb_beat_direction :
  assert property (kb_beat_valid |-> ctx_valid[kb_beat_ctx] && !ctx_dir[kb_beat_ctx]);

  a_kb_element_uplink :
  assert property (xa_valid && xa_kbest |-> !xa_tx);

  a_llr_eoj_uplink :
  assert property (llr_eoj_taken |-> eoj_sent && !ctx_dir[eoj_ctx]);

  a_tx_eoj_downlink :
  assert property (tx_eoj_taken |-> eoj_sent && ctx_dir[eoj_ctx]);

  // W slot hand-over
  // Apply and the search both answer the offer of the cycle before from
  // registers, so a slot is taken only after it has been on offer for a
  // cycle, and a K-best slot only while the search's ready names it.
  a_take_offer_held :
  assert property (app_take && app_valid |-> $past(rst_n) && $past(app_valid) && $past(app_slot) == app_slot);

  a_kb_take_named :
  assert property (app_take && app_valid && app_kbest |-> kb_rec_ready && kb_rec_ready_slot == app_slot);

  // The search tail outlasts the search
  // The estimate gate holds groups back by the weight buffer's tail, so the
  // tail must still be counted while any K-best element is in the search.
  a_kb_tail_covers_search :
  assert property (kb_search_count != '0 |-> kb_tail_counted || kb_tail_left != '0);

endmodule

bind hmd_top hmd_top_chk #(
    .NUM_CTX       (`HMD_NUM_CTX),
    .CTX_W         (`HMD_CTX_W),
    .SEARCH_COUNT_W($bits(u_kbest.count_reg)),
    .TAIL_W        ($bits(u_wbuf.kb_tail_reg))
) u_top_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .admit_valid     (admit_valid),
    .admit_ctx       (admit_ctx),
    .ctx_valid       (ctx_valid),
    .kill            (kill),
    .ctx_dir         (ctx_dir),
    .eoj_sent        (eoj_sent),
    .eoj_ctx         (eoj_ctx),
    .beat_valid      (beat_valid),
    .beat_tx         (beat_tx),
    .beat_ctx        (beat_ctx),
    .kb_beat_valid   (kb_beat_valid),
    .kb_beat_ctx     (kb_beat_ctx),
    .xa_valid        (xa_valid),
    .xa_kbest        (xa_kbest),
    .xa_tx           (xa_tx),
    .llr_eoj_taken   (m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tuser[`HMD_U_EOJ_BIT]),
    .tx_eoj_taken    (m_axis_tx_tvalid && m_axis_tx_tready && m_axis_tx_tuser[`HMD_U_EOJ_BIT]),
    .ce_job_ctx      (ce_job_ctx),
    .ce_job_done     (ce_job_done),
    .ce_job_done_ctx (ce_job_done_ctx),
    .rx_job_ctx      (rx_job_ctx),
    .rx_job_done     (rx_job_done),
    .rx_job_done_ctx (rx_job_done_ctx),
    .sym_job_ctx     (sym_job_ctx),
    .sym_job_done    (sym_job_done),
    .sym_job_done_ctx(sym_job_done_ctx),
    .ce_group_done   (ce_group_done),
    .ce_group_ctx    (ce_group_ctx),
    .gram_group_drop (gram_group_drop),
    .gram_drop_ctx   (gram_drop_ctx),
    .bld_group_done  (bld_group_done),
    .bld_group_ctx   (bld_group_ctx),
    .bld_group_last  (bld_group_last),
    .app_group_done  (app_group_done),
    .app_group_ctx   (app_group_ctx),
    .app_valid       (app_valid),
    .app_slot        (app_slot),
    .app_kbest       (app_rec[`HMD_R_KBEST_BIT]),
    .app_take        (app_take),
    .kb_rec_ready    (kb_rec_ready),
    .kb_rec_ready_slot(kb_rec_ready_slot),
    .kb_search_count (u_kbest.count_reg),
    .kb_tail_counted (u_wbuf.kb_counted),
    .kb_tail_left    (u_wbuf.kb_tail_reg)
);
