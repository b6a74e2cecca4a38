// Cholesky checker

module hmd_chol_chk #(
    parameter int NUM_ANT = 64,
    parameter int NUM_LAYERS = 16,
    parameter int SLOTS = NUM_LAYERS / 2,
    parameter int CHUNKS = (NUM_ANT + NUM_LAYERS) / SLOTS,
    parameter int CHUNK_W = $clog2(CHUNKS),
    parameter int REC_W = 87,
    parameter int NS_BIT = 66,
    parameter longint PIVOT_FLOOR = 2097152
) (
    input logic                  clk,
    input logic                  rst_n,
    // Group
    input logic                  busy,
    input logic [           1:0] ctx,
    input logic [           4:0] layers,
    input logic                  flush,
    input logic                  gh_valid,
    input logic                  gh_take,
    input logic                  gh_ce_slot,
    input logic [           3:0] chol_busy_ctx,
    input logic                  bld_group_done,
    input logic [           1:0] bld_group_ctx,
    // Ops
    input logic                  op_read,
    input logic [           1:0] op_type,
    input logic [           3:0] op_row,
    input logic                  op_pass,
    input logic [   CHUNK_W-1:0] op_chunk,
    input logic                  fact_read,
    input logic                  bwd_issue,
    input logic [NUM_LAYERS-1:0] ms_valid,
    input logic                  arr_op_valid,
    input logic [ 8*16*36-1:0] arr_op_a,
    input logic [ 8*16*48-1:0] arr_op_b,
    input logic [           7:0] arr_op_tag,
    input logic                  arr_res_valid,
    input logic [           7:0] arr_res_tag,
    // Store writes
    input logic                  lcol_we,
    input logic [           3:0] lcol_col,
    input logic                  lcol_pass,
    input logic                  work_we,
    input logic                  work_bwd,
    input logic [           3:0] work_row,
    input logic [   CHUNK_W-1:0] work_chunk,
    // Pivots
    input logic                  chol_req_valid,
    input logic [          31:0] chol_req_value,
    input logic                  fact_req_valid,
    input logic                  pc_req_valid,
    input logic                  jac_req_valid,
    input logic                  jac_req_ready,
    input logic                  dl,
    input logic                  jacobi,
    input logic                  fallback,
    input logic                  ul_rd_en,
    input logic                  jac_rd_en,
    input logic                  ul_we,
    input logic                  jac_we,
    input logic                  ul_shift_we,
    input logic                  jac_shift_we,
    input logic                  pivot_low,
    input logic                  pivot_wait,
    input logic                  pivot_accept,
    input logic                  near_singular,
    // Channel-estimate slot
    input logic                  ceb_rd_en,
    input logic                  ceb_rd_slot,
    input logic                  ceb_release,
    // W slot
    input logic                  bld_claim,
    input logic                  bld_slot_free,
    input logic                  bld_claim_slot,
    input logic                  bld_rec_we,
    input logic                  bld_rec_slot,
    input logic [     REC_W-1:0] bld_rec,
    input logic                  bld_we,
    input logic                  bld_slot,
    input logic                  bld_shift_we,
    input logic                  bld_ns_set,
    input logic                  bld_done,
    input logic                  bld_abandon,
    input logic                  jr_we,
    input logic                  jr_slot,
    // Parameter step
    input logic                  prm_req_valid,
    input logic                  prm_req_ready,
    input logic                  prm_req_slot,
    input logic [           3:0] prm_req_layer,
    input logic [          31:0] prm_req_dd,
    input logic                  prm_req_last
);

  localparam logic [1:0] OP_FACT = 2'd0;
  localparam logic [1:0] OP_FWD = 2'd1;
  localparam logic [1:0] OP_BWD = 2'd2;
  localparam int ID_CHUNKS = 2;
  localparam int ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;

  // The schedule takes a pivot result no sooner than this after its request
  localparam int PIVOT_LAT_MIN = 8;

  // Bookkeeping per group, independent of the design's own scoreboard
  logic [NUM_LAYERS-1:0] column_pass0_q;
  logic [NUM_LAYERS-1:0] column_pass1_q;
  logic [4:0] zrows_q[CHUNKS];
  logic [NUM_LAYERS-1:0] wrows_q[CHUNKS];
  logic claimed_q;
  logic slot_q;
  logic ended_q;
  logic released_q;
  logic ce_slot_q;
  logic left_q;
  logic [5:0] since_request_q;

  // Row indices at the build size
  logic [3:0] fact_source;
  logic [3:0] bwd_source;
  logic [3:0] last_layer;
  logic [ROW_W-1:0] lcol_index;
  logic [ROW_W-1:0] work_index;
  logic [ROW_W-1:0] op_index;
  logic [ROW_W-1:0] fact_index;
  logic [ROW_W-1:0] bwd_index;
  logic [ROW_W-1:0] last_index;

  assign fact_source = op_row - 4'd2;
  assign bwd_source  = op_row + 4'd2;
  assign last_layer  = layers[3:0] - 4'd1;
  assign lcol_index  = lcol_col[ROW_W-1:0];
  assign work_index  = work_row[ROW_W-1:0];
  assign op_index    = op_row[ROW_W-1:0];
  assign fact_index  = fact_source[ROW_W-1:0];
  assign bwd_index   = bwd_source[ROW_W-1:0];
  assign last_index  = last_layer[ROW_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || gh_take) begin
      column_pass0_q  <= '0;
      column_pass1_q  <= '0;
      claimed_q       <= 1'b0;
      ended_q         <= 1'b0;
      released_q      <= 1'b0;
      left_q          <= 1'b0;
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        zrows_q[chunk] <= '0;
        wrows_q[chunk] <= '0;
      end
    end else begin
      if (lcol_we && !lcol_pass) begin
        column_pass0_q[lcol_index] <= 1'b1;
      end
      if (lcol_we && lcol_pass) begin
        column_pass1_q[lcol_index] <= 1'b1;
      end
      if (work_we && !work_bwd) begin
        zrows_q[work_chunk] <= zrows_q[work_chunk] + 5'd1;
      end
      if (work_we && work_bwd) begin
        wrows_q[work_chunk][work_index] <= 1'b1;
      end
      if (bld_claim) begin
        claimed_q <= 1'b1;
        slot_q    <= bld_claim_slot;
      end
      if (bld_done || bld_abandon) begin
        ended_q <= 1'b1;
      end
      if (ceb_release) begin
        released_q <= 1'b1;
      end
      if (bld_group_done) begin
        left_q <= 1'b1;
      end
    end

    if (gh_take) begin
      ce_slot_q <= gh_ce_slot;
    end

    if (!rst_n || fact_req_valid) begin
      since_request_q <= '0;
    end else if (since_request_q != '1) begin
      since_request_q <= since_request_q + 6'd1;
    end
  end

  // Group ownership
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) gh_take |-> gh_valid && !busy);

  a_busy_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) chol_busy_ctx == (busy ? (4'd1 << ctx) : 4'd0));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> !arr_op_valid && !chol_req_valid && !prm_req_valid && !bld_claim && !bld_we && !bld_shift_we
                && !ceb_rd_en && !jr_we);

  a_group_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) bld_group_done |-> !left_q);

  a_group_done_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) bld_group_done |-> bld_group_ctx == $past(ctx));

  a_flush_busy :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> busy);

  // Array ops carry only operands that exist
  a_op_busy :
  assert property (@(posedge clk) disable iff (!rst_n) arr_op_valid |-> busy);

  a_op_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !arr_op_valid |-> arr_op_a == '0 && arr_op_b == '0);

  if (SLOTS < 8) begin : g_narrow
    a_op_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
        arr_op_a[8*16*36-1:SLOTS*16*36] == '0 && arr_op_b[8*16*48-1:SLOTS*16*48] == '0);
  end

  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_res_valid |-> $past(arr_op_valid, 8) && arr_res_tag == $past(arr_op_tag, 8));

  a_fact_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read && op_type == OP_FACT && op_row >= 4'd2 |->
          (op_pass ? column_pass1_q[fact_index] : column_pass0_q[fact_index]));

  a_fwd_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read && op_type == OP_FWD |-> ms_valid[op_index] && zrows_q[op_chunk] == {1'b0, op_row});

  a_bwd_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read && op_type == OP_BWD |-> op_chunk >= CHUNK_W'(ID_CHUNKS) && zrows_q[op_chunk] == layers
          && ({1'b0, op_row} + 5'd2 >= layers || wrows_q[op_chunk][bwd_index]));

  a_bwd_slot :
  assert property (@(posedge clk) disable iff (!rst_n) op_read && op_type == OP_BWD |-> claimed_q);

  a_fact_first :
  assert property (@(posedge clk) disable iff (!rst_n) !(fact_read && bwd_issue));

  // Pivots and the near-singular flag
  a_one_pivot :
  assert property (@(posedge clk) disable iff (!rst_n) fact_req_valid |-> !pivot_wait);

  a_pivot_latency :
  assert property (@(posedge clk) disable iff (!rst_n) pivot_accept |-> since_request_q >= 6'(PIVOT_LAT_MIN - 1));

  // A pivot request is never below the floor of the threshold
  a_pivot_floor :
  assert property (@(posedge clk) disable iff (!rst_n) fact_req_valid |-> chol_req_value >= 32'(PIVOT_FLOOR));

  // A Jacobi request waits while another is offered
  a_one_requester :
  assert property (@(posedge clk) disable iff (!rst_n) !(fact_req_valid && pc_req_valid));

  a_jacobi_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      jac_req_valid && (fact_req_valid || pc_req_valid) |-> chol_req_valid && !jac_req_ready);

  a_precode_after_pivots :
  assert property (@(posedge clk) disable iff (!rst_n) pc_req_valid |-> dl && ms_valid[last_index]);

  // A downlink group has no parameter step and no identity columns
  a_dl_no_prm :
  assert property (@(posedge clk) disable iff (!rst_n) busy && dl |-> !prm_req_valid);

  a_dl_no_identity :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read && op_type == OP_FWD && dl |-> op_chunk >= CHUNK_W'(ID_CHUNKS));

  a_clamp_flag :
  assert property (@(posedge clk) disable iff (!rst_n || flush) fact_req_valid && pivot_low |=> near_singular);

  a_record_flag :
  assert property (@(posedge clk) disable iff (!rst_n) bld_rec_we |-> bld_rec[NS_BIT] == near_singular);

  // A Jacobi group claims before its pivots and raises the flag later
  a_flag_before_claim :
  assert property (@(posedge clk) disable iff (!rst_n || gh_take) claimed_q && !jacobi |-> $stable(near_singular));

  a_claim_after_pivots :
  assert property (@(posedge clk) disable iff (!rst_n) bld_claim && !jacobi |-> ms_valid[last_index]);

  // A Jacobi group runs the substitutions only after a clamped pivot, and
  // then only after its own reads and writes
  a_jacobi_subst :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && jacobi && op_read && op_type != OP_FACT |-> fallback && near_singular);

  a_jacobi_uplink :
  assert property (@(posedge clk) disable iff (!rst_n) busy && jacobi |-> !dl && !pc_req_valid);

  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(ul_rd_en && jac_rd_en));

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(ul_we && jac_we) && !(ul_shift_we && jac_shift_we));

  a_jacobi_writes :
  assert property (@(posedge clk) disable iff (!rst_n) jac_we || jac_shift_we || jac_rd_en |-> busy && jacobi);

  // W slot ownership
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) bld_claim |-> bld_slot_free && busy && !claimed_q);

  a_write_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      bld_we || bld_shift_we || bld_ns_set || bld_done |-> claimed_q && !ended_q && bld_slot == slot_q);

  a_jr_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      jr_we |-> busy && jacobi && claimed_q && !ended_q && jr_slot == slot_q);

  a_record_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) bld_rec_we |-> claimed_q && bld_rec_slot == slot_q);

  a_abandon_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) bld_abandon |-> claimed_q && bld_slot == slot_q);

  a_slot_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      bld_group_done && claimed_q |-> ended_q || bld_done || bld_abandon);

  // Channel-estimate slot
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ceb_rd_en |-> busy && !released_q && ceb_rd_slot == ce_slot_q);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ceb_release |-> !released_q && ceb_rd_slot == ce_slot_q);

  a_release_before_leave :
  assert property (@(posedge clk) disable iff (!rst_n) bld_group_done |-> released_q || ceb_release);

  // Parameter step handshake
  a_prm_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) prm_req_valid |-> claimed_q && prm_req_slot == slot_q);

  a_prm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      prm_req_valid && !prm_req_ready && !flush |=>
          prm_req_valid && $stable(prm_req_layer) && $stable(prm_req_dd) && $stable(prm_req_last));

  a_prm_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      prm_req_valid |-> prm_req_last == ({1'b0, prm_req_layer} == layers - 5'd1));

  // Index bits above the build size
  logic unused_rows;

  assign unused_rows = &{1'b0, lcol_col, work_row, fact_source, bwd_source, last_layer};

endmodule

bind hmd_chol hmd_chol_chk #(
    .NUM_ANT   (NUM_ANT),
    .NUM_LAYERS(NUM_LAYERS)
) u_chol_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .busy          (u_ctrl.busy_reg),
    .ctx           (u_ctrl.ctx),
    .layers        (u_ctrl.layers_reg),
    .flush         (flush),
    .gh_valid      (gh_valid),
    .gh_take       (gh_take),
    .gh_ce_slot    (gh_ce_slot),
    .chol_busy_ctx (chol_busy_ctx),
    .bld_group_done(bld_group_done),
    .bld_group_ctx (bld_group_ctx),
    .op_read       (op_read),
    .op_type       (op_type),
    .op_row        (op_row),
    .op_pass       (op_pass),
    .op_chunk      (op_chunk),
    .fact_read     (fact_read),
    .bwd_issue     (u_ctrl.u_sched.bwd_issue),
    .ms_valid      (ms_valid),
    .arr_op_valid  (arr_op_valid),
    .arr_op_a      (arr_op_a),
    .arr_op_b      (arr_op_b),
    .arr_op_tag    (arr_op_tag),
    .arr_res_valid (arr_res_valid),
    .arr_res_tag   (arr_res_tag),
    .lcol_we       (lcol_we),
    .lcol_col      (lcol_col),
    .lcol_pass     (lcol_pass),
    .work_we       (work_we),
    .work_bwd      (work_we && !z_we),
    .work_row      (work_row),
    .work_chunk    (work_chunk),
    .chol_req_valid(chol_req_valid),
    .chol_req_value(chol_req_value),
    .fact_req_valid(fact_req_valid),
    .pc_req_valid  (pc_req_valid),
    .jac_req_valid (jac_req_valid),
    .jac_req_ready (jac_req_ready),
    .dl            (dl),
    .jacobi        (u_ctrl.jacobi_reg),
    .fallback      (u_ctrl.fallback_reg),
    .ul_rd_en      (ul_rd_en),
    .jac_rd_en     (jac_rd_en),
    .ul_we         (ul_we),
    .jac_we        (jac_we),
    .ul_shift_we   (ul_shift_we),
    .jac_shift_we  (jac_shift_we),
    .pivot_low     (u_fact.pivot_low),
    .pivot_wait    (u_fact.wait_reg),
    .pivot_accept  (u_fact.accept),
    .near_singular (near_singular),
    .ceb_rd_en     (ceb_rd_en),
    .ceb_rd_slot   (ceb_rd_slot),
    .ceb_release   (ceb_release),
    .bld_claim     (bld_claim),
    .bld_slot_free (bld_slot_free),
    .bld_claim_slot(bld_claim_slot),
    .bld_rec_we    (bld_rec_we),
    .bld_rec_slot  (bld_rec_slot),
    .bld_rec       (bld_rec),
    .bld_we        (bld_we),
    .bld_slot      (bld_slot),
    .bld_shift_we  (bld_shift_we),
    .bld_ns_set    (bld_ns_set),
    .bld_done      (bld_done),
    .bld_abandon   (bld_abandon),
    .jr_we         (jr_we),
    .jr_slot       (jr_slot),
    .prm_req_valid (prm_req_valid),
    .prm_req_ready (prm_req_ready),
    .prm_req_slot  (prm_req_slot),
    .prm_req_layer (prm_req_layer),
    .prm_req_dd    (prm_req_dd),
    .prm_req_last  (prm_req_last)
);
