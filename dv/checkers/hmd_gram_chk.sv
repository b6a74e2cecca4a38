// Gram checker

module hmd_gram_chk #(
    parameter int NUM_LAYERS = 16,
    parameter int GH_W = NUM_LAYERS * (NUM_LAYERS + 1) / 2 * 36
) (
    input logic            clk,
    input logic            rst_n,
    input logic [     3:0] kill,
    // Intake
    input logic            s_ce_valid,
    input logic            s_ce_ready,
    input logic [     1:0] in_ctx,
    input logic            take,
    input logic            starting,
    input logic            hold_valid,
    input logic            hold_load,
    input logic            write_valid,
    input logic            write_slot,
    input logic            fill_ready,
    // Group and slots
    input logic [     1:0] group_state,
    input logic [     1:0] group_ctx,
    input logic            group_slot,
    input logic [     1:0] slot0_state,
    input logic [     1:0] slot1_state,
    input logic            abandon,
    input logic            handed_over,
    input logic            bfp_done,
    input logic            bfp_pop,
    input logic            bfp_f_valid,
    input logic [     2:0] bfp_count,
    input logic            stage_busy,
    input logic [     7:0] array_gram_pipe,
    // Array port
    input logic            arr_op_valid,
    input logic [     7:0] arr_op_tag,
    input logic            arr_res_valid,
    input logic [     7:0] arr_res_tag,
    input logic            issue_valid,
    // Buffer reads
    input logic            ceb_rd_en,
    input logic            ceb_rd_slot,
    input logic            ceb_release,
    // Hand-over
    input logic            gh_valid,
    input logic            gh_take,
    input logic [GH_W-1:0] gh_a,
    input logic [     4:0] gh_f,
    input logic [    26:0] gh_tok,
    input logic            gh_ce_slot,
    input logic [     3:0] gram_busy_ctx,
    input logic            gram_group_drop,
    input logic [     1:0] gram_drop_ctx
);

  localparam logic [1:0] GROUP_IDLE = 2'd0;
  localparam logic [1:0] GROUP_ARRIVE = 2'd1;
  localparam logic [1:0] GROUP_BUILD = 2'd2;
  localparam logic [1:0] GROUP_READY = 2'd3;
  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_GRAM = 2'd1;
  localparam logic [1:0] SLOT_CHOL = 2'd2;

  logic [1:0] group_slot_state;
  logic [1:0] read_slot_state;
  logic [1:0] write_slot_state;
  logic       slot_free;
  logic       gram_in_flight;

  assign group_slot_state = group_slot ? slot1_state : slot0_state;
  assign read_slot_state  = ceb_rd_slot ? slot1_state : slot0_state;
  assign write_slot_state = write_slot ? slot1_state : slot0_state;
  assign slot_free        = slot0_state == SLOT_FREE || slot1_state == SLOT_FREE;
  assign gram_in_flight   = |array_gram_pipe;

  // Check the intake
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ce_ready |-> (group_state == GROUP_IDLE && slot_free) ||
                     (group_state == GROUP_ARRIVE && !hold_valid && !kill[group_ctx]));

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> s_ce_valid && s_ce_ready && !kill[in_ctx]);

  a_killed_beat_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ce_valid && s_ce_ready && kill[in_ctx] |-> !hold_load && !(write_valid && !hold_valid));

  a_hold_single :
  assert property (@(posedge clk) disable iff (!rst_n) hold_load |-> !hold_valid);

  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> fill_ready);

  // Keep a new group off a finished A
  a_no_beat_while_built :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_state == GROUP_BUILD || group_state == GROUP_READY |-> !s_ce_ready);

  a_start_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      starting |-> !stage_busy && !gram_in_flight && bfp_count == 3'd0 && !bfp_f_valid);

  // Check slot ownership
  a_slot_legal :
  assert property (@(posedge clk) disable iff (!rst_n) slot0_state != 2'd3 && slot1_state != 2'd3);

  a_one_gram_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(slot0_state == SLOT_GRAM && slot1_state == SLOT_GRAM));

  a_group_owns_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_state != GROUP_IDLE |-> group_slot_state == SLOT_GRAM);

  a_write_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write_slot_state == SLOT_GRAM || (starting && write_slot_state == SLOT_FREE));

  a_read_chol_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ceb_rd_en |-> read_slot_state == SLOT_CHOL);

  a_release_chol_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ceb_release |-> read_slot_state == SLOT_CHOL);

  a_release_frees :
  assert property (@(posedge clk) disable iff (!rst_n) ceb_release |=> ($past(
      ceb_rd_slot
  ) ? slot1_state : slot0_state) == SLOT_FREE);

  // Check the hand-over
  a_take_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) gh_take |-> gh_valid);

  // hmd_chol never takes a group of a killed context
  a_take_live :
  assert property (@(posedge clk) disable iff (!rst_n) gh_take |-> !kill[group_ctx]);

  a_handover_built :
  assert property (@(posedge clk) disable iff (!rst_n)
      gh_valid |-> group_state == GROUP_READY && !stage_busy &&
                   !gram_in_flight && bfp_count == 3'd0);

  a_handover_stable :
  assert property (@(posedge clk) disable iff (!rst_n) gh_valid && !gh_take && !kill[group_ctx] |=> $stable(
      gh_a
  ) && $stable(
      gh_f
  ) && $stable(
      gh_tok
  ) && $stable(
      gh_ce_slot
  ));

  a_handover_frees :
  assert property (@(posedge clk) disable iff (!rst_n)
      handed_over |=> group_state == GROUP_IDLE && gram_busy_ctx == 4'd0 &&
                      ($past(
      gh_ce_slot
  ) ? slot1_state : slot0_state) == SLOT_CHOL);

  a_exponent_range :
  assert property (@(posedge clk) disable iff (!rst_n) gh_valid |-> $signed(
      gh_f
  ) >= -5'sd8 && $signed(
      gh_f
  ) <= 5'sd11);

  a_done_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) bfp_done |-> group_state == GROUP_BUILD);

  // Check kills
  a_kill_frees :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_state != GROUP_IDLE && kill[group_ctx] |=>
          group_state == GROUP_IDLE && gram_busy_ctx == 4'd0 && !stage_busy &&
          !gram_in_flight && bfp_count == 3'd0 &&
          ($past(
      group_slot
  ) ? slot1_state : slot0_state) == SLOT_FREE && gram_group_drop && gram_drop_ctx == $past(
      group_ctx
  ));

  a_drop_only_on_kill :
  assert property (@(posedge clk) disable iff (!rst_n) gram_group_drop |-> $past(rst_n) && $past(abandon));

  a_busy_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      gram_busy_ctx == ((group_state != GROUP_IDLE) ? (4'd1 << group_ctx) : 4'd0));

  // Check the array port
  a_chol_first :
  assert property (@(posedge clk) disable iff (!rst_n) arr_op_valid |-> !issue_valid);

  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_op_valid |-> ##8 arr_res_valid && arr_res_tag == $past(
      arr_op_tag, 8
  ));

  // Reset clears the array pipeline, so an op from before it never returns
  logic [7:0] op_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_pipe <= '0;
    end else begin
      op_pipe <= {op_pipe[6:0], arr_op_valid};
    end
  end

  a_result_from_op :
  assert property (@(posedge clk) disable iff (!rst_n) arr_res_valid |-> op_pipe[7]);

  // Check the exponent queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bfp_count <= 3'd3);

  a_round_after_exponent :
  assert property (@(posedge clk) disable iff (!rst_n) bfp_pop |-> bfp_f_valid);

endmodule

bind hmd_gram hmd_gram_chk #(
    .NUM_LAYERS(NUM_LAYERS)
) u_gram_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .kill           (kill),
    .s_ce_valid     (s_ce_valid),
    .s_ce_ready     (s_ce_ready),
    .in_ctx         (in_ctx),
    .take           (take),
    .starting       (starting),
    .hold_valid     (hold_valid_reg),
    .hold_load      (hold_load),
    .write_valid    (write_valid),
    .write_slot     (write_slot),
    .fill_ready     (fill_ready),
    .group_state    (group_state_reg),
    .group_ctx      (group_ctx_reg),
    .group_slot     (group_slot_reg),
    .slot0_state    (slot_state_reg[0]),
    .slot1_state    (slot_state_reg[1]),
    .abandon        (abandon),
    .handed_over    (handed_over),
    .bfp_done       (bfp_done),
    .bfp_pop        (u_bfp.pop),
    .bfp_f_valid    (u_bfp.f_valid_reg),
    .bfp_count      (u_bfp.count_reg),
    .stage_busy     (u_stage.fill_full_reg || u_stage.comp_busy_reg),
    .array_gram_pipe(u_array.valid_pipe_reg & u_array.gram_pipe_reg),
    .arr_op_valid   (arr_op_valid),
    .arr_op_tag     (arr_op_tag),
    .arr_res_valid  (arr_res_valid),
    .arr_res_tag    (arr_res_tag),
    .issue_valid    (issue_valid),
    .ceb_rd_en      (ceb_rd_en),
    .ceb_rd_slot    (ceb_rd_slot),
    .ceb_release    (ceb_release),
    .gh_valid       (gh_valid),
    .gh_take        (gh_take),
    .gh_a           (gh_a),
    .gh_f           (gh_f),
    .gh_tok         (gh_tok),
    .gh_ce_slot     (gh_ce_slot),
    .gram_busy_ctx  (gram_busy_ctx),
    .gram_group_drop(gram_group_drop),
    .gram_drop_ctx  (gram_drop_ctx)
);
