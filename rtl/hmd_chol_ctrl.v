// Cholesky group control and op schedule

`include "hmd_defs.vh"

module hmd_chol_ctrl #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter SLOTS = NUM_LAYERS / 2,
    parameter NUM_BLOCKS = NUM_ANT / `HMD_LANES,
    parameter CHUNKS = (NUM_ANT + NUM_LAYERS) / SLOTS,
    parameter CHUNK_W = $clog2(CHUNKS),
    parameter ROW_INDEX_W = 4,
    parameter GEN_W = 4,
    parameter OP_TYPE_W = 2,
    parameter OP_TAG_W = 8,
    parameter DD_W = 32,
    parameter CYCLES_W = 16,
    parameter KB_ROWS = (NUM_LAYERS < `HMD_KB_MAX_LAYERS) ? NUM_LAYERS : `HMD_KB_MAX_LAYERS
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire        [              `HMD_NUM_CTX-1:0] kill,
    input  wire        [               `HMD_DESC_W-1:0] bank0_desc,
    input  wire        [               `HMD_DESC_W-1:0] bank1_desc,
    // Gram hand-over
    input  wire                                         gh_valid,
    output wire                                         gh_take,
    input  wire signed [            `HMD_BFP_EXP_W-1:0] gh_f,
    input  wire        [                `HMD_TOK_W-1:0] gh_tok,
    input  wire                                         gh_ce_slot,
    // Take and flushes
    output wire                                         take,
    output wire                                         take_store,
    output wire                                         take_jacobi,
    output wire                                         take_kbest,
    output wire        [                   NUM_ANT-1:0] take_mask,
    output wire                                         front_flush,
    output wire                                         back_flush,
    output wire        [          `HMD_CHOL_STORES-1:0] store_flush,
    // Newest group, in the front stage
    output wire                                         fwd_store,
    output wire        [                     GEN_W-1:0] fwd_gen,
    output wire        [           `HMD_D_LAYERS_W-1:0] fwd_layers,
    output wire signed [            `HMD_BFP_EXP_W-1:0] fwd_f,
    output wire                                         fwd_dl,
    output wire                                         fwd_kbest,
    // Head group, in the back stage
    output wire                                         head_store,
    output wire                                         bwd_start,
    output wire        [                     GEN_W-1:0] bwd_gen,
    output wire        [           `HMD_D_LAYERS_W-1:0] bwd_layers,
    output wire signed [            `HMD_BFP_EXP_W-1:0] bwd_f,
    output wire                                         bwd_dl,
    output wire        [                NUM_BLOCKS-1:0] bwd_blocks,
    output wire        [   NUM_LAYERS*`HMD_POWER_W-1:0] bwd_power,
    output wire        [NUM_LAYERS*`HMD_RCP_MANT_W-1:0] bwd_ms_vec,
    output wire        [ NUM_LAYERS*`HMD_RCP_EXP_W-1:0] bwd_k_vec,
    output wire                                         bwd_kbest,
    // K-best record of the head
    output wire        [       KB_ROWS*ROW_INDEX_W-1:0] bwd_perm_vec,
    output wire        [     KB_ROWS*`HMD_RCP_IN_W-1:0] bwd_pivot_vec,
    output wire        [NUM_LAYERS*`HMD_RCP_MANT_W-1:0] bwd_kb_ms_vec,
    output wire        [ NUM_LAYERS*`HMD_RCP_EXP_W-1:0] bwd_kb_k_vec,
    output wire        [              `HMD_D_MOD_W-1:0] bwd_mod,
    // Factorization status
    input  wire                                         fact_read,
    input  wire        [               ROW_INDEX_W-1:0] fact_col,
    input  wire        [               ROW_INDEX_W-1:0] fact_layer,
    input  wire        [       KB_ROWS*ROW_INDEX_W-1:0] fact_perm_vec,
    input  wire        [     KB_ROWS*`HMD_RCP_IN_W-1:0] fact_pivot_vec,
    input  wire                                         fact_pass,
    input  wire        [                NUM_LAYERS-1:0] ms_valid,
    input  wire                                         near_singular,
    input  wire        [NUM_LAYERS*`HMD_RCP_MANT_W-1:0] fact_ms_vec,
    input  wire        [ NUM_LAYERS*`HMD_RCP_EXP_W-1:0] fact_k_vec,
    input  wire                                         reads_pending,
    output wire                                         read_clear,
    output wire                                         kb_read_clear,
    // Ops, registered
    output wire                                         op_read,
    output wire        [                 OP_TYPE_W-1:0] op_type,
    output wire        [               ROW_INDEX_W-1:0] op_row,
    output wire                                         op_pass,
    output wire        [                   CHUNK_W-1:0] op_chunk,
    output wire        [                  OP_TAG_W-1:0] op_tag,
    output wire                                         op_store,
    output wire                                         op_kbest,
    output wire        [               ROW_INDEX_W-1:0] op_layer,
    output wire                                         op_sub,
    output wire                                         op_bwd,
    output wire                                         op_split,
    output wire                                         op_row_last,
    output wire                                         op_dd_last,
    output wire                                         op_ceb_last,
    // Substitution progress
    input  wire                                         z_due,
    input  wire        [                   CHUNK_W-1:0] z_due_chunk,
    input  wire                                         ceb_done,
    input  wire                                         dd_done,
    input  wire        [           NUM_LAYERS*DD_W-1:0] dd_vec,
    input  wire                                         w_done,
    // Jacobi build progress
    input  wire                                         jacobi_read_done,
    input  wire                                         jacobi_dd_ready,
    input  wire        [           NUM_LAYERS*DD_W-1:0] jacobi_dd_vec,
    input  wire                                         jacobi_written,
    // Noise reciprocal of a K-best group
    output wire                                         noise_req_valid,
    input  wire                                         noise_req_ready,
    output wire        [             `HMD_RCP_IN_W-1:0] noise_req_value,
    output wire        [            `HMD_RCP_TAG_W-1:0] noise_req_tag,
    input  wire                                         chol_rsp_valid,
    input  wire        [            `HMD_RCP_TAG_W-1:0] rsp_tag,
    input  wire        [            `HMD_RCP_EXP_W-1:0] rsp_exp,
    input  wire        [           `HMD_RCP_MANT_W-1:0] rsp_recip,
    // Channel-estimate slot
    output wire                                         ceb_rd_slot,
    output wire                                         ceb_release,
    // W slot
    output wire                                         bld_claim,
    output wire                                         bld_claimed,
    input  wire                                         bld_slot_free,
    input  wire                                         bld_claim_slot,
    output wire                                         bld_rec_we,
    output wire                                         bld_rec_slot,
    output wire        [                `HMD_REC_W-1:0] bld_rec,
    output wire                                         bld_slot,
    output wire                                         bld_ns_set,
    output wire                                         bld_done,
    output wire                                         bld_abandon,
    // Parameter step
    output wire                                         prm_req_valid,
    input  wire                                         prm_req_ready,
    output wire                                         prm_req_slot,
    output wire        [               ROW_INDEX_W-1:0] prm_req_layer,
    output wire        [                      DD_W-1:0] prm_req_dd,
    output wire                                         prm_req_last,
    output wire signed [            `HMD_BFP_EXP_W-1:0] prm_req_f,
    output wire        [              `HMD_D_REG_W-1:0] prm_req_reg,
    output wire        [             `HMD_D_LLRS_W-1:0] prm_req_llrs,
    output wire        [                `HMD_CTX_W-1:0] prm_req_ctx,
    // Sequencer
    output wire                                         bld_group_done,
    output wire        [                `HMD_CTX_W-1:0] bld_group_ctx,
    output wire                                         bld_group_last,
    output wire        [              `HMD_NUM_CTX-1:0] chol_busy_ctx,
    output wire        [                  CYCLES_W-1:0] build_pending_cycles,
    output wire        [                  CYCLES_W-1:0] build_short_cycles
);

  localparam ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;
  localparam BLOCK_COUNT_W = 3;
  localparam POS_W = 7;
  localparam LAYERS_W = `HMD_D_LAYERS_W;
  localparam EXP_W = `HMD_BFP_EXP_W;
  localparam POWER_BITS = NUM_LAYERS * `HMD_POWER_W;
  localparam MS_BITS = NUM_LAYERS * `HMD_RCP_MANT_W;
  localparam MANT_BITS_W = `HMD_RCP_MANT_W;
  localparam K_BITS = NUM_LAYERS * `HMD_RCP_EXP_W;
  localparam DD_BITS = NUM_LAYERS * DD_W;
  localparam PERM_BITS = KB_ROWS * ROW_INDEX_W;
  localparam PIVOT_BITS = KB_ROWS * `HMD_RCP_IN_W;
  localparam [MANT_BITS_W-1:0] KB_COPY_MS = 64;
  localparam STORES = `HMD_CHOL_STORES;
  localparam [STORES-1:0] NO_STORE = 0;
  localparam [STORES-1:0] STORE0_HOT = 1;
  localparam [STORES-1:0] STORE1_HOT = 2;

  genvar store;

  // Group records, one per store
  wire [STORES-1:0] g_take;
  wire [STORES-1:0] g_complete;
  wire [STORES-1:0] g_busy;
  wire [STORES-1:0] g_abort;
  wire [STORES*`HMD_CTX_W-1:0] g_ctx;
  wire [STORES*`HMD_TOK_W-1:0] g_tok;
  wire [STORES*GEN_W-1:0] g_gen;
  wire [STORES*EXP_W-1:0] g_f;
  wire [STORES-1:0] g_ce_slot;
  wire [STORES*LAYERS_W-1:0] g_layers;
  wire [STORES*NUM_BLOCKS-1:0] g_blocks;
  wire [STORES-1:0] g_dir;
  wire [STORES-1:0] g_mode;
  wire [STORES-1:0] g_jacobi;
  wire [STORES*`HMD_D_ITER_W-1:0] g_iter;
  wire [STORES*`HMD_D_JW_W-1:0] g_weight;
  wire [STORES-1:0] g_outsel;
  wire [STORES*`HMD_D_GSIZE_W-1:0] g_gsize;
  wire [STORES*`HMD_D_REG_W-1:0] g_reg_value;
  wire [STORES*`HMD_D_LLRS_W-1:0] g_llr_scale;
  wire [STORES*`HMD_D_MOD_W-1:0] g_mod;
  wire [STORES*POWER_BITS-1:0] g_power;
  wire [STORES-1:0] g_leave;
  wire [STORES-1:0] g_front;
  wire [STORES-1:0] g_ns;
  wire [STORES*MS_BITS-1:0] g_ms;
  wire [STORES*K_BITS-1:0] g_k;
  wire [STORES-1:0] g_dd_done;
  wire [STORES-1:0] g_dd_ready;
  wire [STORES*DD_BITS-1:0] g_dd;
  wire [STORES-1:0] g_ce_done;
  wire [STORES-1:0] g_ce_released;
  wire [STORES-1:0] g_ce_release;
  wire [STORES-1:0] g_estimate;
  wire [STORES*CYCLES_W-1:0] g_remaining;
  wire [STORES*CYCLES_W-1:0] g_finish;
  wire [STORES*CYCLES_W-1:0] g_charge;
  wire [STORES*CYCLES_W-1:0] g_apply;
  wire [STORES-1:0] g_kbest;
  wire [STORES*KB_ROWS*ROW_INDEX_W-1:0] g_perm;
  wire [STORES*KB_ROWS*`HMD_RCP_IN_W-1:0] g_pivot;
  wire [STORES*`HMD_R_KB_S2_W-1:0] g_s2;
  wire [STORES-1:0] g_noise_req;
  wire [STORES-1:0] g_noise_grant;
  wire [STORES-1:0] g_noise_ready;
  wire [STORES*`HMD_RCP_EXP_W-1:0] g_noise_kr;
  wire [STORES*`HMD_RCP_MANT_W-1:0] g_noise_mr;

  wire [`HMD_DESC_W-1:0] desc;
  wire [GEN_W-1:0] next_gen;
  wire ce_done;
  wire [CYCLES_W-1:0] estimate_build;
  wire [CYCLES_W-1:0] estimate_apply;

  generate
    for (store = 0; store < STORES; store = store + 1) begin : g_store
      hmd_chol_group #(
          .NUM_ANT   (NUM_ANT),
          .NUM_LAYERS(NUM_LAYERS),
          .GEN_W     (GEN_W),
          .DD_W      (DD_W),
          .CYCLES_W  (CYCLES_W)
      ) u_group (
          .clk           (clk),
          .rst_n         (rst_n),
          .kill          (kill),
          .take          (g_take[store]),
          .take_desc     (desc),
          .take_tok      (gh_tok),
          .take_f        (gh_f),
          .take_ce_slot  (gh_ce_slot),
          .take_jacobi   (take_jacobi),
          .take_kbest    (take_kbest),
          .take_gen      (next_gen),
          .complete      (g_complete[store]),
          .busy          (g_busy[store]),
          .killed        (g_abort[store]),
          .ctx           (g_ctx[store*`HMD_CTX_W+:`HMD_CTX_W]),
          .tok           (g_tok[store*`HMD_TOK_W+:`HMD_TOK_W]),
          .gen           (g_gen[store*GEN_W+:GEN_W]),
          .f             (g_f[store*EXP_W+:EXP_W]),
          .ce_slot       (g_ce_slot[store]),
          .layers        (g_layers[store*LAYERS_W+:LAYERS_W]),
          .blocks        (g_blocks[store*NUM_BLOCKS+:NUM_BLOCKS]),
          .dir           (g_dir[store]),
          .mode          (g_mode[store]),
          .jacobi        (g_jacobi[store]),
          .kbest         (g_kbest[store]),
          .iter          (g_iter[store*`HMD_D_ITER_W+:`HMD_D_ITER_W]),
          .weight        (g_weight[store*`HMD_D_JW_W+:`HMD_D_JW_W]),
          .outsel        (g_outsel[store]),
          .gsize         (g_gsize[store*`HMD_D_GSIZE_W+:`HMD_D_GSIZE_W]),
          .reg_value     (g_reg_value[store*`HMD_D_REG_W+:`HMD_D_REG_W]),
          .llr_scale     (g_llr_scale[store*`HMD_D_LLRS_W+:`HMD_D_LLRS_W]),
          .mod           (g_mod[store*`HMD_D_MOD_W+:`HMD_D_MOD_W]),
          .power         (g_power[store*POWER_BITS+:POWER_BITS]),
          .leave_front   (g_leave[store]),
          .in_front      (g_front[store]),
          .fact_ns       (near_singular),
          .fact_ms_vec   (fact_ms_vec),
          .fact_k_vec    (fact_k_vec),
          .near_singular (g_ns[store]),
          .ms_vec        (g_ms[store*MS_BITS+:MS_BITS]),
          .k_vec         (g_k[store*K_BITS+:K_BITS]),
          .fact_perm_vec (fact_perm_vec),
          .fact_pivot_vec(fact_pivot_vec),
          .perm_vec      (g_perm[store*PERM_BITS+:PERM_BITS]),
          .pivot_vec     (g_pivot[store*PIVOT_BITS+:PIVOT_BITS]),
          .s2            (g_s2[store*`HMD_R_KB_S2_W+:`HMD_R_KB_S2_W]),
          .noise_req     (g_noise_req[store]),
          .noise_grant   (g_noise_grant[store]),
          .rsp_valid     (chol_rsp_valid),
          .rsp_tag       (rsp_tag),
          .rsp_exp       (rsp_exp),
          .rsp_recip     (rsp_recip),
          .noise_ready   (g_noise_ready[store]),
          .noise_kr      (g_noise_kr[store*`HMD_RCP_EXP_W+:`HMD_RCP_EXP_W]),
          .noise_mr      (g_noise_mr[store*`HMD_RCP_MANT_W+:`HMD_RCP_MANT_W]),
          .dd_done       (g_dd_done[store]),
          .dd_in         (dd_vec),
          .dd_ready      (g_dd_ready[store]),
          .dd_vec        (g_dd[store*DD_BITS+:DD_BITS]),
          .ce_done       (g_ce_done[store]),
          .ce_released   (g_ce_released[store]),
          .ce_release    (g_ce_release[store]),
          .estimate_load (g_estimate[store]),
          .estimate_build(estimate_build),
          .estimate_apply(estimate_apply),
          .remaining     (g_remaining[store*CYCLES_W+:CYCLES_W]),
          .finish        (g_finish[store*CYCLES_W+:CYCLES_W]),
          .charge        (g_charge[store*CYCLES_W+:CYCLES_W]),
          .apply         (g_apply[store*CYCLES_W+:CYCLES_W])
      );
    end
  endgenerate

  // Newest and head pointers
  // The newest group is the last one taken and the only one that can be in
  // the front stage. The head is the older group, or the only one.
  reg newest_reg;
  reg head_reg;
  reg [GEN_W-1:0] gen_reg;

  wire newest;
  wire head;
  wire other;
  wire [STORES-1:0] leave;
  wire [STORES-1:0] busy_next;

  assign newest      = newest_reg;
  assign head        = head_reg;
  assign other       = !head_reg;

  assign desc        = gh_tok[`HMD_T_BANK_BIT] ? bank1_desc : bank0_desc;
  assign take_jacobi = desc[`HMD_D_MODE_BIT] && !desc[`HMD_D_DIR_BIT];
  assign take_kbest  = desc[`HMD_D_KBEST_BIT] && !desc[`HMD_D_DIR_BIT];
  assign take_mask   = desc[`HMD_D_MASK_LSB+:NUM_ANT];
  assign next_gen    = gen_reg + 1'b1;

  assign leave       = g_abort | g_complete;
  assign busy_next   = (g_busy & ~leave) | g_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      newest_reg <= 1'b0;
      head_reg   <= 1'b0;
      gen_reg    <= {GEN_W{1'b0}};
    end else begin
      if (gh_take) begin
        newest_reg <= take_store;
        gen_reg    <= next_gen;
      end
      if (!busy_next[head_reg] && busy_next[!head_reg]) begin
        head_reg <= !head_reg;
      end
    end
  end

  // Settings of the newest group and of the head
  wire n_busy;
  wire n_front;
  wire n_jacobi;
  wire h_busy;
  wire h_abort;
  wire h_front;
  wire h_jacobi;
  wire h_ns;
  wire [LAYERS_W-1:0] n_layers;
  wire [LAYERS_W-1:0] h_layers;
  wire [`HMD_CTX_W-1:0] h_ctx;
  wire [`HMD_TOK_W-1:0] h_tok;

  assign n_busy      = g_busy[newest];
  assign n_front     = g_front[newest];
  assign n_jacobi    = g_jacobi[newest];
  assign n_layers    = g_layers[newest*LAYERS_W+:LAYERS_W];
  assign h_busy      = g_busy[head];
  assign h_abort     = g_abort[head];
  assign h_front     = g_front[head];
  assign h_jacobi    = g_jacobi[head];
  assign h_ns        = g_ns[head];
  assign h_layers    = g_layers[head*LAYERS_W+:LAYERS_W];
  assign h_ctx       = g_ctx[head*`HMD_CTX_W+:`HMD_CTX_W];
  assign h_tok       = g_tok[head*`HMD_TOK_W+:`HMD_TOK_W];

  assign fwd_store   = newest;
  assign fwd_gen     = g_gen[newest*GEN_W+:GEN_W];
  assign fwd_layers  = n_layers;
  assign fwd_f       = g_f[newest*EXP_W+:EXP_W];
  assign fwd_dl      = g_dir[newest];
  assign fwd_kbest   = g_kbest[newest];

  assign head_store  = head;
  assign bwd_gen     = g_gen[head*GEN_W+:GEN_W];
  assign bwd_layers  = h_layers;
  assign bwd_f       = g_f[head*EXP_W+:EXP_W];
  assign bwd_dl      = g_dir[head];
  assign bwd_blocks  = g_blocks[head*NUM_BLOCKS+:NUM_BLOCKS];
  assign bwd_power   = g_power[head*POWER_BITS+:POWER_BITS];
  assign bwd_kbest   = g_kbest[head];

  // A K-best head copies Z into W through the backward lanes, which scale
  // by 64 * 2^-13 to undo the 2^7 of the row step
  assign bwd_ms_vec  = bwd_kbest ? {NUM_LAYERS{KB_COPY_MS}} : g_ms[head*MS_BITS+:MS_BITS];
  assign bwd_k_vec   = bwd_kbest ? {K_BITS{1'b0}} : g_k[head*K_BITS+:K_BITS];

  assign bwd_perm_vec  = g_perm[head*PERM_BITS+:PERM_BITS];
  assign bwd_pivot_vec = g_pivot[head*PIVOT_BITS+:PIVOT_BITS];
  assign bwd_kb_ms_vec = g_ms[head*MS_BITS+:MS_BITS];
  assign bwd_kb_k_vec  = g_k[head*K_BITS+:K_BITS];
  assign bwd_mod       = g_mod[head*`HMD_D_MOD_W+:`HMD_D_MOD_W];

  // Noise reciprocal requests, the head's first
  wire noise_store;
  wire [`HMD_R_KB_S2_W-1:0] noise_s2;

  assign noise_store     = g_noise_req[head] ? head : other;
  assign noise_s2        = g_s2[noise_store*`HMD_R_KB_S2_W+:`HMD_R_KB_S2_W];
  assign noise_req_valid = |g_noise_req;
  assign noise_req_value = (noise_s2 == {`HMD_R_KB_S2_W{1'b0}}) ? {{(`HMD_RCP_IN_W - 1) {1'b0}}, 1'b1} : noise_s2;
  assign noise_req_tag   = {g_gen[noise_store*GEN_W+:GEN_W], {(`HMD_RCP_TAG_W - GEN_W) {1'b1}}};
  assign g_noise_grant   = (noise_req_valid && noise_req_ready) ? (noise_store ? STORE1_HOT : STORE0_HOT) : NO_STORE;

  // Flushes by store, by stage
  assign store_flush = g_abort;
  assign front_flush = n_busy && g_abort[newest];
  assign back_flush  = h_abort;

  // A Jacobi group is factored as well, and a clamped pivot sends it down
  // the exact path once its Jacobi writes are finished. It is alone in the
  // build, so it is both the newest group and the head.
  wire pivots_done;
  wire jacobi_kept;
  wire fallback;

  assign pivots_done = ms_valid[n_layers[ROW_W-1:0]-1'b1];
  assign jacobi_kept = n_jacobi && pivots_done && !near_singular;
  assign fallback    = n_jacobi && pivots_done && near_singular;

  // Op schedule
  reg fallback_reg;

  wire fallback_start;
  wire fwd_finished;
  wire fwd_drained;
  wire bwd_busy;
  wire take_clear;
  wire pivot_clear;
  wire [BLOCK_COUNT_W-1:0] block_count;
  wire [POS_W-1:0] row_period;

  assign fallback_start = n_busy && n_front && fallback && jacobi_written && !fallback_reg;

  always @(posedge clk) begin
    if (!rst_n || front_flush || gh_take) begin
      fallback_reg <= 1'b0;
    end else if (fallback_start) begin
      fallback_reg <= 1'b1;
    end
  end

  hmd_chol_sched #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush_front   (front_flush),
      .flush_back    (back_flush),
      .gh_take       (gh_take),
      .take_jacobi   (take_jacobi),
      .fallback_start(fallback_start),
      .fwd_gen       (fwd_gen),
      .fwd_store     (fwd_store),
      .fwd_layers    (n_layers),
      .fwd_dir       (fwd_dl),
      .fwd_blocks    (g_blocks[newest*NUM_BLOCKS+:NUM_BLOCKS]),
      .fwd_kbest     (fwd_kbest),
      .fwd_perm      (fact_perm_vec),
      .bwd_start     (bwd_start),
      .bwd_gen       (bwd_gen),
      .bwd_store     (head),
      .bwd_layers    (h_layers),
      .bwd_blocks    (bwd_blocks),
      .bwd_kbest     (bwd_kbest),
      .fact_read     (fact_read),
      .fact_col      (fact_col),
      .fact_layer    (fact_layer),
      .fact_pass     (fact_pass),
      .ms_valid      (ms_valid),
      .z_due         (z_due),
      .z_due_chunk   (z_due_chunk),
      .op_read       (op_read),
      .op_type       (op_type),
      .op_row        (op_row),
      .op_pass       (op_pass),
      .op_chunk      (op_chunk),
      .op_tag        (op_tag),
      .op_store      (op_store),
      .op_kbest      (op_kbest),
      .op_layer      (op_layer),
      .op_sub        (op_sub),
      .op_bwd        (op_bwd),
      .op_split      (op_split),
      .op_row_last   (op_row_last),
      .op_dd_last    (op_dd_last),
      .op_ceb_last   (op_ceb_last),
      .fwd_finished  (fwd_finished),
      .fwd_drained   (fwd_drained),
      .bwd_busy      (bwd_busy),
      .take_clear    (take_clear),
      .pivot_clear   (pivot_clear),
      .kb_read_clear (kb_read_clear),
      .active_blocks (block_count),
      .row_cycles    (row_period)
  );

  assign read_clear = pivot_clear;

  // Take
  // A group is taken into a free store while no group is in the front
  // stage and the previous group's forward ops have drained. A Jacobi group
  // needs an empty build, and nothing joins a Jacobi group. A take waits out
  // the cycle of a kill of the newest group, whose front flush would clear
  // the factorization that the take starts.
  wire any_jacobi;
  wire front_busy;

  assign any_jacobi = |(g_busy & g_jacobi);
  assign front_busy = |(g_busy & g_front);
  assign take_store = g_busy[0];

  assign gh_take = gh_valid && !kill[gh_tok[`HMD_T_CTX_LSB+:`HMD_CTX_W]] && !(&g_busy) && !front_busy
      && !front_flush && fwd_drained && take_clear && !any_jacobi && (!take_jacobi || !(|g_busy));
  assign take = gh_take;
  assign g_take = gh_take ? (take_store ? STORE1_HOT : STORE0_HOT) : NO_STORE;

  // Leave the front stage once every forward op has issued
  wire front_leave;

  assign front_leave = n_busy && n_front && !front_flush && fwd_finished;
  assign g_leave     = front_leave ? (newest ? STORE1_HOT : STORE0_HOT) : NO_STORE;

  // Forward results go to the newest group
  assign ce_done     = ceb_done || (jacobi_kept && jacobi_read_done);
  assign g_dd_done   = dd_done ? (newest ? STORE1_HOT : STORE0_HOT) : NO_STORE;
  assign g_ce_done   = ce_done ? (newest ? STORE1_HOT : STORE0_HOT) : NO_STORE;

  // Channel-estimate slot
  // Only the newest group reads, and at most one group holds a slot that is
  // not released, because the take waits for the previous group's reads.
  reg release_slot_reg;

  always @(posedge clk) begin
    release_slot_reg <= g_ce_slot[(g_busy[0]&&!g_ce_released[0])?1'b0 : 1'b1];
  end

  assign ceb_release = |g_ce_release;
  assign ceb_rd_slot = ceb_release ? release_slot_reg : g_ce_slot[newest];

  // Back stage of the head
  // The W rows are done when the exact path or the kept Jacobi build is.
  wire h_complete;
  wire written;
  wire h_dd_ready;
  wire [DD_BITS-1:0] h_dd;

  assign written    = w_done || (h_jacobi && jacobi_kept && jacobi_written);
  assign h_dd_ready = g_dd_ready[head] || (h_jacobi && jacobi_kept && jacobi_dd_ready);
  assign h_dd       = (h_jacobi && jacobi_kept) ? jacobi_dd_vec : g_dd[head*DD_BITS+:DD_BITS];
  assign g_complete = h_complete ? (head ? STORE1_HOT : STORE0_HOT) : NO_STORE;

  hmd_chol_head #(
      .NUM_ANT    (NUM_ANT),
      .NUM_LAYERS (NUM_LAYERS),
      .ROW_INDEX_W(ROW_INDEX_W),
      .DD_W       (DD_W)
  ) u_head (
      .clk           (clk),
      .rst_n         (rst_n),
      .busy          (h_busy),
      .killed        (h_abort),
      .jacobi        (h_jacobi),
      .kbest         (bwd_kbest),
      .dl            (g_dir[head]),
      .pivots_done   (!h_front || pivots_done),
      .front_clear   (!h_front || (front_leave && (newest == head))),
      .noise_ready   (g_noise_ready[head]),
      .ns            (h_ns),
      .written       (written),
      .ce_released   (g_ce_released[head]),
      .dd_ready      (h_dd_ready),
      .dd_vec        (h_dd),
      .complete      (h_complete),
      .bwd_busy      (bwd_busy),
      .reads_pending (reads_pending),
      .bwd_start     (bwd_start),
      .ctx           (h_ctx),
      .tok           (h_tok),
      .mode          (g_mode[head]),
      .layers        (h_layers),
      .blocks        (bwd_blocks),
      .mod           (g_mod[head*`HMD_D_MOD_W+:`HMD_D_MOD_W]),
      .outsel        (g_outsel[head]),
      .gsize         (g_gsize[head*`HMD_D_GSIZE_W+:`HMD_D_GSIZE_W]),
      .iter          (g_iter[head*`HMD_D_ITER_W+:`HMD_D_ITER_W]),
      .weight        (g_weight[head*`HMD_D_JW_W+:`HMD_D_JW_W]),
      .s2            (g_s2[head*`HMD_R_KB_S2_W+:`HMD_R_KB_S2_W]),
      .noise_mr      (g_noise_mr[head*`HMD_RCP_MANT_W+:`HMD_RCP_MANT_W]),
      .noise_kr      (g_noise_kr[head*`HMD_RCP_EXP_W+:`HMD_RCP_EXP_W]),
      .f             (g_f[head*EXP_W+:EXP_W]),
      .reg_value     (g_reg_value[head*`HMD_D_REG_W+:`HMD_D_REG_W]),
      .llr_scale     (g_llr_scale[head*`HMD_D_LLRS_W+:`HMD_D_LLRS_W]),
      .other_killed  (g_busy[other] && g_abort[other]),
      .other_ctx     (g_ctx[other*`HMD_CTX_W+:`HMD_CTX_W]),
      .other_last    (g_tok[other*`HMD_TOK_W+`HMD_T_LAST_BIT]),
      .bld_claim     (bld_claim),
      .bld_claimed   (bld_claimed),
      .bld_slot_free (bld_slot_free),
      .bld_claim_slot(bld_claim_slot),
      .bld_rec_we    (bld_rec_we),
      .bld_rec_slot  (bld_rec_slot),
      .bld_rec       (bld_rec),
      .bld_slot      (bld_slot),
      .bld_ns_set    (bld_ns_set),
      .bld_done      (bld_done),
      .bld_abandon   (bld_abandon),
      .prm_req_valid (prm_req_valid),
      .prm_req_ready (prm_req_ready),
      .prm_req_slot  (prm_req_slot),
      .prm_req_layer (prm_req_layer),
      .prm_req_dd    (prm_req_dd),
      .prm_req_last  (prm_req_last),
      .prm_req_f     (prm_req_f),
      .prm_req_reg   (prm_req_reg),
      .prm_req_llrs  (prm_req_llrs),
      .prm_req_ctx   (prm_req_ctx),
      .group_done    (bld_group_done),
      .group_ctx     (bld_group_ctx),
      .group_last    (bld_group_last)
  );

  assign chol_busy_ctx = (g_busy[0] ? ({{(`HMD_NUM_CTX - 1) {1'b0}}, 1'b1} << g_ctx[0+:`HMD_CTX_W]) : {`HMD_NUM_CTX{1'b0}})
      | (g_busy[1] ? ({{(`HMD_NUM_CTX - 1) {1'b0}}, 1'b1} << g_ctx[`HMD_CTX_W+:`HMD_CTX_W]) : {`HMD_NUM_CTX{1'b0}});

  // Build estimate and pending cycles
  hmd_chol_estimate #(
      .NUM_LAYERS(NUM_LAYERS),
      .CYCLES_W  (CYCLES_W)
  ) u_estimate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .take                (gh_take),
      .layers              (n_layers),
      .dir                 (g_dir[newest]),
      .jacobi              (n_jacobi),
      .kbest               (fwd_kbest),
      .iter                (g_iter[newest*`HMD_D_ITER_W+:`HMD_D_ITER_W]),
      .gsize               (g_gsize[newest*`HMD_D_GSIZE_W+:`HMD_D_GSIZE_W]),
      .active_blocks       (block_count),
      .row_cycles          (row_period),
      .busy                (g_busy),
      .head                (head),
      .newest              (newest),
      .remaining           (g_remaining),
      .finish              (g_finish),
      .charge              (g_charge),
      .apply               (g_apply),
      .estimate_load       (g_estimate),
      .estimate_build      (estimate_build),
      .estimate_apply      (estimate_apply),
      .build_pending_cycles(build_pending_cycles),
      .build_short_cycles  (build_short_cycles)
  );

  // Unused token fields
  wire unused_ctrl;

  assign unused_ctrl = &{1'b0, g_tok, desc, fact_col, fact_pass, fact_read, g_ce_slot, g_mode, g_front};

endmodule
