// Hamadan-MIMO top level

`include "hmd_defs.vh"

module hmd_top #(
    parameter NUM_ANT    = 64,
    parameter NUM_LAYERS = 16
) (
    input  wire                       clk,
    input  wire                       rst_n,

    // Registers
    input  wire [               11:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [               31:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [                1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [               11:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [               31:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    output wire                       irq,

    // Channel estimates
    input  wire                       s_axis_ce_tvalid,
    output wire                       s_axis_ce_tready,
    input  wire [  `HMD_BEAT_W-1:0]   s_axis_ce_tdata,
    input  wire [   `HMD_UIN_W-1:0]   s_axis_ce_tuser,
    input  wire                       s_axis_ce_tlast,

    // Uplink antenna samples
    input  wire                       s_axis_rx_tvalid,
    output wire                       s_axis_rx_tready,
    input  wire [  `HMD_BEAT_W-1:0]   s_axis_rx_tdata,
    input  wire [   `HMD_UIN_W-1:0]   s_axis_rx_tuser,
    input  wire                       s_axis_rx_tlast,

    // Downlink layer symbols
    input  wire                       s_axis_sym_tvalid,
    output wire                       s_axis_sym_tready,
    input  wire [  `HMD_BEAT_W-1:0]   s_axis_sym_tdata,
    input  wire [   `HMD_UIN_W-1:0]   s_axis_sym_tuser,
    input  wire                       s_axis_sym_tlast,

    // Downlink precoded samples
    output wire                       m_axis_tx_tvalid,
    input  wire                       m_axis_tx_tready,
    output wire [  `HMD_BEAT_W-1:0]   m_axis_tx_tdata,
    output wire [  `HMD_KEEP_W-1:0]   m_axis_tx_tkeep,
    output wire [  `HMD_UOUT_W-1:0]   m_axis_tx_tuser,
    output wire                       m_axis_tx_tlast,

    // LLRs or equalized symbols
    output wire                       m_axis_llr_tvalid,
    input  wire                       m_axis_llr_tready,
    output wire [  `HMD_BEAT_W-1:0]   m_axis_llr_tdata,
    output wire [  `HMD_KEEP_W-1:0]   m_axis_llr_tkeep,
    output wire [  `HMD_UOUT_W-1:0]   m_axis_llr_tuser,
    output wire                       m_axis_llr_tlast
);

  localparam NUM_CTX = `HMD_NUM_CTX;
  localparam CTX_W = `HMD_CTX_W;
  localparam TAG_W = `HMD_U_TAG_W;
  localparam ST_W = `HMD_U_STATUS_W;
  localparam UPPER = NUM_LAYERS * (NUM_LAYERS + 1) / 2;
  localparam ARR_A_W = 8 * 16 * 2 * `HMD_CHOL_W;
  localparam ARR_B_W = 8 * 16 * 2 * `HMD_WORK_W;
  localparam ARR_SUM_W = 8 * 2 * 48;
  localparam KB_ROWS = (NUM_LAYERS < `HMD_KB_MAX_LAYERS) ? NUM_LAYERS : `HMD_KB_MAX_LAYERS;
  localparam WR_DATA_W = `HMD_WR_DATA_W(NUM_ANT, NUM_LAYERS);
  localparam WR_SHIFT_W = `HMD_WR_SHIFT_W(NUM_ANT);

  // Output beats that apply may reserve ahead of the ports
  localparam OUT_DEPTH = `HMD_OUT_DEPTH;

  // Registers to sequencer
  wire                              ctrl_enable;
  wire                              queue_head_valid;
  wire [           `HMD_DESC_W-1:0] queue_head_desc;
  wire                              queue_head_dead;
  wire                              queue_pop;
  wire                              abort_valid;
  wire [                 TAG_W-1:0] abort_tag;
  wire [     `HMD_QUEUE_DEPTH-1:0] queue_valid;
  wire [`HMD_QUEUE_DEPTH*TAG_W-1:0] queue_tag;
  wire [     `HMD_QUEUE_DEPTH-1:0] queue_dir;
  wire [                       2:0] win_open;
  wire [                 3*TAG_W-1:0] win_tag;
  wire [                       2:0] win_close;

  // Completion records
  wire                              cmp_valid;
  wire [                 TAG_W-1:0] cmp_tag;
  wire [                  ST_W-1:0] cmp_status;
  wire                              cmp_dir;
  wire [                      31:0] cmp_cycles;
  wire [                      31:0] cmp_sat;
  wire [                      15:0] cmp_ns_groups;
  wire [                      15:0] cmp_groups;
  wire [                      15:0] cmp_port_errors;
  wire [                      15:0] cmp_stray;

  // Jobs, banks and contexts
  wire                              admit_valid;
  wire [                 CTX_W-1:0] admit_ctx;
  wire [           `HMD_DESC_W-1:0] bank0_desc;
  wire [           `HMD_DESC_W-1:0] bank1_desc;
  wire [        `HMD_NUM_BANKS-1:0] bank_busy;
  wire [               NUM_CTX-1:0] ctx_valid;
  wire [         NUM_CTX*TAG_W-1:0] ctx_tag;
  wire [               NUM_CTX-1:0] ctx_dir;
  wire [          NUM_CTX*ST_W-1:0] ctx_status;
  wire [               NUM_CTX-1:0] kill;
  wire [               NUM_CTX-1:0] bld_busy_ctx;
  wire [               NUM_CTX-1:0] out_busy_ctx;

  // Port heads
  wire                              ce_job_valid;
  wire [                 CTX_W-1:0] ce_job_ctx;
  wire                              ce_job_bank;
  wire                              ce_job_done;
  wire [                 CTX_W-1:0] ce_job_done_ctx;
  wire                              rx_job_valid;
  wire [                 CTX_W-1:0] rx_job_ctx;
  wire                              rx_job_bank;
  wire                              rx_job_done;
  wire [                 CTX_W-1:0] rx_job_done_ctx;
  wire                              sym_job_valid;
  wire [                 CTX_W-1:0] sym_job_ctx;
  wire                              sym_job_bank;
  wire                              sym_job_done;
  wire [                 CTX_W-1:0] sym_job_done_ctx;

  // Port errors and stray beats
  wire                              ce_err_valid;
  wire [                 CTX_W-1:0] ce_err_ctx;
  wire [                  ST_W-1:0] ce_err_status;
  wire                              rx_err_valid;
  wire [                 CTX_W-1:0] rx_err_ctx;
  wire [                  ST_W-1:0] rx_err_status;
  wire                              sym_err_valid;
  wire [                 CTX_W-1:0] sym_err_ctx;
  wire [                  ST_W-1:0] sym_err_status;
  wire                              ce_stray;
  wire [                 CTX_W-1:0] ce_stray_ctx;
  wire                              ce_stray_ctx_valid;
  wire                              rx_stray;
  wire [                 CTX_W-1:0] rx_stray_ctx;
  wire                              rx_stray_ctx_valid;
  wire                              sym_stray;
  wire [                 CTX_W-1:0] sym_stray_ctx;
  wire                              sym_stray_ctx_valid;

  // Output order and end of job
  wire                              llr_head_valid;
  wire [                 CTX_W-1:0] llr_head_ctx;
  wire                              tx_head_valid;
  wire [                 CTX_W-1:0] tx_head_ctx;
  wire                              eoj_formed;
  wire [                 CTX_W-1:0] eoj_formed_ctx;
  wire                              eoj_sent;
  wire [                 CTX_W-1:0] eoj_ctx;
  wire                              sat_valid;
  wire [                 CTX_W-1:0] sat_ctx;
  wire [                       7:0] sat_count;
  wire                              ns_group;
  wire [                 CTX_W-1:0] ns_ctx;
  wire                              group_out;
  wire [                 CTX_W-1:0] group_out_ctx;

  // Channel estimates to the Gram array
  wire                              ce_valid;
  wire                              ce_ready;
  wire [           `HMD_BEAT_W-1:0] ce_data;
  wire [            `HMD_TOK_W-1:0] ce_tok;
  wire [                       1:0] ce_block;
  wire [                       3:0] ce_layer;
  wire                              ce_last;

  // Samples to apply
  wire                              samp_valid;
  wire                              samp_ready;
  wire [           `HMD_BEAT_W-1:0] samp_data;
  wire [                 CTX_W-1:0] samp_ctx;
  wire [       `HMD_U_GROUP_W-1:0] samp_group;
  wire [      `HMD_U_SYMBOL_W-1:0] samp_symbol;
  wire [                       1:0] samp_block;
  wire                              samp_re_last;
  wire                              samp_group_last;
  wire                              samp_job_last;

  // Group progress, observed by the bound top-level checker
  wire                              ce_group_done;
  wire [                 CTX_W-1:0] ce_group_ctx;
  wire                              gram_group_drop;
  wire [                 CTX_W-1:0] gram_drop_ctx;
  wire                              bld_group_done;
  wire [                 CTX_W-1:0] bld_group_ctx;
  wire                              bld_group_last;
  wire                              app_group_done;
  wire [                 CTX_W-1:0] app_group_ctx;

  // Admission limit inputs
  wire [                      15:0] queued_apply_cycles;
  wire [                      15:0] queued_tail_cycles;
  wire [                      15:0] build_pending_cycles;
  wire [                      15:0] build_short_cycles;
  wire                              gram_idle;

  // Matrix array
  wire                              arr_op_valid;
  wire                              arr_op_conj_a;
  wire [               ARR_A_W-1:0] arr_op_a;
  wire [               ARR_B_W-1:0] arr_op_b;
  wire [                       7:0] arr_op_tag;
  wire                              arr_res_valid;
  wire [                       7:0] arr_res_tag;
  wire [             ARR_SUM_W-1:0] arr_res_sum;

  // Channel-estimate buffer reads
  wire                              ceb_rd_en;
  wire                              ceb_rd_slot;
  wire [                       1:0] ceb_rd_block;
  wire [                       3:0] ceb_rd_layer;
  wire [           `HMD_BEAT_W-1:0] ceb_rd_data;
  wire                              ceb_release;

  // Gram hand-over
  wire                              gh_valid;
  wire                              gh_take;
  wire [     UPPER*2*`HMD_CHOL_W-1:0] gh_a;
  wire signed [   `HMD_BFP_EXP_W-1:0] gh_f;
  wire [            `HMD_TOK_W-1:0] gh_tok;
  wire                              gh_ce_slot;
  wire [               NUM_CTX-1:0] gram_busy_ctx;
  wire [               NUM_CTX-1:0] chol_busy_ctx;
  wire [               NUM_CTX-1:0] prm_busy_ctx;

  // Reciprocal unit
  wire                              chol_req_valid;
  wire                              chol_req_ready;
  wire [         `HMD_RCP_IN_W-1:0] chol_req_value;
  wire [        `HMD_RCP_TAG_W-1:0] chol_req_tag;
  wire                              demap_req_valid;
  wire                              demap_req_ready;
  wire [         `HMD_RCP_IN_W-1:0] demap_req_value;
  wire [        `HMD_RCP_TAG_W-1:0] demap_req_tag;
  wire                              chol_rsp_valid;
  wire                              demap_rsp_valid;
  wire [        `HMD_RCP_TAG_W-1:0] rsp_tag;
  wire [        `HMD_RCP_EXP_W-1:0] rsp_exp;
  wire [       `HMD_RCP_MANT_W-1:0] rsp_recip;
  wire [       `HMD_RCP_MANT_W-1:0] rsp_isqrt;
  wire                              rsp_zero;

  // W slot writes
  wire                              bld_claim;
  wire                              bld_slot_free;
  wire                              bld_claim_slot;
  wire                              bld_rec_we;
  wire                              bld_rec_slot;
  wire [            `HMD_REC_W-1:0] bld_rec;
  wire                              bld_we;
  wire                              bld_slot;
  wire [                       3:0] bld_row;
  wire [           `HMD_WBLK_W-1:0] bld_block;
  wire [             WR_DATA_W-1:0] bld_wdata;
  wire                              bld_shift_we;
  wire [                       5:0] bld_shift_row;
  wire [            WR_SHIFT_W-1:0] bld_shift;
  wire                              bld_ns_set;
  wire                              bld_done;
  wire                              bld_abandon;
  wire                              jr_we;
  wire                              jr_slot;
  wire [                       3:0] jr_layer;
  wire [             `HMD_JR_W-1:0] jr_data;

  // Parameter step
  wire                              prm_req_valid;
  wire                              prm_req_ready;
  wire                              prm_req_slot;
  wire [                       3:0] prm_req_layer;
  wire [                      31:0] prm_req_dd;
  wire                              prm_req_last;
  wire signed [                4:0] prm_req_f;
  wire [                      31:0] prm_req_reg;
  wire [                      15:0] prm_req_llrs;
  wire [                 CTX_W-1:0] prm_req_ctx;
  wire                              prm_we;
  wire                              prm_slot;
  wire [                       3:0] prm_layer;
  wire [            `HMD_PRM_W-1:0] prm_data;
  wire                              prm_done;

  // W slot reads
  wire                              app_valid;
  wire                              app_slot;
  wire [            `HMD_REC_W-1:0] app_rec;
  wire                              app_take;
  wire                              app_rd_slot;
  wire [          `HMD_WBLK_W-1:0] app_rd_block;
  wire [NUM_LAYERS*`HMD_BEAT_W-1:0] app_rd_coef;
  wire [`HMD_MAX_ANT*`HMD_SHIFT_W-1:0] app_shift_vec;
  wire [`HMD_MAX_LAYERS*`HMD_PRM_W-1:0] app_prm_vec;
  wire [`HMD_MAX_LAYERS*`HMD_JR_W-1:0] app_jr_vec;
  wire                              app_release;
  wire                              app_release_slot;
  wire [                      15:0] app_remaining;
  wire [                      15:0] out_backlog;
  wire [KB_ROWS*`HMD_KB_ROW_W-1:0] app_kb_rows;

  // Apply to demap
  wire                              out_credit;
  wire                              kb_credit;
  wire                              out_elem_done;
  wire [                 CTX_W-1:0] out_elem_ctx;
  wire                              out_elem_entry;
  wire                              xa_valid;
  wire                              xa_tx;
  wire [           `HMD_BEAT_W-1:0] xa_data;
  wire [                       5:0] xa_sat;
  wire                              xa_entry;
  wire [      `HMD_U_SYMBOL_W-1:0] xa_symbol;
  wire                              xa_elem_last;
  wire                              xa_group_last;
  wire                              xa_job_last;
  wire                              xa_kbest;
  wire                              grp_load;
  wire                              grp_entry;
  wire [            `HMD_REC_W-1:0] grp_rec;
  wire [          NUM_LAYERS*4-1:0] grp_len;
  wire [                       7:0] grp_bytes;

  // Demap to egress
  wire                              beat_valid;
  wire                              beat_tx;
  wire [           `HMD_BEAT_W-1:0] beat_data;
  wire [                       6:0] beat_bytes;
  wire [                 CTX_W-1:0] beat_ctx;
  wire                              beat_entry;
  wire [                 TAG_W-1:0] beat_tag;
  wire [       `HMD_U_GROUP_W-1:0] beat_group;
  wire [      `HMD_U_SYMBOL_W-1:0] beat_symbol;
  wire                              beat_ns;
  wire                              beat_elem_last;
  wire                              beat_group_last;
  wire                              beat_job_last;
  wire [                       7:0] beat_sat;

  // Search to egress
  wire                              kb_rec_ready;
  wire                              kb_rec_ready_slot;
  wire                              kb_beat_valid;
  wire [           `HMD_BEAT_W-1:0] kb_beat_data;
  wire [                       6:0] kb_beat_bytes;
  wire [                 CTX_W-1:0] kb_beat_ctx;
  wire                              kb_beat_entry;
  wire [                 TAG_W-1:0] kb_beat_tag;
  wire [       `HMD_U_GROUP_W-1:0] kb_beat_group;
  wire [      `HMD_U_SYMBOL_W-1:0] kb_beat_symbol;
  wire                              kb_beat_ns;
  wire                              kb_beat_group_last;
  wire                              kb_beat_job_last;
  wire [                       7:0] kb_beat_sat;

  assign bld_busy_ctx = gram_busy_ctx | chol_busy_ctx | prm_busy_ctx;

  assign gram_idle = ~|gram_busy_ctx;

  // Control
  hmd_regs #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .irq             (irq),
      .ctrl_enable     (ctrl_enable),
      .queue_head_valid(queue_head_valid),
      .queue_head_desc (queue_head_desc),
      .queue_head_dead (queue_head_dead),
      .queue_pop       (queue_pop),
      .abort_valid     (abort_valid),
      .abort_tag       (abort_tag),
      .ctx_valid       (ctx_valid),
      .ctx_tag         (ctx_tag),
      .bank_busy       (bank_busy),
      .queue_valid     (queue_valid),
      .queue_tag       (queue_tag),
      .queue_dir       (queue_dir),
      .win_open        (win_open),
      .win_tag         (win_tag),
      .win_close       (win_close),
      .cmp_valid       (cmp_valid),
      .cmp_tag         (cmp_tag),
      .cmp_status      (cmp_status),
      .cmp_dir         (cmp_dir),
      .cmp_cycles      (cmp_cycles),
      .cmp_sat         (cmp_sat),
      .cmp_ns_groups   (cmp_ns_groups),
      .cmp_groups      (cmp_groups),
      .cmp_port_errors (cmp_port_errors),
      .cmp_stray       (cmp_stray)
  );

  hmd_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_enable     (ctrl_enable),
      .queue_head_valid(queue_head_valid),
      .queue_head_desc (queue_head_desc),
      .queue_head_dead (queue_head_dead),
      .queue_pop       (queue_pop),
      .abort_valid     (abort_valid),
      .abort_tag       (abort_tag),
      .admit_valid     (admit_valid),
      .admit_ctx       (admit_ctx),
      .bank0_desc      (bank0_desc),
      .bank1_desc      (bank1_desc),
      .bank_busy       (bank_busy),
      .ctx_valid       (ctx_valid),
      .ctx_tag         (ctx_tag),
      .ctx_dir         (ctx_dir),
      .ctx_status      (ctx_status),
      .kill            (kill),
      .ce_job_valid    (ce_job_valid),
      .ce_job_ctx      (ce_job_ctx),
      .ce_job_bank     (ce_job_bank),
      .ce_job_done     (ce_job_done),
      .rx_job_valid    (rx_job_valid),
      .rx_job_ctx      (rx_job_ctx),
      .rx_job_bank     (rx_job_bank),
      .rx_job_done     (rx_job_done),
      .sym_job_valid   (sym_job_valid),
      .sym_job_ctx     (sym_job_ctx),
      .sym_job_bank    (sym_job_bank),
      .sym_job_done    (sym_job_done),
      .ce_err_valid    (ce_err_valid),
      .ce_err_ctx      (ce_err_ctx),
      .ce_err_status   (ce_err_status),
      .rx_err_valid    (rx_err_valid),
      .rx_err_ctx      (rx_err_ctx),
      .rx_err_status   (rx_err_status),
      .sym_err_valid   (sym_err_valid),
      .sym_err_ctx     (sym_err_ctx),
      .sym_err_status  (sym_err_status),
      .bld_busy_ctx    (bld_busy_ctx),
      .out_busy_ctx    (out_busy_ctx),
      .llr_head_valid  (llr_head_valid),
      .llr_head_ctx    (llr_head_ctx),
      .tx_head_valid   (tx_head_valid),
      .tx_head_ctx     (tx_head_ctx),
      .eoj_formed      (eoj_formed),
      .eoj_formed_ctx  (eoj_formed_ctx),
      .eoj_sent        (eoj_sent),
      .eoj_ctx         (eoj_ctx)
  );

  hmd_stats u_stats (
      .clk                (clk),
      .rst_n              (rst_n),
      .admit_valid        (admit_valid),
      .admit_ctx          (admit_ctx),
      .sat_valid          (sat_valid),
      .sat_ctx            (sat_ctx),
      .sat_count          (sat_count),
      .ns_group           (ns_group),
      .ns_ctx             (ns_ctx),
      .group_out          (group_out),
      .group_out_ctx      (group_out_ctx),
      .ce_err_valid       (ce_err_valid),
      .ce_err_ctx         (ce_err_ctx),
      .rx_err_valid       (rx_err_valid),
      .rx_err_ctx         (rx_err_ctx),
      .sym_err_valid      (sym_err_valid),
      .sym_err_ctx        (sym_err_ctx),
      .ce_stray           (ce_stray),
      .ce_stray_ctx       (ce_stray_ctx),
      .ce_stray_ctx_valid (ce_stray_ctx_valid),
      .rx_stray           (rx_stray),
      .rx_stray_ctx       (rx_stray_ctx),
      .rx_stray_ctx_valid (rx_stray_ctx_valid),
      .sym_stray          (sym_stray),
      .sym_stray_ctx      (sym_stray_ctx),
      .sym_stray_ctx_valid(sym_stray_ctx_valid),
      .eoj_sent           (eoj_sent),
      .eoj_ctx            (eoj_ctx),
      .ctx_tag            (ctx_tag),
      .ctx_status         (ctx_status),
      .ctx_dir            (ctx_dir),
      .cmp_valid          (cmp_valid),
      .cmp_tag            (cmp_tag),
      .cmp_status         (cmp_status),
      .cmp_dir            (cmp_dir),
      .cmp_cycles         (cmp_cycles),
      .cmp_sat            (cmp_sat),
      .cmp_ns_groups      (cmp_ns_groups),
      .cmp_groups         (cmp_groups),
      .cmp_port_errors    (cmp_port_errors),
      .cmp_stray          (cmp_stray)
  );

  // Input ports
  hmd_ingest #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_ingest (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_ce_tvalid    (s_axis_ce_tvalid),
      .s_axis_ce_tready    (s_axis_ce_tready),
      .s_axis_ce_tdata     (s_axis_ce_tdata),
      .s_axis_ce_tuser     (s_axis_ce_tuser),
      .s_axis_ce_tlast     (s_axis_ce_tlast),
      .s_axis_rx_tvalid    (s_axis_rx_tvalid),
      .s_axis_rx_tready    (s_axis_rx_tready),
      .s_axis_rx_tdata     (s_axis_rx_tdata),
      .s_axis_rx_tuser     (s_axis_rx_tuser),
      .s_axis_rx_tlast     (s_axis_rx_tlast),
      .s_axis_sym_tvalid   (s_axis_sym_tvalid),
      .s_axis_sym_tready   (s_axis_sym_tready),
      .s_axis_sym_tdata    (s_axis_sym_tdata),
      .s_axis_sym_tuser    (s_axis_sym_tuser),
      .s_axis_sym_tlast    (s_axis_sym_tlast),
      .m_ce_valid          (ce_valid),
      .m_ce_ready          (ce_ready),
      .m_ce_data           (ce_data),
      .m_ce_tok            (ce_tok),
      .m_ce_block          (ce_block),
      .m_ce_layer          (ce_layer),
      .m_ce_last           (ce_last),
      .m_samp_valid        (samp_valid),
      .m_samp_ready        (samp_ready),
      .m_samp_data         (samp_data),
      .m_samp_ctx          (samp_ctx),
      .m_samp_group        (samp_group),
      .m_samp_symbol       (samp_symbol),
      .m_samp_block        (samp_block),
      .m_samp_re_last      (samp_re_last),
      .m_samp_group_last   (samp_group_last),
      .m_samp_job_last     (samp_job_last),
      .ce_job_valid        (ce_job_valid),
      .ce_job_ctx          (ce_job_ctx),
      .ce_job_bank         (ce_job_bank),
      .ce_job_done         (ce_job_done),
      .ce_job_done_ctx     (ce_job_done_ctx),
      .rx_job_valid        (rx_job_valid),
      .rx_job_ctx          (rx_job_ctx),
      .rx_job_bank         (rx_job_bank),
      .rx_job_done         (rx_job_done),
      .rx_job_done_ctx     (rx_job_done_ctx),
      .sym_job_valid       (sym_job_valid),
      .sym_job_ctx         (sym_job_ctx),
      .sym_job_bank        (sym_job_bank),
      .sym_job_done        (sym_job_done),
      .sym_job_done_ctx    (sym_job_done_ctx),
      .bank0_desc          (bank0_desc),
      .bank1_desc          (bank1_desc),
      .kill                (kill),
      .ctx_valid           (ctx_valid),
      .ctx_tag             (ctx_tag),
      .ctx_dir             (ctx_dir),
      .queue_valid         (queue_valid),
      .queue_tag           (queue_tag),
      .queue_dir           (queue_dir),
      .ce_err_valid        (ce_err_valid),
      .ce_err_ctx          (ce_err_ctx),
      .ce_err_status       (ce_err_status),
      .rx_err_valid        (rx_err_valid),
      .rx_err_ctx          (rx_err_ctx),
      .rx_err_status       (rx_err_status),
      .sym_err_valid       (sym_err_valid),
      .sym_err_ctx         (sym_err_ctx),
      .sym_err_status      (sym_err_status),
      .ce_stray            (ce_stray),
      .ce_stray_ctx        (ce_stray_ctx),
      .ce_stray_ctx_valid  (ce_stray_ctx_valid),
      .rx_stray            (rx_stray),
      .rx_stray_ctx        (rx_stray_ctx),
      .rx_stray_ctx_valid  (rx_stray_ctx_valid),
      .sym_stray           (sym_stray),
      .sym_stray_ctx       (sym_stray_ctx),
      .sym_stray_ctx_valid (sym_stray_ctx_valid),
      .win_open            (win_open),
      .win_tag             (win_tag),
      .win_close           (win_close),
      .queued_apply_cycles (queued_apply_cycles),
      .queued_tail_cycles  (queued_tail_cycles),
      .build_pending_cycles(build_pending_cycles),
      .build_short_cycles  (build_short_cycles),
      .gram_idle           (gram_idle),
      .ce_group_done       (ce_group_done),
      .ce_group_ctx        (ce_group_ctx)
  );

  // Weight build
  hmd_gram #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_gram (
      .clk          (clk),
      .rst_n        (rst_n),
      .kill         (kill),
      .bank0_desc   (bank0_desc),
      .bank1_desc   (bank1_desc),
      .s_ce_valid   (ce_valid),
      .s_ce_ready   (ce_ready),
      .s_ce_data    (ce_data),
      .s_ce_tok     (ce_tok),
      .s_ce_block   (ce_block),
      .s_ce_layer   (ce_layer),
      .s_ce_last    (ce_last),
      .arr_op_valid (arr_op_valid),
      .arr_op_conj_a(arr_op_conj_a),
      .arr_op_a     (arr_op_a),
      .arr_op_b     (arr_op_b),
      .arr_op_tag   (arr_op_tag),
      .arr_res_valid(arr_res_valid),
      .arr_res_tag  (arr_res_tag),
      .arr_res_sum  (arr_res_sum),
      .ceb_rd_en    (ceb_rd_en),
      .ceb_rd_slot  (ceb_rd_slot),
      .ceb_rd_block (ceb_rd_block),
      .ceb_rd_layer (ceb_rd_layer),
      .ceb_rd_data  (ceb_rd_data),
      .ceb_release  (ceb_release),
      .gh_valid     (gh_valid),
      .gh_take      (gh_take),
      .gh_a         (gh_a),
      .gh_f         (gh_f),
      .gh_tok       (gh_tok),
      .gh_ce_slot   (gh_ce_slot),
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
      .demap_req_valid(demap_req_valid),
      .demap_req_ready(demap_req_ready),
      .demap_req_value(demap_req_value),
      .demap_req_tag  (demap_req_tag),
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
      .app_release        (app_release),
      .app_release_slot   (app_release_slot),
      .app_remaining      (app_remaining),
      .out_backlog        (out_backlog),
      .app_kb_rows        (app_kb_rows),
      .queued_apply_cycles(queued_apply_cycles),
      .queued_tail_cycles (queued_tail_cycles)
  );

  // Apply and output
  hmd_apply #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS),
      .OUT_DEPTH (OUT_DEPTH)
  ) u_apply (
      .clk              (clk),
      .rst_n            (rst_n),
      .kill             (kill),
      .app_valid        (app_valid),
      .app_slot         (app_slot),
      .app_rec          (app_rec),
      .app_take         (app_take),
      .app_rd_slot      (app_rd_slot),
      .app_rd_block     (app_rd_block),
      .app_rd_coef      (app_rd_coef),
      .app_shift_vec    (app_shift_vec),
      .app_jr_vec       (app_jr_vec),
      .app_release      (app_release),
      .app_release_slot (app_release_slot),
      .app_remaining    (app_remaining),
      .out_backlog      (out_backlog),
      .s_samp_valid     (samp_valid),
      .s_samp_ready     (samp_ready),
      .s_samp_data      (samp_data),
      .s_samp_ctx       (samp_ctx),
      .s_samp_group     (samp_group),
      .s_samp_symbol    (samp_symbol),
      .s_samp_block     (samp_block),
      .s_samp_re_last   (samp_re_last),
      .s_samp_group_last(samp_group_last),
      .s_samp_job_last  (samp_job_last),
      .app_group_done   (app_group_done),
      .app_group_ctx    (app_group_ctx),
      .out_busy_ctx     (out_busy_ctx),
      .out_credit       (out_credit),
      .out_elem_done    (out_elem_done),
      .out_elem_ctx     (out_elem_ctx),
      .out_elem_entry   (out_elem_entry),
      .kb_rec_ready     (kb_rec_ready),
      .kb_rec_ready_slot(kb_rec_ready_slot),
      .kb_credit        (kb_credit),
      .m_xa_valid       (xa_valid),
      .m_xa_tx          (xa_tx),
      .m_xa_data        (xa_data),
      .m_xa_sat         (xa_sat),
      .m_xa_entry       (xa_entry),
      .m_xa_symbol      (xa_symbol),
      .m_xa_elem_last   (xa_elem_last),
      .m_xa_group_last  (xa_group_last),
      .m_xa_job_last    (xa_job_last),
      .m_xa_kbest       (xa_kbest),
      .m_grp_load       (grp_load),
      .m_grp_entry      (grp_entry),
      .m_grp_rec        (grp_rec),
      .m_grp_len        (grp_len),
      .m_grp_bytes      (grp_bytes)
  );

  hmd_demap #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_demap (
      .clk              (clk),
      .rst_n            (rst_n),
      .kill             (kill),
      .prm_req_valid    (prm_req_valid),
      .prm_req_ready    (prm_req_ready),
      .prm_req_slot     (prm_req_slot),
      .prm_req_layer    (prm_req_layer),
      .prm_req_dd       (prm_req_dd),
      .prm_req_last     (prm_req_last),
      .prm_req_f        (prm_req_f),
      .prm_req_reg      (prm_req_reg),
      .prm_req_ctx      (prm_req_ctx),
      .prm_req_llrs     (prm_req_llrs),
      .chol_req_valid   (chol_req_valid),
      .demap_req_valid  (demap_req_valid),
      .demap_req_ready  (demap_req_ready),
      .demap_req_value  (demap_req_value),
      .demap_req_tag    (demap_req_tag),
      .demap_rsp_valid  (demap_rsp_valid),
      .rsp_tag          (rsp_tag),
      .rsp_exp          (rsp_exp),
      .rsp_recip        (rsp_recip),
      .prm_we           (prm_we),
      .prm_slot         (prm_slot),
      .prm_layer        (prm_layer),
      .prm_data         (prm_data),
      .prm_done         (prm_done),
      .prm_busy_ctx     (prm_busy_ctx),
      .s_xa_valid       (xa_valid && !xa_kbest),
      .s_xa_tx          (xa_tx),
      .s_xa_data        (xa_data),
      .s_xa_sat         (xa_sat),
      .s_xa_entry       (xa_entry),
      .s_xa_symbol      (xa_symbol),
      .s_xa_elem_last   (xa_elem_last),
      .s_xa_group_last  (xa_group_last),
      .s_xa_job_last    (xa_job_last),
      .s_grp_load       (grp_load),
      .s_grp_entry      (grp_entry),
      .s_grp_rec        (grp_rec),
      .s_grp_prm        (app_prm_vec),
      .s_grp_len        (grp_len),
      .s_grp_bytes      (grp_bytes),
      .m_beat_valid     (beat_valid),
      .m_beat_tx        (beat_tx),
      .m_beat_data      (beat_data),
      .m_beat_bytes     (beat_bytes),
      .m_beat_ctx       (beat_ctx),
      .m_beat_entry     (beat_entry),
      .m_beat_tag       (beat_tag),
      .m_beat_group     (beat_group),
      .m_beat_symbol    (beat_symbol),
      .m_beat_ns        (beat_ns),
      .m_beat_elem_last (beat_elem_last),
      .m_beat_group_last(beat_group_last),
      .m_beat_job_last  (beat_job_last),
      .m_beat_sat       (beat_sat)
  );

  // The search takes the K-best elements, which the demapper ignores
  hmd_kbest #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_kbest (
      .clk              (clk),
      .rst_n            (rst_n),
      .rec_offer_valid  (app_valid),
      .rec_offer_slot   (app_slot),
      .rec_offer_rec    (app_rec),
      .rec_offer_rows   (app_kb_rows),
      .rec_ready        (kb_rec_ready),
      .rec_ready_slot   (kb_rec_ready_slot),
      .rec_take         (app_take && app_valid),
      .s_elem_valid     (xa_valid && xa_kbest),
      .s_elem_entry     (xa_entry),
      .s_elem_data      (xa_data),
      .s_elem_symbol    (xa_symbol),
      .s_elem_group_last(xa_group_last),
      .s_elem_job_last  (xa_job_last),
      .m_beat_valid     (kb_beat_valid),
      .m_beat_data      (kb_beat_data),
      .m_beat_bytes     (kb_beat_bytes),
      .m_beat_ctx       (kb_beat_ctx),
      .m_beat_entry     (kb_beat_entry),
      .m_beat_tag       (kb_beat_tag),
      .m_beat_group     (kb_beat_group),
      .m_beat_symbol    (kb_beat_symbol),
      .m_beat_ns        (kb_beat_ns),
      .m_beat_group_last(kb_beat_group_last),
      .m_beat_job_last  (kb_beat_job_last),
      .m_beat_sat       (kb_beat_sat)
  );

  hmd_egress #(
      .DEPTH(OUT_DEPTH)
  ) u_egress (
      .clk               (clk),
      .rst_n             (rst_n),
      .kill              (kill),
      .s_beat_valid      (beat_valid),
      .s_beat_tx         (beat_tx),
      .s_beat_data       (beat_data),
      .s_beat_bytes      (beat_bytes),
      .s_beat_ctx        (beat_ctx),
      .s_beat_entry      (beat_entry),
      .s_beat_tag        (beat_tag),
      .s_beat_group      (beat_group),
      .s_beat_symbol     (beat_symbol),
      .s_beat_ns         (beat_ns),
      .s_beat_elem_last  (beat_elem_last),
      .s_beat_group_last (beat_group_last),
      .s_beat_job_last   (beat_job_last),
      .s_beat_sat        (beat_sat),
      .s_kb_valid        (kb_beat_valid),
      .s_kb_data         (kb_beat_data),
      .s_kb_bytes        (kb_beat_bytes),
      .s_kb_ctx          (kb_beat_ctx),
      .s_kb_entry        (kb_beat_entry),
      .s_kb_tag          (kb_beat_tag),
      .s_kb_group        (kb_beat_group),
      .s_kb_symbol       (kb_beat_symbol),
      .s_kb_ns           (kb_beat_ns),
      .s_kb_group_last   (kb_beat_group_last),
      .s_kb_job_last     (kb_beat_job_last),
      .s_kb_sat          (kb_beat_sat),
      .s_xa_valid        (xa_valid),
      .s_xa_elem_last    (xa_elem_last),
      .s_xa_kbest        (xa_kbest),
      .out_busy_ctx      (out_busy_ctx),
      .out_credit        (out_credit),
      .kb_credit         (kb_credit),
      .out_elem_done     (out_elem_done),
      .out_elem_ctx      (out_elem_ctx),
      .out_elem_entry    (out_elem_entry),
      .m_axis_llr_tvalid (m_axis_llr_tvalid),
      .m_axis_llr_tready (m_axis_llr_tready),
      .m_axis_llr_tdata  (m_axis_llr_tdata),
      .m_axis_llr_tkeep  (m_axis_llr_tkeep),
      .m_axis_llr_tuser  (m_axis_llr_tuser),
      .m_axis_llr_tlast  (m_axis_llr_tlast),
      .m_axis_tx_tvalid  (m_axis_tx_tvalid),
      .m_axis_tx_tready  (m_axis_tx_tready),
      .m_axis_tx_tdata   (m_axis_tx_tdata),
      .m_axis_tx_tkeep   (m_axis_tx_tkeep),
      .m_axis_tx_tuser   (m_axis_tx_tuser),
      .m_axis_tx_tlast   (m_axis_tx_tlast),
      .llr_head_valid    (llr_head_valid),
      .llr_head_ctx      (llr_head_ctx),
      .tx_head_valid     (tx_head_valid),
      .tx_head_ctx       (tx_head_ctx),
      .ctx_tag           (ctx_tag),
      .ctx_status        (ctx_status),
      .eoj_formed        (eoj_formed),
      .eoj_formed_ctx    (eoj_formed_ctx),
      .eoj_sent          (eoj_sent),
      .eoj_ctx           (eoj_ctx),
      .sat_valid         (sat_valid),
      .sat_ctx           (sat_ctx),
      .sat_count         (sat_count),
      .ns_group          (ns_group),
      .ns_ctx            (ns_ctx),
      .group_out         (group_out),
      .group_out_ctx     (group_out_ctx)
  );

endmodule
