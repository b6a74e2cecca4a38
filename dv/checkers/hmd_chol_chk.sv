// Cholesky checker

`include "hmd_defs.vh"

module hmd_chol_chk #(
    parameter int NUM_ANT = 64,
    parameter int NUM_LAYERS = 16,
    parameter int SLOTS = NUM_LAYERS / 2,
    parameter int CHUNKS = (NUM_ANT + NUM_LAYERS) / SLOTS,
    parameter int CHUNK_W = $clog2(CHUNKS),
    parameter int REC_W = 165,
    parameter int NS_BIT = 66,
    parameter int KBEST_BIT = 87,
    parameter int KB_ROWS = (NUM_LAYERS < 8) ? NUM_LAYERS : 8,
    parameter logic [2:0] BLOCK_R = 3'd4,
    parameter longint PIVOT_FLOOR = 2097152
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           3:0] kill,
    // Groups, one per store
    input logic [           1:0] busy,
    input logic [           1:0] leave,
    input logic [           1:0] front,
    input logic [           3:0] ctx,
    input logic [           9:0] layers,
    input logic [           1:0] jacobi,
    input logic [           1:0] kbest,
    input logic [           1:0] ns,
    input logic                  head,
    input logic                  newest,
    input logic [           1:0] store_flush,
    input logic                  front_flush,
    input logic                  back_flush,
    input logic                  gh_valid,
    input logic                  gh_take,
    input logic                  take_store,
    input logic                  gh_ce_slot,
    input logic [           3:0] chol_busy_ctx,
    input logic                  bld_group_done,
    // Ops
    input logic                  op_read,
    input logic [           1:0] op_type,
    input logic [           3:0] op_row,
    input logic                  op_pass,
    input logic [   CHUNK_W-1:0] op_chunk,
    input logic                  op_store,
    input logic                  op_kbest,
    input logic                  op_split,
    input logic                  fact_read,
    input logic                  bwd_issue,
    input logic                  bwd_start,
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
    input logic                  work_store,
    input logic [           3:0] work_row,
    input logic [   CHUNK_W-1:0] work_chunk,
    // Pivots
    input logic                  chol_req_valid,
    input logic [          31:0] chol_req_value,
    input logic                  fact_req_valid,
    input logic                  fact_req_ready,
    input logic [          31:0] fact_req_value,
    input logic                  pc_req_valid,
    input logic                  jac_req_valid,
    input logic                  jac_req_ready,
    input logic                  dl,
    input logic                  fwd_dl,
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
    // K-best order
    input logic                  kb_pick,
    input logic [           3:0] kb_pick_layer,
    input logic [ KB_ROWS*4-1:0] kb_perm,
    input logic                  front_leave,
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
    input logic [           2:0] bld_block,
    input logic [           3:0] bld_row,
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
    input logic                  prm_req_last,
    // Estimate gate
    input logic [          15:0] build_pending_cycles,
    input logic [          15:0] build_short_cycles,
    input logic [          31:0] finish,
    input logic [          31:0] apply_estimate,
    input logic [          31:0] build_estimate,
    input logic [           1:0] estimate_loaded
);

  localparam logic [1:0] OP_FACT = 2'd0;
  localparam logic [1:0] OP_FWD = 2'd1;
  localparam logic [1:0] OP_BWD = 2'd2;
  localparam int ID_CHUNKS = 2;
  localparam int ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;

  // The schedule takes a pivot result no sooner than this after its request
  localparam int PIVOT_LAT_MIN = 8;

  // Bookkeeping per store, independent of the design's own scoreboard
  logic [NUM_LAYERS-1:0] column_pass0_q[2];
  logic [NUM_LAYERS-1:0] column_pass1_q[2];
  logic [4:0] zrows_q[2][CHUNKS];
  logic [NUM_LAYERS-1:0] wrows_q[2][CHUNKS];
  logic [1:0] owes_release_q;
  logic [1:0] ce_slot_q;
  logic [1:0] in_bwd_q;
  logic [1:0] flushed_q;
  logic older_q;
  logic newest_q;
  logic [1:0] owed_q;
  logic [5:0] since_request_q;

  // Bookkeeping per W slot
  logic [1:0] slot_held_q;
  logic [1:0] slot_owner_q;
  logic [1:0] slot_ended_q;

  // Fields of each store and of the op's store
  logic [1:0] ctx_of[2];
  logic [4:0] layers_of[2];
  logic [1:0] killed;
  logic [1:0] leaving;

  always_comb begin
    for (int store = 0; store < 2; store++) begin
      ctx_of[store]    = ctx[store*2+:2];
      layers_of[store] = layers[store*5+:5];
      killed[store]    = busy[store] && kill[ctx_of[store]];
    end
  end

  // Row indices at the build size
  logic [3:0] fact_source;
  logic [3:0] bwd_source;
  logic [3:0] last_layer;
  logic [3:0] head_last;
  logic [ROW_W-1:0] lcol_index;
  logic [ROW_W-1:0] work_index;
  logic [ROW_W-1:0] op_index;
  logic [ROW_W-1:0] fact_index;
  logic [ROW_W-1:0] bwd_index;
  logic [ROW_W-1:0] last_index;

  assign fact_source = op_row - 4'd2;
  assign bwd_source  = op_row + 4'd2;
  assign last_layer  = layers_of[newest][3:0] - 4'd1;
  assign head_last   = layers_of[head][3:0] - 4'd1;
  assign lcol_index  = lcol_col[ROW_W-1:0];
  assign work_index  = work_row[ROW_W-1:0];
  assign op_index    = op_row[ROW_W-1:0];
  assign fact_index  = fact_source[ROW_W-1:0];
  assign bwd_index   = bwd_source[ROW_W-1:0];
  assign last_index  = last_layer[ROW_W-1:0];

  always_ff @(posedge clk) begin
    for (int store = 0; store < 2; store++) begin
      if (!rst_n || (gh_take && take_store == 1'(store))) begin
        column_pass0_q[store] <= '0;
        column_pass1_q[store] <= '0;
        for (int chunk = 0; chunk < CHUNKS; chunk++) begin
          zrows_q[store][chunk] <= '0;
          wrows_q[store][chunk] <= '0;
        end
      end else begin
        if (lcol_we && !lcol_pass && newest == 1'(store)) begin
          column_pass0_q[store][lcol_index] <= 1'b1;
        end
        if (lcol_we && lcol_pass && newest == 1'(store)) begin
          column_pass1_q[store][lcol_index] <= 1'b1;
        end
        if (work_we && !work_bwd && work_store == 1'(store)) begin
          zrows_q[store][work_chunk] <= zrows_q[store][work_chunk] + 5'd1;
        end
        if (work_we && work_bwd && work_store == 1'(store)) begin
          wrows_q[store][work_chunk][work_index] <= 1'b1;
        end
      end

      if (!rst_n) begin
        owes_release_q[store] <= 1'b0;
        in_bwd_q[store]       <= 1'b0;
        flushed_q[store]      <= 1'b0;
      end else begin
        if (gh_take && take_store == 1'(store)) begin
          owes_release_q[store] <= 1'b1;
          ce_slot_q[store]      <= gh_ce_slot;
          flushed_q[store]      <= 1'b0;
        end else if (ceb_release && owes_release_q[store] && ce_slot_q[store] == ceb_rd_slot) begin
          owes_release_q[store] <= 1'b0;
        end
        if (bwd_start && head == 1'(store)) begin
          in_bwd_q[store] <= 1'b1;
        end else if (leaving[store]) begin
          in_bwd_q[store] <= 1'b0;
        end
        if (store_flush[store]) begin
          flushed_q[store] <= 1'b1;
        end
      end
    end

    // Admission order of the two stores
    if (!rst_n) begin
      newest_q <= 1'b0;
      older_q  <= 1'b0;
    end else if (gh_take) begin
      newest_q <= take_store;
      if (!busy[!take_store] || leaving[!take_store]) begin
        older_q <= take_store;
      end
    end else if (busy[older_q] && leaving[older_q]) begin
      older_q <= !older_q;
    end

    // Group-done events owed, one per group that leaves
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + 2'(leaving[0]) + 2'(leaving[1]) - 2'(bld_group_done);
    end

    // W slot ownership, from the claim until the owner leaves
    for (int slot = 0; slot < 2; slot++) begin
      if (!rst_n) begin
        slot_held_q[slot]  <= 1'b0;
        slot_ended_q[slot] <= 1'b0;
      end else if (bld_claim && bld_claim_slot == 1'(slot)) begin
        slot_held_q[slot]  <= 1'b1;
        slot_owner_q[slot] <= head;
        slot_ended_q[slot] <= 1'b0;
      end else begin
        if ((bld_done || bld_abandon) && bld_slot == 1'(slot)) begin
          slot_ended_q[slot] <= 1'b1;
        end
        if (slot_held_q[slot] && !busy[slot_owner_q[slot]] && (slot_ended_q[slot] || bld_abandon)) begin
          slot_held_q[slot] <= 1'b0;
        end
      end
    end

    if (!rst_n || (fact_req_valid && fact_req_ready)) begin
      since_request_q <= '0;
    end else if (since_request_q != '1) begin
      since_request_q <= since_request_q + 6'd1;
    end
  end

  // A group leaves in the cycle before its busy flag falls
  assign leaving = leave & busy;

  // Stores holding a W slot
  logic [1:0] owns;

  always_comb begin
    for (int store = 0; store < 2; store++) begin
      owns[store] = (slot_held_q[0] && slot_owner_q[0] == 1'(store)) || (slot_held_q[1] && slot_owner_q[1] == 1'(store));
    end
  end

  // Group ownership
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      gh_take |-> gh_valid && !busy[take_store] && !in_bwd_q[take_store] && !(&busy));
  a_newest :
  assert property (@(posedge clk) disable iff (!rst_n) |busy |-> newest == newest_q);
  a_head_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) (&busy) |-> head == older_q);
  a_one_front :
  assert property (@(posedge clk) disable iff (!rst_n) !(&front) && (front & ~busy) == 2'b00);
  a_front_newest :
  assert property (@(posedge clk) disable iff (!rst_n) |front |-> front[newest]);
  a_busy_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      chol_busy_ctx == ((busy[0] ? (4'd1 << ctx_of[0]) : 4'd0) | (busy[1] ? (4'd1 << ctx_of[1]) : 4'd0)));
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|busy) |-> !chol_req_valid && !prm_req_valid && !bld_claim && !bld_we && !bld_shift_we && !ceb_rd_en && !jr_we);
  a_flush_busy :
  assert property (@(posedge clk) disable iff (!rst_n) store_flush == killed);
  a_front_flush :
  assert property (@(posedge clk) disable iff (!rst_n) front_flush |-> store_flush[newest]);
  a_back_flush :
  assert property (@(posedge clk) disable iff (!rst_n) back_flush == store_flush[head]);

  // Groups leave in admission order, a killed group at once, and each
  // leaves with one group-done event
  a_leave_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaving[!older_q] |-> killed[!older_q]);
  a_group_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) bld_group_done |-> owed_q != 2'd0);
  a_group_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owed_q <= 2'd2);

  // Array ops carry only operands that exist
  a_op_busy :
  assert property (@(posedge clk) disable iff (!rst_n) arr_op_valid |-> |busy);
  a_op_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !arr_op_valid |-> arr_op_a == '0 && arr_op_b == '0);

  if (SLOTS < 8) begin : g_narrow
    a_op_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
        arr_op_a[8*16*36-1:SLOTS*16*36] == '0 && arr_op_b[8*16*48-1:SLOTS*16*48] == '0);
  end

  // Reset clears the array pipeline, so an op from before it never returns
  logic [7:0] op_pipe_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_pipe_q <= '0;
    end else begin
      op_pipe_q <= {op_pipe_q[6:0], arr_op_valid};
    end
  end

  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_res_valid |-> op_pipe_q[7] && arr_res_tag == $past(arr_op_tag, 8));

  // Ops of each group on its own store
  a_op_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read |-> (op_type == OP_BWD) ? (op_store == head && in_bwd_q[op_store]) : (op_store == newest));
  a_fact_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read && op_type == OP_FACT && !op_kbest && op_row >= 4'd2 |->
          (op_pass ? column_pass1_q[op_store][fact_index] : column_pass0_q[op_store][fact_index]));
  // A forward op reads every row above it in its chunk from the working
  // store, except that a split op, every exact or downlink op below row 0,
  // takes the row just above in the forward lane, six stages after its read.
  // A split backward op of the bottom row takes that row's Z there as well.
  a_fwd_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read && op_type == OP_FWD |-> ms_valid[op_index] && op_split == (!op_kbest && op_row != 4'd0)
          && zrows_q[op_store][op_chunk] <= {1'b0, op_row}
          && zrows_q[op_store][op_chunk] + (op_split ? 5'd1 : 5'd0) >= {1'b0, op_row});

  // Split ops six cycles after their read, dropped with their group
  localparam int LANE_READ = 6;

  logic [LANE_READ:1] lane_valid_q;
  logic               lane_store_q[LANE_READ:1];
  logic [CHUNK_W-1:0] lane_chunk_q[LANE_READ:1];
  logic [        4:0] lane_need_q [LANE_READ:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q[1] <= op_read && op_split && !store_flush[op_store];
      for (int stage = 2; stage <= LANE_READ; stage++) begin
        lane_valid_q[stage] <= lane_valid_q[stage-1] && !store_flush[lane_store_q[stage-1]]
            && !(gh_take && take_store == lane_store_q[stage-1]);
      end
    end
    lane_store_q[1] <= op_store;
    lane_chunk_q[1] <= op_chunk;
    lane_need_q[1]  <= {1'b0, op_row} + ((op_type == OP_BWD) ? 5'd1 : 5'd0);
    for (int stage = 2; stage <= LANE_READ; stage++) begin
      lane_store_q[stage] <= lane_store_q[stage-1];
      lane_chunk_q[stage] <= lane_chunk_q[stage-1];
      lane_need_q[stage]  <= lane_need_q[stage-1];
    end
  end

  // Last forward row written into each chunk's last-row register
  logic               held_store_q[CHUNKS];
  logic [        4:0] held_rows_q [CHUNKS];

  always_ff @(posedge clk) begin
    if (work_we && !work_bwd) begin
      held_store_q[work_chunk] <= work_store;
      held_rows_q[work_chunk]  <= {1'b0, work_row} + 5'd1;
    end
  end

  // The lane finds the row it needs in the register of its chunk
  a_lane_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_q[LANE_READ] |-> zrows_q[lane_store_q[LANE_READ]][lane_chunk_q[LANE_READ]]
          >= lane_need_q[LANE_READ] && held_store_q[lane_chunk_q[LANE_READ]] == lane_store_q[LANE_READ]
          && held_rows_q[lane_chunk_q[LANE_READ]] == lane_need_q[LANE_READ]);
  a_bwd_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read && op_type == OP_BWD |-> op_chunk >= CHUNK_W'(ID_CHUNKS)
          && (op_split ? zrows_q[op_store][op_chunk] + 5'd1 >= layers_of[op_store]
                       : zrows_q[op_store][op_chunk] == layers_of[op_store])
          && ({1'b0, op_row} + 5'd2 >= layers_of[op_store] || wrows_q[op_store][op_chunk][bwd_index]));
  a_bwd_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read && op_type == OP_BWD && op_split |-> {1'b0, op_row} + 5'd1 == layers_of[op_store]);
  a_bwd_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read && op_type == OP_BWD |-> slot_held_q[bld_slot] && slot_owner_q[bld_slot] == op_store);
  a_bwd_first :
  assert property (@(posedge clk) disable iff (!rst_n) !(fact_read && bwd_issue));

  // A store is written only by its own group, never after a kill, and its
  // working store only by backward ops while the group is in backward
  // substitution
  a_lcol_store :
  assert property (@(posedge clk) disable iff (!rst_n) lcol_we |-> front[newest] && !flushed_q[newest]);
  a_work_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      work_we |-> !flushed_q[work_store] && busy[work_store]
          && (work_bwd ? (work_store == head && in_bwd_q[work_store]) : (work_store == newest)));
  a_flushed_ops :
  assert property (@(posedge clk) disable iff (!rst_n) op_read |-> !flushed_q[op_store]);

  // Pivots and the near-singular flag
  a_one_pivot :
  assert property (@(posedge clk) disable iff (!rst_n) fact_req_valid |-> !pivot_wait);
  a_pivot_latency :
  assert property (@(posedge clk) disable iff (!rst_n) pivot_accept |-> since_request_q >= 6'(PIVOT_LAT_MIN - 1));

  // A pivot request is never below the floor of the threshold
  a_pivot_floor :
  assert property (@(posedge clk) disable iff (!rst_n) fact_req_valid |-> fact_req_value >= 32'(PIVOT_FLOOR));

  // The precoder goes first, then the factorization, then the Jacobi build
  a_fact_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      fact_req_valid && fact_req_ready |-> chol_req_valid && chol_req_value == fact_req_value);
  a_precode_first :
  assert property (@(posedge clk) disable iff (!rst_n) pc_req_valid |-> !fact_req_ready);
  a_fact_held :
  assert property (@(posedge clk) disable iff (!rst_n || front_flush)
      fact_req_valid && !fact_req_ready |=> fact_req_valid && $stable(fact_req_value));
  a_jacobi_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      jac_req_valid && (fact_req_valid || pc_req_valid) |-> chol_req_valid && !jac_req_ready);
  a_precode_in_bwd :
  assert property (@(posedge clk) disable iff (!rst_n) pc_req_valid |-> dl && in_bwd_q[head]);

  // A downlink group has no parameter step and no identity columns
  a_dl_no_prm :
  assert property (@(posedge clk) disable iff (!rst_n) busy[head] && dl |-> !prm_req_valid);
  a_dl_no_identity :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read && op_type == OP_FWD && fwd_dl |-> op_chunk >= CHUNK_W'(ID_CHUNKS));
  a_clamp_flag :
  assert property (@(posedge clk) disable iff (!rst_n || front_flush)
      fact_req_valid && fact_req_ready && pivot_low |=> near_singular);
  a_record_flag :
  assert property (@(posedge clk) disable iff (!rst_n) bld_rec_we |-> bld_rec[NS_BIT] == ns[head]);

  // A clamp stays with its group: the flag of a group outside the front
  // stage never changes, and an exact group's flag is final at its claim
  for (genvar store = 0; store < 2; store++) begin : g_flag
    a_flag_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy[store] && !front[store] && $past(rst_n && busy[store] && !front[store]) |-> $stable(ns[store]));
    a_flag_before_claim :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy[store] && !jacobi[store] && owns[store] && $past(rst_n && busy[store] && owns[store])
        |-> $stable(ns[store]));
  end

  a_claim_after_pivots :
  assert property (@(posedge clk) disable iff (!rst_n)
      bld_claim && !jacobi[head] |-> !front[head] || ms_valid[last_index]);

  // A Jacobi group is alone in the build, runs the substitutions only after
  // a clamped pivot, and then only after its own reads and writes
  a_jacobi_alone :
  assert property (@(posedge clk) disable iff (!rst_n) |(busy & jacobi) |-> !(&busy));
  a_jacobi_subst :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy[newest] && jacobi[newest] && op_read && op_type != OP_FACT |-> fallback && near_singular);
  a_jacobi_uplink :
  assert property (@(posedge clk) disable iff (!rst_n) busy[head] && jacobi[head] |-> !dl && !pc_req_valid);
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(ul_rd_en && jac_rd_en));
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(ul_we && jac_we) && !(ul_shift_we && jac_shift_we));
  a_jacobi_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      jac_we || jac_shift_we || jac_rd_en |-> busy[newest] && jacobi[newest]);

  // One writer per W slot: the head that claimed it, until its done. A slot
  // whose owner has left is free in the cycle its record clears, because a
  // kill lets the next head claim it at once.
  logic [1:0] slot_live;
  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      slot_live[slot] = slot_held_q[slot] && (busy[slot_owner_q[slot]] || !(slot_ended_q[slot] || bld_abandon));
    end
  end
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      bld_claim |-> bld_slot_free && busy[head] && !slot_live[bld_claim_slot]
          && !(slot_held_q[!bld_claim_slot] && slot_owner_q[!bld_claim_slot] == head));
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(&slot_held_q && slot_owner_q[0] == slot_owner_q[1]) || !busy[slot_owner_q[0]]);
  a_write_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      bld_we || bld_shift_we || bld_ns_set || bld_done |->
          slot_held_q[bld_slot] && !slot_ended_q[bld_slot] && slot_owner_q[bld_slot] == head && busy[head]);
  a_jr_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      jr_we |-> busy[head] && jacobi[head] && slot_held_q[jr_slot] && !slot_ended_q[jr_slot]
          && slot_owner_q[jr_slot] == head);
  a_record_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      bld_rec_we |-> slot_held_q[bld_rec_slot] && slot_owner_q[bld_rec_slot] == head);
  // A kill in the cycle of bld_done abandons a slot whose W is complete
  a_abandon_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) bld_abandon |-> slot_held_q[bld_slot]);

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_end
    a_slot_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_held_q[slot] && !busy[slot_owner_q[slot]] |-> slot_ended_q[slot] || (bld_abandon && bld_slot == 1'(slot)));
  end

  // Channel-estimate slot
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ceb_rd_en |-> busy[newest] && owes_release_q[newest] && ceb_rd_slot == ce_slot_q[newest]);
  a_release_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ceb_release |-> (owes_release_q[0] && ce_slot_q[0] == ceb_rd_slot)
          || (owes_release_q[1] && ce_slot_q[1] == ceb_rd_slot));
  a_one_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(&owes_release_q) || !(&busy) || gh_take);
  for (genvar store = 0; store < 2; store++) begin : g_release
    a_release_before_leave :
    assert property (@(posedge clk) disable iff (!rst_n)
        leaving[store] && !killed[store] |-> !owes_release_q[store]);
  end

  // Parameter step handshake
  a_prm_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      prm_req_valid |-> slot_held_q[prm_req_slot] && slot_owner_q[prm_req_slot] == head);
  a_prm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      prm_req_valid && !prm_req_ready && !back_flush |=>
          prm_req_valid && $stable(prm_req_layer) && $stable(prm_req_dd) && $stable(prm_req_last));
  a_prm_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      prm_req_valid |-> prm_req_last == (prm_req_layer == head_last));

  // K-best groups
  // The picks of a group form a permutation of its layers, each record row
  // is written once before bld_done, and no parameter step is asked for.
  localparam int PICK_W = (KB_ROWS > 1) ? $clog2(KB_ROWS) : 1;

  logic [KB_ROWS-1:0] picked_q;
  logic [15:0] kb_rows_q[2];
  logic [15:0] perm_seen;
  logic perm_in_range;

  always_comb begin
    perm_seen = '0;
    perm_in_range = 1'b1;
    for (int position = 0; position < KB_ROWS; position++) begin
      if (position < int'(layers_of[newest])) begin
        perm_seen = perm_seen | (16'd1 << kb_perm[position*4+:4]);
        perm_in_range = perm_in_range && (int'(kb_perm[position*4+:4]) < int'(layers_of[newest]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || gh_take || front_flush) begin
      picked_q <= '0;
    end else if (kb_pick) begin
      picked_q[kb_pick_layer[PICK_W-1:0]] <= 1'b1;
    end

    for (int slot = 0; slot < 2; slot++) begin
      if (!rst_n || (bld_rec_we && bld_rec_slot == 1'(slot))) begin
        kb_rows_q[slot] <= '0;
      end else if (bld_we && bld_block == BLOCK_R && bld_slot == 1'(slot) && kbest[head]) begin
        kb_rows_q[slot][bld_row] <= 1'b1;
      end
    end
  end

  a_kb_pick_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      kb_pick |-> kbest[newest] && int'(kb_pick_layer) < int'(layers_of[newest]) && int'(kb_pick_layer) < KB_ROWS
          && !picked_q[kb_pick_layer[PICK_W-1:0]]);
  a_kb_permutation :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_leave && kbest[newest] |-> perm_in_range && perm_seen == ((16'd1 << layers_of[newest]) - 16'd1));
  a_kb_no_prm :
  assert property (@(posedge clk) disable iff (!rst_n) busy[head] && kbest[head] |-> !prm_req_valid);
  a_kb_no_identity :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read && op_type == OP_FWD && op_kbest |-> op_chunk >= CHUNK_W'(ID_CHUNKS));
  a_kb_op_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read |-> op_kbest == ((op_type == OP_BWD) ? kbest[head] : kbest[newest]));
  a_kb_fact_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_read && op_type == OP_FACT && op_kbest && op_row != 4'd0 |->
          (op_pass ? column_pass1_q[op_store][op_index-1'b1] : column_pass0_q[op_store][op_index-1'b1]));
  a_kb_row_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      bld_we && bld_block == BLOCK_R && kbest[head] |->
          {1'b0, bld_row} < layers_of[head] && !kb_rows_q[bld_slot][bld_row]);
  a_kb_rows_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      bld_done && kbest[head] |-> kb_rows_q[bld_slot] == ((16'd1 << layers_of[head]) - 16'd1));
  a_kb_record :
  assert property (@(posedge clk) disable iff (!rst_n) bld_rec_we |-> bld_rec[KBEST_BIT] == kbest[head]);
  a_kb_not_jacobi :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(kbest & jacobi & busy)));

  // K-best charge in the build
  // A K-best group that is alone or the newest in the build is charged at
  // least 14 x 12 elements at the search interval and the search drain, so
  // the estimate gate stays closed behind it. The report follows a change
  // of the newest group a cycle later.
  localparam int KB_PENDING_MIN = `HMD_SYMBOLS * 12 * `HMD_KB_INTERVAL + `HMD_KB_TAIL_CYCLES;

  logic youngest;
  logic youngest_q;
  logic any_busy_q;

  assign youngest = (&busy) ? newest : busy[1];

  always_ff @(posedge clk) begin
    youngest_q <= youngest;
    any_busy_q <= rst_n && (|busy);
  end

  a_kb_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|busy) && kbest[youngest] && any_busy_q && youngest_q == youngest
          |-> int'(build_pending_cycles) >= KB_PENDING_MIN);

  // Short report
  // Both reports share the base and differ only in the youngest group's
  // charge, max(P, B) against max(P, SHORT_BUILD), taken a cycle before the
  // report. They are therefore apart by at most the distance between that
  // group's build estimate and the short build, on the side of the larger.
  localparam int SHORT_ROW = (2 * 16 / (NUM_LAYERS / 2) > 8) ? 2 * 16 / (NUM_LAYERS / 2) : 8;
  localparam int SHORT_EXACT = 17 * 2 + SHORT_ROW * 2 + 50 + 46;
  localparam int SHORT_KBEST = 27 * 2 + SHORT_ROW * 3 + 30;
  localparam int SHORT_JACOBI = ((3 * NUM_LAYERS > 34) ? 3 * NUM_LAYERS : 34) + 30;
  localparam int SHORT_BUILD = (SHORT_EXACT > SHORT_KBEST)
      ? ((SHORT_EXACT > SHORT_JACOBI) ? SHORT_EXACT : SHORT_JACOBI)
      : ((SHORT_KBEST > SHORT_JACOBI) ? SHORT_KBEST : SHORT_JACOBI);

  logic [15:0] youngest_build_q;
  logic [15:0] youngest_apply_q;
  logic reporting;
  int full_charge;
  int short_charge;

  always_ff @(posedge clk) begin
    youngest_build_q <= build_estimate[16*youngest+:16];
    youngest_apply_q <= apply_estimate[16*youngest+:16];
  end

  assign full_charge  = (youngest_apply_q > youngest_build_q) ? int'(youngest_apply_q) : int'(youngest_build_q);
  assign short_charge = (int'(youngest_apply_q) > SHORT_BUILD) ? int'(youngest_apply_q) : SHORT_BUILD;

  assign reporting = build_pending_cycles != '0 && build_pending_cycles != '1;

  a_short_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (build_short_cycles == '0) == (build_pending_cycles == '0));
  a_short_idle_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (build_short_cycles == '0) == !(|busy));
  a_short_forming :
  assert property (@(posedge clk) disable iff (!rst_n) (build_short_cycles == '1) == (build_pending_cycles == '1));
  a_short_floor :
  assert property (@(posedge clk) disable iff (!rst_n) (|busy) |-> int'(build_short_cycles) >= SHORT_BUILD);
  a_short_above :
  assert property (@(posedge clk) disable iff (!rst_n)
      reporting && any_busy_q |-> int'(build_short_cycles) - int'(build_pending_cycles)
          <= ((int'(youngest_build_q) < SHORT_BUILD) ? SHORT_BUILD - int'(youngest_build_q) : 0));
  a_short_below :
  assert property (@(posedge clk) disable iff (!rst_n)
      reporting && any_busy_q |-> int'(build_pending_cycles) - int'(build_short_cycles)
          <= ((int'(youngest_build_q) > SHORT_BUILD) ? int'(youngest_build_q) - SHORT_BUILD : 0));
  a_short_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
      reporting && any_busy_q |-> int'(build_pending_cycles) - int'(build_short_cycles) == full_charge - short_charge);

  // A group's predicted finish never counts down past its own apply
  for (genvar s = 0; s < 2; s++) begin : g_finish
    a_finish_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && !estimate_loaded[s] && (finish[16*s+:16] < $past(finish[16*s+:16]))
            |-> $past(finish[16*s+:16]) > $past(apply_estimate[16*s+:16]));
  end

  // Index bits above the build size
  logic unused_rows;

  assign unused_rows = &{1'b0, lcol_col, work_row, fact_source, bwd_source, last_layer, head_last};

endmodule

bind hmd_chol hmd_chol_chk #(
    .NUM_ANT   (NUM_ANT),
    .NUM_LAYERS(NUM_LAYERS)
) u_chol_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .kill          (kill),
    .busy          (u_ctrl.g_busy),
    .leave         (u_ctrl.leave),
    .front         (u_ctrl.g_front),
    .ctx           (u_ctrl.g_ctx),
    .layers        (u_ctrl.g_layers),
    .jacobi        (u_ctrl.g_jacobi),
    .kbest         (u_ctrl.g_kbest),
    .ns            (u_ctrl.g_ns),
    .head          (head_store),
    .newest        (fwd_store),
    .store_flush   (store_flush),
    .front_flush   (front_flush),
    .back_flush    (back_flush),
    .gh_valid      (gh_valid),
    .gh_take       (gh_take),
    .take_store    (take_store),
    .gh_ce_slot    (gh_ce_slot),
    .chol_busy_ctx (chol_busy_ctx),
    .bld_group_done(bld_group_done),
    .op_read       (op_read),
    .op_type       (op_type),
    .op_row        (op_row),
    .op_pass       (op_pass),
    .op_chunk      (op_chunk),
    .op_store      (op_store),
    .op_kbest      (op_kbest),
    .op_split      (op_split),
    .fact_read     (fact_read),
    .bwd_issue     (u_ctrl.u_sched.bwd_issue),
    .bwd_start     (bwd_start),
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
    .work_store    (work_store),
    .work_row      (work_row),
    .work_chunk    (work_chunk),
    .chol_req_valid(chol_req_valid),
    .chol_req_value(chol_req_value),
    .fact_req_valid(fact_req_valid),
    .fact_req_ready(fact_req_ready),
    .fact_req_value(fact_req_value),
    .pc_req_valid  (pc_req_valid),
    .jac_req_valid (jac_req_valid),
    .jac_req_ready (jac_req_ready),
    .dl            (dl),
    .fwd_dl        (fwd_dl),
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
    .kb_pick       (u_fact.u_sort.pick),
    .kb_pick_layer (u_fact.u_sort.pick_layer),
    .kb_perm       (perm_vec),
    .front_leave   (u_ctrl.front_leave),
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
    .bld_block     (bld_block),
    .bld_row       (bld_row),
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
    .prm_req_last  (prm_req_last),
    .build_pending_cycles(build_pending_cycles),
    .build_short_cycles(build_short_cycles),
    .finish        (u_ctrl.g_finish),
    .apply_estimate({u_ctrl.g_store[1].u_group.apply_reg, u_ctrl.g_store[0].u_group.apply_reg}),
    .build_estimate({u_ctrl.g_store[1].u_group.build_reg, u_ctrl.g_store[0].u_group.build_reg}),
    .estimate_loaded({u_ctrl.g_store[1].u_group.load_reg, u_ctrl.g_store[0].u_group.load_reg})
);
