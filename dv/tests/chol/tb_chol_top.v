// Weight build testbench top

`include "hmd_defs.vh"

module tb_chol_top #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [                          3:0] kill,
    input  wire [              `HMD_DESC_W-1:0] bank0_desc,
    input  wire [              `HMD_DESC_W-1:0] bank1_desc,
    // Channel estimates
    input  wire                                 s_ce_valid,
    output wire                                 s_ce_ready,
    input  wire [              `HMD_BEAT_W-1:0] s_ce_data,
    input  wire [               `HMD_TOK_W-1:0] s_ce_tok,
    input  wire [                          1:0] s_ce_block,
    input  wire [                          3:0] s_ce_layer,
    input  wire                                 s_ce_last,
    // Parameter step
    output wire                                 prm_req_valid,
    input  wire                                 prm_req_ready,
    output wire                                 prm_req_slot,
    output wire [                          3:0] prm_req_layer,
    output wire [                         31:0] prm_req_dd,
    output wire                                 prm_req_last,
    output wire [                          4:0] prm_req_f,
    output wire [                         31:0] prm_req_reg,
    output wire [                         15:0] prm_req_llrs,
    output wire [                          1:0] prm_req_ctx,
    input  wire                                 prm_we,
    input  wire                                 prm_slot,
    input  wire [                          3:0] prm_layer,
    input  wire [               `HMD_PRM_W-1:0] prm_data,
    input  wire                                 prm_done,
    // Apply side
    output wire                                 app_valid,
    output wire                                 app_slot,
    output wire [               `HMD_REC_W-1:0] app_rec,
    input  wire                                 app_take,
    input  wire                                 app_rd_slot,
    input  wire [              `HMD_WBLK_W-1:0] app_rd_block,
    output wire [   NUM_LAYERS*`HMD_BEAT_W-1:0] app_rd_coef,
    output wire [`HMD_MAX_ANT*`HMD_SHIFT_W-1:0] app_shift_vec,
    output wire [ `HMD_MAX_LAYERS*`HMD_JR_W-1:0] app_jr_vec,
    input  wire                                 app_release,
    input  wire                                 app_release_slot,
    // Observation
    output wire                                 gh_take,
    output wire                                 bld_claim,
    output wire                                 bld_done,
    output wire                                 bld_write,
    output wire                                 bld_abandon,
    output wire                                 bld_slot,
    output wire [                          3:0] bld_row,
    output wire [              `HMD_WBLK_W-1:0] bld_block,
    output wire [`HMD_WR_DATA_W(NUM_ANT, NUM_LAYERS)-1:0] bld_wdata,
    output wire                                 bld_shift_we,
    output wire [                          5:0] bld_shift_row,
    output wire [    `HMD_WR_SHIFT_W(NUM_ANT)-1:0] bld_shift,
    output wire                                 bld_rec_we,
    output wire                                 bld_rec_slot,
    output wire [               `HMD_REC_W-1:0] bld_rec,
    output wire                                 jr_we,
    output wire                                 jr_slot,
    output wire [                          3:0] jr_layer,
    output wire [                `HMD_JR_W-1:0] jr_data,
    output wire                                 bld_group_done,
    output wire [                          1:0] bld_group_ctx,
    output wire                                 bld_group_last,
    output wire [                          3:0] chol_busy_ctx,
    output wire [                          3:0] gram_busy_ctx,
    output wire [                         15:0] build_pending_cycles,
    output wire [                         15:0] build_short_cycles,
    output wire                                 arr_op_valid
);

  localparam UPPER = NUM_LAYERS * (NUM_LAYERS + 1) / 2;
  localparam KB_ROWS = (NUM_LAYERS < `HMD_KB_MAX_LAYERS) ? NUM_LAYERS : `HMD_KB_MAX_LAYERS;

  wire [KB_ROWS*`HMD_KB_ROW_W-1:0] app_kb_rows;

  wire                                         arr_op_conj_a;
  wire        [                   8*16*36-1:0] arr_op_a;
  wire        [                   8*16*48-1:0] arr_op_b;
  wire        [                           7:0] arr_op_tag;
  wire                                         arr_res_valid;
  wire        [                           7:0] arr_res_tag;
  wire        [                      8*96-1:0] arr_res_sum;
  wire                                         ceb_rd_en;
  wire                                         ceb_rd_slot;
  wire        [                           1:0] ceb_rd_block;
  wire        [                           3:0] ceb_rd_layer;
  wire        [                         511:0] ceb_rd_data;
  wire                                         ceb_release;
  wire                                         gh_valid;
  wire        [                  UPPER*36-1:0] gh_a;
  wire signed [                           4:0] gh_f;
  wire        [                `HMD_TOK_W-1:0] gh_tok;
  wire                                         gh_ce_slot;
  wire                                         gram_group_drop;
  wire        [                           1:0] gram_drop_ctx;
  wire                                         chol_req_valid;
  wire                                         chol_req_ready;
  wire        [             `HMD_RCP_IN_W-1:0] chol_req_value;
  wire        [            `HMD_RCP_TAG_W-1:0] chol_req_tag;
  wire                                         chol_rsp_valid;
  wire                                         demap_rsp_valid;
  wire                                         demap_req_ready;
  wire        [            `HMD_RCP_TAG_W-1:0] rsp_tag;
  wire        [            `HMD_RCP_EXP_W-1:0] rsp_exp;
  wire        [           `HMD_RCP_MANT_W-1:0] rsp_recip;
  wire        [           `HMD_RCP_MANT_W-1:0] rsp_isqrt;
  wire                                         rsp_zero;
  wire                                         bld_slot_free;
  wire                                         bld_claim_slot;
  wire                                         bld_we;
  wire                                         bld_ns_set;
  wire        [`HMD_MAX_LAYERS*`HMD_PRM_W-1:0] app_prm_vec;
  wire        [                          15:0] queued_apply_cycles;
  wire        [                          15:0] queued_tail_cycles;

  hmd_gram #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_gram (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (kill),
      .bank0_desc     (bank0_desc),
      .bank1_desc     (bank1_desc),
      .s_ce_valid     (s_ce_valid),
      .s_ce_ready     (s_ce_ready),
      .s_ce_data      (s_ce_data),
      .s_ce_tok       (s_ce_tok),
      .s_ce_block     (s_ce_block),
      .s_ce_layer     (s_ce_layer),
      .s_ce_last      (s_ce_last),
      .arr_op_valid   (arr_op_valid),
      .arr_op_conj_a  (arr_op_conj_a),
      .arr_op_a       (arr_op_a),
      .arr_op_b       (arr_op_b),
      .arr_op_tag     (arr_op_tag),
      .arr_res_valid  (arr_res_valid),
      .arr_res_tag    (arr_res_tag),
      .arr_res_sum    (arr_res_sum),
      .ceb_rd_en      (ceb_rd_en),
      .ceb_rd_slot    (ceb_rd_slot),
      .ceb_rd_block   (ceb_rd_block),
      .ceb_rd_layer   (ceb_rd_layer),
      .ceb_rd_data    (ceb_rd_data),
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

  hmd_chol #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_chol (
      .clk                 (clk),
      .rst_n               (rst_n),
      .kill                (kill),
      .bank0_desc          (bank0_desc),
      .bank1_desc          (bank1_desc),
      .gh_valid            (gh_valid),
      .gh_take             (gh_take),
      .gh_a                (gh_a),
      .gh_f                (gh_f),
      .gh_tok              (gh_tok),
      .gh_ce_slot          (gh_ce_slot),
      .arr_op_valid        (arr_op_valid),
      .arr_op_conj_a       (arr_op_conj_a),
      .arr_op_a            (arr_op_a),
      .arr_op_b            (arr_op_b),
      .arr_op_tag          (arr_op_tag),
      .arr_res_valid       (arr_res_valid),
      .arr_res_tag         (arr_res_tag),
      .arr_res_sum         (arr_res_sum),
      .ceb_rd_en           (ceb_rd_en),
      .ceb_rd_slot         (ceb_rd_slot),
      .ceb_rd_block        (ceb_rd_block),
      .ceb_rd_layer        (ceb_rd_layer),
      .ceb_rd_data         (ceb_rd_data),
      .ceb_release         (ceb_release),
      .chol_req_valid      (chol_req_valid),
      .chol_req_ready      (chol_req_ready),
      .chol_req_value      (chol_req_value),
      .chol_req_tag        (chol_req_tag),
      .chol_rsp_valid      (chol_rsp_valid),
      .rsp_tag             (rsp_tag),
      .rsp_exp             (rsp_exp),
      .rsp_recip           (rsp_recip),
      .rsp_isqrt           (rsp_isqrt),
      .rsp_zero            (rsp_zero),
      .bld_claim           (bld_claim),
      .bld_slot_free       (bld_slot_free),
      .bld_claim_slot      (bld_claim_slot),
      .bld_rec_we          (bld_rec_we),
      .bld_rec_slot        (bld_rec_slot),
      .bld_rec             (bld_rec),
      .bld_we              (bld_we),
      .bld_slot            (bld_slot),
      .bld_row             (bld_row),
      .bld_block           (bld_block),
      .bld_wdata           (bld_wdata),
      .bld_shift_we        (bld_shift_we),
      .bld_shift_row       (bld_shift_row),
      .bld_shift           (bld_shift),
      .bld_ns_set          (bld_ns_set),
      .bld_done            (bld_done),
      .bld_abandon         (bld_abandon),
      .jr_we               (jr_we),
      .jr_slot             (jr_slot),
      .jr_layer            (jr_layer),
      .jr_data             (jr_data),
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

  hmd_recip u_recip (
      .clk            (clk),
      .rst_n          (rst_n),
      .chol_req_valid (chol_req_valid),
      .chol_req_ready (chol_req_ready),
      .chol_req_value (chol_req_value),
      .chol_req_tag   (chol_req_tag),
      .demap_req_valid(1'b0),
      .demap_req_ready(demap_req_ready),
      .demap_req_value(32'd0),
      .demap_req_tag  (8'd0),
      .chol_rsp_valid (chol_rsp_valid),
      .demap_rsp_valid(demap_rsp_valid),
      .rsp_tag        (rsp_tag),
      .rsp_exp        (rsp_exp),
      .rsp_recip      (rsp_recip),
      .rsp_isqrt      (rsp_isqrt),
      .rsp_zero       (rsp_zero)
  );

  hmd_wbuf #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_wbuf (
      .clk                (clk),
      .rst_n              (rst_n),
      .kill               (kill),
      .bld_claim          (bld_claim),
      .bld_slot_free      (bld_slot_free),
      .bld_claim_slot     (bld_claim_slot),
      .bld_rec_we         (bld_rec_we),
      .bld_rec_slot       (bld_rec_slot),
      .bld_rec            (bld_rec),
      .bld_we             (bld_we),
      .bld_slot           (bld_slot),
      .bld_row            (bld_row),
      .bld_block          (bld_block),
      .bld_wdata          (bld_wdata),
      .bld_shift_we       (bld_shift_we),
      .bld_shift_row      (bld_shift_row),
      .bld_shift          (bld_shift),
      .bld_ns_set         (bld_ns_set),
      .bld_done           (bld_done),
      .bld_abandon        (bld_abandon),
      .jr_we              (jr_we),
      .jr_slot            (jr_slot),
      .jr_layer           (jr_layer),
      .jr_data            (jr_data),
      .prm_we             (prm_we),
      .prm_slot           (prm_slot),
      .prm_layer          (prm_layer),
      .prm_data           (prm_data),
      .prm_done           (prm_done),
      .app_valid          (app_valid),
      .app_slot           (app_slot),
      .app_rec            (app_rec),
      .app_take           (app_take),
      .app_rd_slot        (app_rd_slot),
      .app_rd_block       (app_rd_block),
      .app_rd_coef        (app_rd_coef),
      .app_shift_vec      (app_shift_vec),
      .app_prm_vec        (app_prm_vec),
      .app_jr_vec         (app_jr_vec),
      .app_kb_rows        (app_kb_rows),
      .app_release        (app_release),
      .app_release_slot   (app_release_slot),
      .app_remaining      (16'd0),
      .out_backlog        (16'd0),
      .queued_apply_cycles(queued_apply_cycles),
      .queued_tail_cycles (queued_tail_cycles)
  );

  assign bld_write = bld_we;

  // Outputs the testbench does not look at
  wire unused_top;

  assign unused_top = &{1'b0, gram_group_drop, gram_drop_ctx, demap_rsp_valid, demap_req_ready, app_prm_vec,
                        app_kb_rows, queued_apply_cycles, queued_tail_cycles};

endmodule
