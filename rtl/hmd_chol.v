// Cholesky factorization and substitution

`include "hmd_defs.vh"

module hmd_chol #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter UPPER = NUM_LAYERS * (NUM_LAYERS + 1) / 2,
    parameter A_WORD_W = 2 * `HMD_CHOL_W,
    parameter WORD_W = 2 * `HMD_WORK_W,
    parameter ARR_SLOTS = `HMD_MAX_LAYERS / 2,
    parameter ARR_A_W = ARR_SLOTS * `HMD_LANES * A_WORD_W,
    parameter ARR_B_W = ARR_SLOTS * `HMD_LANES * WORD_W,
    parameter ARR_SUM_W = ARR_SLOTS * 2 * WORD_W,
    parameter ROW_INDEX_W = 4,
    parameter BLOCK_INDEX_W = 2,
    parameter OP_TYPE_W = 2,
    parameter ANT_INDEX_W = 6,
    parameter OP_TAG_W = 8,
    parameter DD_W = 32,
    parameter CYCLES_W = 16,
    parameter WR_DATA_W = `HMD_WR_DATA_W(NUM_ANT, NUM_LAYERS),
    parameter WR_SHIFT_W = `HMD_WR_SHIFT_W(NUM_ANT)
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire        [   `HMD_NUM_CTX-1:0] kill,
    input  wire        [    `HMD_DESC_W-1:0] bank0_desc,
    input  wire        [    `HMD_DESC_W-1:0] bank1_desc,
    // Gram hand-over
    input  wire                              gh_valid,
    output wire                              gh_take,
    input  wire        [ UPPER*A_WORD_W-1:0] gh_a,
    input  wire signed [ `HMD_BFP_EXP_W-1:0] gh_f,
    input  wire        [     `HMD_TOK_W-1:0] gh_tok,
    input  wire                              gh_ce_slot,
    // Matrix array
    output wire                              arr_op_valid,
    output wire                              arr_op_conj_a,
    output wire        [        ARR_A_W-1:0] arr_op_a,
    output wire        [        ARR_B_W-1:0] arr_op_b,
    output wire        [       OP_TAG_W-1:0] arr_op_tag,
    input  wire                              arr_res_valid,
    input  wire        [       OP_TAG_W-1:0] arr_res_tag,
    input  wire        [      ARR_SUM_W-1:0] arr_res_sum,
    // Channel-estimate buffer
    output wire                              ceb_rd_en,
    output wire                              ceb_rd_slot,
    output wire        [  BLOCK_INDEX_W-1:0] ceb_rd_block,
    output wire        [    ROW_INDEX_W-1:0] ceb_rd_layer,
    input  wire        [    `HMD_BEAT_W-1:0] ceb_rd_data,
    output wire                              ceb_release,
    // Reciprocal unit
    output wire                              chol_req_valid,
    input  wire                              chol_req_ready,
    output wire        [  `HMD_RCP_IN_W-1:0] chol_req_value,
    output wire        [ `HMD_RCP_TAG_W-1:0] chol_req_tag,
    input  wire                              chol_rsp_valid,
    input  wire        [ `HMD_RCP_TAG_W-1:0] rsp_tag,
    input  wire        [ `HMD_RCP_EXP_W-1:0] rsp_exp,
    input  wire        [`HMD_RCP_MANT_W-1:0] rsp_recip,
    input  wire        [`HMD_RCP_MANT_W-1:0] rsp_isqrt,
    input  wire                              rsp_zero,
    // W buffer, build side
    output wire                              bld_claim,
    input  wire                              bld_slot_free,
    input  wire                              bld_claim_slot,
    output wire                              bld_rec_we,
    output wire                              bld_rec_slot,
    output wire        [     `HMD_REC_W-1:0] bld_rec,
    output wire                              bld_we,
    output wire                              bld_slot,
    output wire        [    ROW_INDEX_W-1:0] bld_row,
    output wire        [    `HMD_WBLK_W-1:0] bld_block,
    output wire        [      WR_DATA_W-1:0] bld_wdata,
    output wire                              bld_shift_we,
    output wire        [    ANT_INDEX_W-1:0] bld_shift_row,
    output wire        [     WR_SHIFT_W-1:0] bld_shift,
    output wire                              bld_ns_set,
    output wire                              bld_done,
    output wire                              bld_abandon,
    // Inverse diagonal of a Jacobi slot
    output wire                              jr_we,
    output wire                              jr_slot,
    output wire        [    ROW_INDEX_W-1:0] jr_layer,
    output wire        [      `HMD_JR_W-1:0] jr_data,
    // Parameter step
    output wire                              prm_req_valid,
    input  wire                              prm_req_ready,
    output wire                              prm_req_slot,
    output wire        [    ROW_INDEX_W-1:0] prm_req_layer,
    output wire        [           DD_W-1:0] prm_req_dd,
    output wire                              prm_req_last,
    output wire signed [ `HMD_BFP_EXP_W-1:0] prm_req_f,
    output wire        [   `HMD_D_REG_W-1:0] prm_req_reg,
    output wire        [  `HMD_D_LLRS_W-1:0] prm_req_llrs,
    output wire        [     `HMD_CTX_W-1:0] prm_req_ctx,
    // Sequencer and CE gate
    output wire                              bld_group_done,
    output wire        [     `HMD_CTX_W-1:0] bld_group_ctx,
    output wire                              bld_group_last,
    output wire        [   `HMD_NUM_CTX-1:0] chol_busy_ctx,
    output wire        [       CYCLES_W-1:0] build_pending_cycles,
    output wire        [       CYCLES_W-1:0] build_short_cycles
);

  localparam SLOTS = NUM_LAYERS / 2;
  localparam NUM_BLOCKS = NUM_ANT / 16;
  localparam CHUNKS = (NUM_ANT + NUM_LAYERS) / SLOTS;
  localparam CHUNK_W = $clog2(CHUNKS);
  localparam KB_ROWS = (NUM_LAYERS < `HMD_KB_MAX_LAYERS) ? NUM_LAYERS : `HMD_KB_MAX_LAYERS;

  wire take;
  wire take_store;
  wire front_flush;
  wire back_flush;
  wire [`HMD_CHOL_STORES-1:0] store_flush;
  wire fwd_store;
  wire [OP_TAG_W-ROW_INDEX_W-1:0] fwd_gen;
  wire [`HMD_D_LAYERS_W-1:0] fwd_layers;
  wire signed [`HMD_BFP_EXP_W-1:0] fwd_f;
  wire fwd_dl;
  wire head_store;
  wire bwd_start;
  wire [OP_TAG_W-ROW_INDEX_W-1:0] bwd_gen;
  wire [`HMD_D_LAYERS_W-1:0] bwd_layers;
  wire signed [`HMD_BFP_EXP_W-1:0] bwd_f;
  wire dl;
  wire [NUM_BLOCKS-1:0] bwd_blocks;
  wire [NUM_LAYERS*`HMD_POWER_W-1:0] bwd_power;
  wire [NUM_LAYERS*`HMD_RCP_MANT_W-1:0] bwd_ms_vec;
  wire [NUM_LAYERS*`HMD_RCP_EXP_W-1:0] bwd_k_vec;
  wire take_jacobi;
  wire [NUM_ANT-1:0] take_mask;
  wire claimed;
  wire reads_pending;
  wire read_clear;

  wire fact_read;
  wire [ROW_INDEX_W-1:0] fact_col;
  wire fact_pass;
  wire [NUM_LAYERS-1:0] ms_valid;
  wire near_singular;
  wire [NUM_LAYERS*`HMD_RCP_MANT_W-1:0] ms_vec;
  wire [NUM_LAYERS*`HMD_RCP_EXP_W-1:0] k_vec;

  wire take_kbest;
  wire fwd_kbest;
  wire bwd_kbest;
  wire kb_read_clear;
  wire [ROW_INDEX_W-1:0] fact_layer;
  wire [KB_ROWS*ROW_INDEX_W-1:0] perm_vec;
  wire [KB_ROWS*`HMD_RCP_IN_W-1:0] pivot_vec;
  wire [KB_ROWS*ROW_INDEX_W-1:0] bwd_perm_vec;
  wire [KB_ROWS*`HMD_RCP_IN_W-1:0] bwd_pivot_vec;
  wire [NUM_LAYERS*`HMD_RCP_MANT_W-1:0] bwd_kb_ms_vec;
  wire [NUM_LAYERS*`HMD_RCP_EXP_W-1:0] bwd_kb_k_vec;
  wire [`HMD_D_MOD_W-1:0] bwd_mod;
  wire noise_req_valid;
  wire noise_req_ready;
  wire [`HMD_RCP_IN_W-1:0] noise_req_value;
  wire [`HMD_RCP_TAG_W-1:0] noise_req_tag;
  wire [ROW_INDEX_W-1:0] kb_col_index;
  wire [KB_ROWS*A_WORD_W-1:0] kb_col_data;
  wire kb_we;
  wire [ROW_INDEX_W-1:0] kb_row;
  wire [`HMD_KB_ROW_W-1:0] kb_wdata;
  wire op_kbest;
  wire [ROW_INDEX_W-1:0] op_layer;

  wire op_read;
  wire [OP_TYPE_W-1:0] op_type;
  wire [ROW_INDEX_W-1:0] op_row;
  wire op_pass;
  wire [CHUNK_W-1:0] op_chunk;
  wire [OP_TAG_W-1:0] op_tag;
  wire op_store;
  wire op_sub;
  wire op_bwd;
  wire op_split;
  wire op_row_last;
  wire op_dd_last;
  wire op_ceb_last;

  wire lcol_we;
  wire [ROW_INDEX_W-1:0] lcol_col;
  wire lcol_pass;
  wire [SLOTS-1:0] lcol_mask;
  wire [SLOTS*A_WORD_W-1:0] lcol_data;

  wire work_we;
  wire work_store;
  wire [ROW_INDEX_W-1:0] work_row;
  wire [CHUNK_W-1:0] work_chunk;
  wire [SLOTS*WORD_W-1:0] work_data;
  wire z_we;
  wire z_due;
  wire [CHUNK_W-1:0] z_due_chunk;

  wire ul_rd_en;
  wire [BLOCK_INDEX_W-1:0] ul_rd_block;
  wire [ROW_INDEX_W-1:0] ul_rd_layer;
  wire ceb_done;
  wire dd_done;
  wire [NUM_LAYERS*DD_W-1:0] dd_vec;
  wire w_done;

  wire fact_req_valid;
  wire fact_req_ready;
  wire [`HMD_RCP_IN_W-1:0] fact_req_value;
  wire [`HMD_RCP_TAG_W-1:0] fact_req_tag;

  wire ul_we;
  wire [ROW_INDEX_W-1:0] ul_row;
  wire [BLOCK_INDEX_W-1:0] ul_block;
  wire [`HMD_BEAT_W-1:0] ul_wdata;
  wire ul_shift_we;
  wire [ROW_INDEX_W-1:0] ul_shift_row;
  wire [`HMD_SHIFT_W-1:0] ul_shift;
  wire ul_done;

  wire wf_valid;
  wire [ROW_INDEX_W-1:0] wf_row;
  wire wf_last;
  wire [SLOTS*WORD_W-1:0] wf_data;
  wire [ROW_INDEX_W-1:0] col_index;
  wire [NUM_BLOCKS*NUM_LAYERS*WORD_W-1:0] col_data;

  wire pc_req_valid;
  wire [`HMD_RCP_IN_W-1:0] pc_req_value;
  wire [`HMD_RCP_TAG_W-1:0] pc_req_tag;
  wire pc_we;
  wire [ROW_INDEX_W-1:0] pc_row;
  wire [WR_DATA_W-1:0] pc_wdata;
  wire pc_shift_we;
  wire [ANT_INDEX_W-1:0] pc_shift_row;
  wire [WR_SHIFT_W-1:0] pc_shift;
  wire pc_done;

  wire bc_store;
  wire [ROW_INDEX_W-1:0] bc_row;
  wire [A_WORD_W-1:0] bc_value;

  wire jac_req_valid;
  wire jac_req_ready;
  wire [`HMD_RCP_IN_W-1:0] jac_req_value;
  wire [`HMD_RCP_TAG_W-1:0] jac_req_tag;
  wire jac_rd_en;
  wire [BLOCK_INDEX_W-1:0] jac_rd_block;
  wire [ROW_INDEX_W-1:0] jac_rd_layer;
  wire jac_read_done;
  wire jac_we;
  wire [ROW_INDEX_W-1:0] jac_row;
  wire [`HMD_WBLK_W-1:0] jac_block;
  wire [`HMD_BEAT_W-1:0] jac_wdata;
  wire jac_shift_we;
  wire [ANT_INDEX_W-1:0] jac_shift_row;
  wire [`HMD_SHIFT_W-1:0] jac_shift;
  wire jac_dd_ready;
  wire [NUM_LAYERS*DD_W-1:0] jac_dd_vec;
  wire jac_written;

  // Group control and op schedule
  hmd_chol_ctrl #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .kill                (kill),
      .bank0_desc          (bank0_desc),
      .bank1_desc          (bank1_desc),
      .gh_valid            (gh_valid),
      .gh_take             (gh_take),
      .gh_f                (gh_f),
      .gh_tok              (gh_tok),
      .gh_ce_slot          (gh_ce_slot),
      .take                (take),
      .take_store          (take_store),
      .take_jacobi         (take_jacobi),
      .take_kbest          (take_kbest),
      .take_mask           (take_mask),
      .front_flush         (front_flush),
      .back_flush          (back_flush),
      .store_flush         (store_flush),
      .fwd_store           (fwd_store),
      .fwd_gen             (fwd_gen),
      .fwd_layers          (fwd_layers),
      .fwd_f               (fwd_f),
      .fwd_dl              (fwd_dl),
      .fwd_kbest           (fwd_kbest),
      .head_store          (head_store),
      .bwd_start           (bwd_start),
      .bwd_gen             (bwd_gen),
      .bwd_layers          (bwd_layers),
      .bwd_f               (bwd_f),
      .bwd_dl              (dl),
      .bwd_blocks          (bwd_blocks),
      .bwd_power           (bwd_power),
      .bwd_ms_vec          (bwd_ms_vec),
      .bwd_k_vec           (bwd_k_vec),
      .bwd_kbest           (bwd_kbest),
      .bwd_perm_vec        (bwd_perm_vec),
      .bwd_pivot_vec       (bwd_pivot_vec),
      .bwd_kb_ms_vec       (bwd_kb_ms_vec),
      .bwd_kb_k_vec        (bwd_kb_k_vec),
      .bwd_mod             (bwd_mod),
      .fact_read           (fact_read),
      .fact_col            (fact_col),
      .fact_layer          (fact_layer),
      .fact_perm_vec       (perm_vec),
      .fact_pivot_vec      (pivot_vec),
      .fact_pass           (fact_pass),
      .ms_valid            (ms_valid),
      .near_singular       (near_singular),
      .fact_ms_vec         (ms_vec),
      .fact_k_vec          (k_vec),
      .reads_pending       (reads_pending),
      .read_clear          (read_clear),
      .kb_read_clear       (kb_read_clear),
      .op_read             (op_read),
      .op_type             (op_type),
      .op_row              (op_row),
      .op_pass             (op_pass),
      .op_chunk            (op_chunk),
      .op_tag              (op_tag),
      .op_store            (op_store),
      .op_kbest            (op_kbest),
      .op_layer            (op_layer),
      .op_sub              (op_sub),
      .op_bwd              (op_bwd),
      .op_split            (op_split),
      .op_row_last         (op_row_last),
      .op_dd_last          (op_dd_last),
      .op_ceb_last         (op_ceb_last),
      .z_due               (z_due),
      .z_due_chunk         (z_due_chunk),
      .ceb_done            (ceb_done),
      .dd_done             (dd_done),
      .dd_vec              (dd_vec),
      .w_done              (w_done),
      .jacobi_read_done    (jac_read_done),
      .jacobi_dd_ready     (jac_dd_ready),
      .jacobi_dd_vec       (jac_dd_vec),
      .jacobi_written      (jac_written),
      .noise_req_valid     (noise_req_valid),
      .noise_req_ready     (noise_req_ready),
      .noise_req_value     (noise_req_value),
      .noise_req_tag       (noise_req_tag),
      .chol_rsp_valid      (chol_rsp_valid),
      .rsp_tag             (rsp_tag),
      .rsp_exp             (rsp_exp),
      .rsp_recip           (rsp_recip),
      .ceb_rd_slot         (ceb_rd_slot),
      .ceb_release         (ceb_release),
      .bld_claim           (bld_claim),
      .bld_claimed         (claimed),
      .bld_slot_free       (bld_slot_free),
      .bld_claim_slot      (bld_claim_slot),
      .bld_rec_we          (bld_rec_we),
      .bld_rec_slot        (bld_rec_slot),
      .bld_rec             (bld_rec),
      .bld_slot            (bld_slot),
      .bld_ns_set          (bld_ns_set),
      .bld_done            (bld_done),
      .bld_abandon         (bld_abandon),
      .prm_req_valid       (prm_req_valid),
      .prm_req_ready       (prm_req_ready),
      .prm_req_slot        (prm_req_slot),
      .prm_req_layer       (prm_req_layer),
      .prm_req_dd          (prm_req_dd),
      .prm_req_last        (prm_req_last),
      .prm_req_f           (prm_req_f),
      .prm_req_reg         (prm_req_reg),
      .prm_req_llrs        (prm_req_llrs),
      .prm_req_ctx         (prm_req_ctx),
      .bld_group_done      (bld_group_done),
      .bld_group_ctx       (bld_group_ctx),
      .bld_group_last      (bld_group_last),
      .chol_busy_ctx       (chol_busy_ctx),
      .build_pending_cycles(build_pending_cycles),
      .build_short_cycles  (build_short_cycles)
  );

  // L store, working store and array operands
  hmd_chol_store #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (store_flush),
      .fwd_layers   (fwd_layers),
      .bwd_layers   (bwd_layers),
      .fwd_store    (fwd_store),
      .head_store   (head_store),
      .fwd_kbest    (fwd_kbest),
      .take         (take),
      .take_store   (take_store),
      .take_a       (gh_a),
      .lcol_we      (lcol_we),
      .lcol_col     (lcol_col),
      .lcol_pass    (lcol_pass),
      .lcol_mask    (lcol_mask),
      .lcol_data    (lcol_data),
      .work_we      (work_we),
      .work_store   (work_store),
      .work_row     (work_row),
      .work_chunk   (work_chunk),
      .work_data    (work_data),
      .op_read      (op_read),
      .op_type      (op_type),
      .op_row       (op_row),
      .op_pass      (op_pass),
      .op_chunk     (op_chunk),
      .op_tag       (op_tag),
      .op_store     (op_store),
      .op_kbest     (op_kbest),
      .op_split     (op_split),
      .op_layer     (op_layer),
      .arr_op_valid (arr_op_valid),
      .arr_op_conj_a(arr_op_conj_a),
      .arr_op_a     (arr_op_a),
      .arr_op_b     (arr_op_b),
      .arr_op_tag   (arr_op_tag),
      .bc_store     (bc_store),
      .bc_row       (bc_row),
      .bc_value     (bc_value),
      .col_index    (col_index),
      .col_data     (col_data),
      .kb_col_index (kb_col_index),
      .kb_col_data  (kb_col_data)
  );

  // Factorization
  hmd_chol_fact #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_fact (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (front_flush),
      .take          (take),
      .take_a        (gh_a),
      .take_kbest    (take_kbest),
      .gen           (fwd_gen),
      .layers        (fwd_layers),
      .chol_req_valid(fact_req_valid),
      .chol_req_ready(fact_req_ready),
      .chol_req_value(fact_req_value),
      .chol_req_tag  (fact_req_tag),
      .chol_rsp_valid(chol_rsp_valid),
      .rsp_tag       (rsp_tag),
      .rsp_exp       (rsp_exp),
      .rsp_isqrt     (rsp_isqrt),
      .read_clear    (read_clear),
      .kb_read_clear (kb_read_clear),
      .reads_pending (reads_pending),
      .fact_read     (fact_read),
      .fact_col      (fact_col),
      .fact_layer    (fact_layer),
      .fact_pass     (fact_pass),
      .arr_res_sum   (arr_res_sum),
      .lcol_we       (lcol_we),
      .lcol_col      (lcol_col),
      .lcol_pass     (lcol_pass),
      .lcol_mask     (lcol_mask),
      .lcol_data     (lcol_data),
      .ms_vec        (ms_vec),
      .k_vec         (k_vec),
      .ms_valid      (ms_valid),
      .near_singular (near_singular),
      .perm_vec      (perm_vec),
      .pivot_vec     (pivot_vec)
  );

  // Substitution
  hmd_chol_subst #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_subst (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (store_flush),
      .flush_back   (back_flush),
      .take         (take),
      .fwd_dl       (fwd_dl),
      .fwd_f        (fwd_f),
      .bwd_dl       (dl),
      .bwd_f        (bwd_f),
      .bwd_layers   (bwd_layers),
      .bwd_blocks   (bwd_blocks),
      .op_valid     (op_sub),
      .op_store     (op_store),
      .op_bwd       (op_bwd),
      .op_kbest     (op_kbest),
      .op_split     (op_split),
      .op_row       (op_row),
      .op_chunk     (op_chunk),
      .op_row_last  (op_row_last),
      .op_dd_last   (op_dd_last),
      .op_ceb_last  (op_ceb_last),
      .ceb_rd_en    (ul_rd_en),
      .ceb_rd_block (ul_rd_block),
      .ceb_rd_layer (ul_rd_layer),
      .ceb_rd_data  (ceb_rd_data),
      .ceb_done     (ceb_done),
      .arr_res_sum  (arr_res_sum),
      .fwd_ms_vec   (ms_vec),
      .fwd_k_vec    (k_vec),
      .bwd_ms_vec   (bwd_ms_vec),
      .bwd_k_vec    (bwd_k_vec),
      .bc_store     (bc_store),
      .bc_row       (bc_row),
      .bc_value     (bc_value),
      .work_we      (work_we),
      .work_store   (work_store),
      .work_row     (work_row),
      .work_chunk   (work_chunk),
      .work_data    (work_data),
      .z_we         (z_we),
      .z_due        (z_due),
      .z_due_chunk  (z_due_chunk),
      .dd_done      (dd_done),
      .dd_vec       (dd_vec),
      .bld_we       (ul_we),
      .bld_row      (ul_row),
      .bld_block    (ul_block),
      .bld_wdata    (ul_wdata),
      .bld_shift_we (ul_shift_we),
      .bld_shift_row(ul_shift_row),
      .bld_shift    (ul_shift),
      .w_done       (ul_done),
      .wf_valid     (wf_valid),
      .wf_row       (wf_row),
      .wf_last      (wf_last),
      .wf_data      (wf_data),
      .bwd_kbest    (bwd_kbest),
      .kb_perm_vec  (bwd_perm_vec),
      .kb_pivot_vec (bwd_pivot_vec),
      .kb_ms_vec    (bwd_kb_ms_vec),
      .kb_k_vec     (bwd_kb_k_vec),
      .kb_mod       (bwd_mod),
      .kb_col_index (kb_col_index),
      .kb_col_data  (kb_col_data),
      .kb_we        (kb_we),
      .kb_row       (kb_row),
      .kb_wdata     (kb_wdata)
  );

  // Downlink precoder
  hmd_precode #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_precode (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (back_flush),
      .take         (bwd_start),
      .gen          (bwd_gen),
      .layers       (bwd_layers),
      .power        (bwd_power),
      .row_valid    (wf_valid),
      .row_index    (wf_row),
      .row_last     (wf_last),
      .row_data     (wf_data),
      .req_valid    (pc_req_valid),
      .req_value    (pc_req_value),
      .req_tag      (pc_req_tag),
      .rsp_valid    (chol_rsp_valid),
      .rsp_tag      (rsp_tag),
      .rsp_exp      (rsp_exp),
      .rsp_isqrt    (rsp_isqrt),
      .col_index    (col_index),
      .col_data     (col_data),
      .bld_we       (pc_we),
      .bld_row      (pc_row),
      .bld_wdata    (pc_wdata),
      .bld_shift_we (pc_shift_we),
      .bld_shift_row(pc_shift_row),
      .bld_shift    (pc_shift),
      .done         (pc_done)
  );

  // Jacobi build
  hmd_jacobi_build #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_jacobi (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (front_flush),
      .take         (take),
      .take_jacobi  (take_jacobi),
      .take_a       (gh_a),
      .take_mask    (take_mask),
      .gen          (fwd_gen),
      .layers       (fwd_layers),
      .f            (fwd_f),
      .claimed      (claimed),
      .req_valid    (jac_req_valid),
      .req_ready    (jac_req_ready),
      .req_value    (jac_req_value),
      .req_tag      (jac_req_tag),
      .rsp_valid    (chol_rsp_valid),
      .rsp_tag      (rsp_tag),
      .rsp_exp      (rsp_exp),
      .rsp_recip    (rsp_recip),
      .ceb_rd_en    (jac_rd_en),
      .ceb_rd_block (jac_rd_block),
      .ceb_rd_layer (jac_rd_layer),
      .ceb_rd_data  (ceb_rd_data),
      .read_done    (jac_read_done),
      .bld_we       (jac_we),
      .bld_row      (jac_row),
      .bld_block    (jac_block),
      .bld_wdata    (jac_wdata),
      .bld_shift_we (jac_shift_we),
      .bld_shift_row(jac_shift_row),
      .bld_shift    (jac_shift),
      .jr_we        (jr_we),
      .jr_layer     (jr_layer),
      .jr_data      (jr_data),
      .dd_ready     (jac_dd_ready),
      .dd_vec       (jac_dd_vec),
      .written      (jac_written)
  );

  // Share the reciprocal port
  // The precoder of the head comes first and is never held. The
  // factorization of the newest group holds its request while the precoder
  // asks, and the noise request of a K-best group and the Jacobi build,
  // which is alone in the build, wait for a free cycle.
  assign fact_req_ready  = !pc_req_valid;
  assign noise_req_ready = !fact_req_valid && !pc_req_valid;
  assign jac_req_ready   = !fact_req_valid && !pc_req_valid && !noise_req_valid;
  assign chol_req_valid  = fact_req_valid || pc_req_valid || noise_req_valid || jac_req_valid;
  assign chol_req_value  = pc_req_valid ? pc_req_value : fact_req_valid ? fact_req_value
      : noise_req_valid ? noise_req_value : jac_req_value;
  assign chol_req_tag    = pc_req_valid ? pc_req_tag : fact_req_valid ? fact_req_tag
      : noise_req_valid ? noise_req_tag : jac_req_tag;

  // Row l of a K-best group takes the estimates of layer p[l]
  reg [ROW_INDEX_W-1:0] kb_rd_layer;

  integer perm_index;

  always @(*) begin
    kb_rd_layer = {ROW_INDEX_W{1'b0}};
    for (perm_index = 0; perm_index < KB_ROWS; perm_index = perm_index + 1) begin
      if (ul_rd_layer == perm_index[ROW_INDEX_W-1:0]) begin
        kb_rd_layer = perm_vec[perm_index*ROW_INDEX_W+:ROW_INDEX_W];
      end
    end
  end

  // Estimate reads
  // A Jacobi group that falls back to the exact path starts its forward
  // substitution after its own reads, so at most one side reads.
  assign ceb_rd_en      = ul_rd_en || jac_rd_en;
  assign ceb_rd_block   = jac_rd_en ? jac_rd_block : ul_rd_block;
  assign ceb_rd_layer   = jac_rd_en ? jac_rd_layer : fwd_kbest ? kb_rd_layer : ul_rd_layer;

  // W slot writes of the direction and mode, the Jacobi build finishing
  // before a fallback writes
  // A K-best head writes its record rows into block R after its W rows. A
  // downlink write goes to every block of the slot and names none, and the
  // other writers repeat their row and shift across the bus.
  wire [`HMD_BEAT_W-1:0] row_wdata;
  wire [`HMD_SHIFT_W-1:0] row_shift;

  assign row_wdata      = jac_we ? jac_wdata : kb_we ? {{(`HMD_BEAT_W - `HMD_KB_ROW_W) {1'b0}}, kb_wdata} : ul_wdata;
  assign row_shift      = jac_shift_we ? jac_shift : ul_shift;

  assign bld_we         = dl ? pc_we : (jac_we || ul_we || kb_we);
  assign bld_row        = dl ? pc_row : jac_we ? jac_row : kb_we ? kb_row : ul_row;
  assign bld_block      = dl ? {`HMD_WBLK_W{1'b0}} : jac_we ? jac_block : kb_we ? `HMD_WBLK_R : {1'b0, ul_block};
  assign bld_wdata      = dl ? pc_wdata : {(WR_DATA_W / `HMD_BEAT_W) {row_wdata}};
  assign bld_shift_we   = dl ? pc_shift_we : (jac_shift_we || ul_shift_we);
  assign bld_shift_row  = dl ? pc_shift_row : jac_shift_we ? jac_shift_row
      : {{(ANT_INDEX_W - ROW_INDEX_W) {1'b0}}, ul_shift_row};
  assign bld_shift      = dl ? pc_shift : {NUM_BLOCKS{row_shift}};
  assign w_done         = dl ? pc_done : ul_done;
  assign jr_slot        = bld_slot;

  // Signals used by the bound checker only, or not at all
  wire unused_inputs;

  assign unused_inputs = &{1'b0, arr_res_valid, arr_res_tag, chol_req_ready, rsp_zero, z_we};

endmodule
