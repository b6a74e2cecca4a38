// Ingest

`include "hmd_defs.vh"

// The layer count comes with each job's descriptor, so NUM_LAYERS is taken
// only to keep the parameter list of the datapath units alike.
/* verilator lint_off UNUSEDPARAM */
module hmd_ingest #(
    parameter NUM_ANT    = 64,
    parameter NUM_LAYERS = 16
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     s_axis_ce_tvalid,
    output wire                                     s_axis_ce_tready,
    input  wire [                  `HMD_BEAT_W-1:0] s_axis_ce_tdata,
    input  wire [                   `HMD_UIN_W-1:0] s_axis_ce_tuser,
    input  wire                                     s_axis_ce_tlast,
    input  wire                                     s_axis_rx_tvalid,
    output wire                                     s_axis_rx_tready,
    input  wire [                  `HMD_BEAT_W-1:0] s_axis_rx_tdata,
    input  wire [                   `HMD_UIN_W-1:0] s_axis_rx_tuser,
    input  wire                                     s_axis_rx_tlast,
    input  wire                                     s_axis_sym_tvalid,
    output wire                                     s_axis_sym_tready,
    input  wire [                  `HMD_BEAT_W-1:0] s_axis_sym_tdata,
    input  wire [                   `HMD_UIN_W-1:0] s_axis_sym_tuser,
    input  wire                                     s_axis_sym_tlast,
    output wire                                     m_ce_valid,
    input  wire                                     m_ce_ready,
    output wire [                  `HMD_BEAT_W-1:0] m_ce_data,
    output wire [                   `HMD_TOK_W-1:0] m_ce_tok,
    output wire [                 `HMD_BLOCK_W-1:0] m_ce_block,
    output wire [                 `HMD_LAYER_W-1:0] m_ce_layer,
    output wire                                     m_ce_last,
    output wire                                     m_samp_valid,
    input  wire                                     m_samp_ready,
    output wire [                  `HMD_BEAT_W-1:0] m_samp_data,
    output wire [                   `HMD_CTX_W-1:0] m_samp_ctx,
    output wire [               `HMD_U_GROUP_W-1:0] m_samp_group,
    output wire [              `HMD_U_SYMBOL_W-1:0] m_samp_symbol,
    output wire [                 `HMD_BLOCK_W-1:0] m_samp_block,
    output wire                                     m_samp_re_last,
    output wire                                     m_samp_group_last,
    output wire                                     m_samp_job_last,
    input  wire                                     ce_job_valid,
    input  wire [                   `HMD_CTX_W-1:0] ce_job_ctx,
    input  wire                                     ce_job_bank,
    output wire                                     ce_job_done,
    output wire [                   `HMD_CTX_W-1:0] ce_job_done_ctx,
    input  wire                                     rx_job_valid,
    input  wire [                   `HMD_CTX_W-1:0] rx_job_ctx,
    input  wire                                     rx_job_bank,
    output wire                                     rx_job_done,
    output wire [                   `HMD_CTX_W-1:0] rx_job_done_ctx,
    input  wire                                     sym_job_valid,
    input  wire [                   `HMD_CTX_W-1:0] sym_job_ctx,
    input  wire                                     sym_job_bank,
    output wire                                     sym_job_done,
    output wire [                   `HMD_CTX_W-1:0] sym_job_done_ctx,
    input  wire [                  `HMD_DESC_W-1:0] bank0_desc,
    input  wire [                  `HMD_DESC_W-1:0] bank1_desc,
    input  wire [                 `HMD_NUM_CTX-1:0] kill,
    input  wire [                 `HMD_NUM_CTX-1:0] ctx_valid,
    input  wire [    `HMD_NUM_CTX*`HMD_U_TAG_W-1:0] ctx_tag,
    input  wire [                 `HMD_NUM_CTX-1:0] ctx_dir,
    input  wire [             `HMD_QUEUE_DEPTH-1:0] queue_valid,
    input  wire [`HMD_QUEUE_DEPTH*`HMD_U_TAG_W-1:0] queue_tag,
    input  wire [             `HMD_QUEUE_DEPTH-1:0] queue_dir,
    output wire                                     ce_err_valid,
    output wire [                   `HMD_CTX_W-1:0] ce_err_ctx,
    output wire [              `HMD_U_STATUS_W-1:0] ce_err_status,
    output wire                                     rx_err_valid,
    output wire [                   `HMD_CTX_W-1:0] rx_err_ctx,
    output wire [              `HMD_U_STATUS_W-1:0] rx_err_status,
    output wire                                     sym_err_valid,
    output wire [                   `HMD_CTX_W-1:0] sym_err_ctx,
    output wire [              `HMD_U_STATUS_W-1:0] sym_err_status,
    output wire                                     ce_stray,
    output wire [                   `HMD_CTX_W-1:0] ce_stray_ctx,
    output wire                                     ce_stray_ctx_valid,
    output wire                                     rx_stray,
    output wire [                   `HMD_CTX_W-1:0] rx_stray_ctx,
    output wire                                     rx_stray_ctx_valid,
    output wire                                     sym_stray,
    output wire [                   `HMD_CTX_W-1:0] sym_stray_ctx,
    output wire                                     sym_stray_ctx_valid,
    output wire [               `HMD_NUM_PORTS-1:0] win_open,
    output wire [  `HMD_NUM_PORTS*`HMD_U_TAG_W-1:0] win_tag,
    input  wire [               `HMD_NUM_PORTS-1:0] win_close,
    input  wire [                `HMD_CYCLES_W-1:0] queued_apply_cycles,
    input  wire [                `HMD_CYCLES_W-1:0] queued_tail_cycles,
    input  wire [                `HMD_CYCLES_W-1:0] build_pending_cycles,
    input  wire [                `HMD_CYCLES_W-1:0] build_short_cycles,
    input  wire                                     gram_idle,
    output wire                                     ce_group_done,
    output wire [                   `HMD_CTX_W-1:0] ce_group_ctx
);

  /* verilator lint_on UNUSEDPARAM */

  localparam BEAT_W = `HMD_BEAT_W;
  localparam LANES = `HMD_LANES;
  localparam LANE_W = BEAT_W / LANES;
  localparam TAG_W = `HMD_U_TAG_W;
  localparam GROUP_W = `HMD_U_GROUP_W;
  localparam SYMBOL_W = `HMD_U_SYMBOL_W;
  localparam CTX_W = `HMD_CTX_W;
  localparam NUM_CTX = `HMD_NUM_CTX;
  localparam BLOCK_W = `HMD_BLOCK_W;
  localparam LAYER_W = `HMD_LAYER_W;
  localparam BEATS_W = `HMD_D_LAYERS_W + `HMD_BLOCK_W;

  // Port beats
  wire                        ce_beat_valid;
  wire                        ce_beat_ready;
  wire    [       BEAT_W-1:0] ce_beat_data;
  wire    [        LANES-1:0] ce_beat_lane_en;
  wire    [        CTX_W-1:0] ce_beat_ctx;
  wire                        ce_beat_bank;
  wire    [        TAG_W-1:0] ce_beat_tag;
  wire    [      GROUP_W-1:0] ce_beat_group;
  wire    [     SYMBOL_W-1:0] ce_beat_symbol;
  wire    [      BLOCK_W-1:0] ce_beat_block;
  wire    [      LAYER_W-1:0] ce_beat_layer;
  wire                        ce_beat_re_first;
  wire                        ce_beat_re_last;
  wire                        ce_beat_group_last;
  wire                        ce_beat_first_group;
  wire                        ce_beat_last_group;
  wire                        ce_beat_job_last;
  wire                        ce_head_valid;
  wire    [        CTX_W-1:0] ce_head_ctx;
  wire                        ce_head_first;
  wire    [      NUM_CTX-1:0] ce_ended;
  wire                        ce_drop_valid;
  wire    [        CTX_W-1:0] ce_drop_ctx;
  wire                        ce_gate_open;
  wire                        ce_gate_free;
  wire                        ce_gate_ahead;
  wire                        ce_gate_cut;
  wire                        ce_gate_kbest;
  wire    [      BEATS_W-1:0] ce_gate_beats;
  wire                        ce_gate_known;

  wire                        rx_beat_valid;
  wire                        rx_beat_ready;
  wire    [       BEAT_W-1:0] rx_beat_data;
  wire    [        LANES-1:0] rx_beat_lane_en;
  wire    [        CTX_W-1:0] rx_beat_ctx;
  wire                        rx_beat_bank;
  wire    [        TAG_W-1:0] rx_beat_tag;
  wire    [      GROUP_W-1:0] rx_beat_group;
  wire    [     SYMBOL_W-1:0] rx_beat_symbol;
  wire    [      BLOCK_W-1:0] rx_beat_block;
  wire    [      LAYER_W-1:0] rx_beat_layer;
  wire                        rx_beat_re_first;
  wire                        rx_beat_re_last;
  wire                        rx_beat_group_last;
  wire                        rx_beat_first_group;
  wire                        rx_beat_last_group;
  wire                        rx_beat_job_last;
  wire                        rx_head_valid;
  wire    [        CTX_W-1:0] rx_head_ctx;
  wire                        rx_head_first;
  wire    [      NUM_CTX-1:0] rx_ended;
  wire                        rx_drop_valid;
  wire    [        CTX_W-1:0] rx_drop_ctx;
  wire                        rx_gate_kbest;
  wire    [      BEATS_W-1:0] rx_gate_beats;
  wire                        rx_gate_known;

  wire                        sym_beat_valid;
  wire                        sym_beat_ready;
  wire    [       BEAT_W-1:0] sym_beat_data;
  wire    [        LANES-1:0] sym_beat_lane_en;
  wire    [        CTX_W-1:0] sym_beat_ctx;
  wire                        sym_beat_bank;
  wire    [        TAG_W-1:0] sym_beat_tag;
  wire    [      GROUP_W-1:0] sym_beat_group;
  wire    [     SYMBOL_W-1:0] sym_beat_symbol;
  wire    [      BLOCK_W-1:0] sym_beat_block;
  wire    [      LAYER_W-1:0] sym_beat_layer;
  wire                        sym_beat_re_first;
  wire                        sym_beat_re_last;
  wire                        sym_beat_group_last;
  wire                        sym_beat_first_group;
  wire                        sym_beat_last_group;
  wire                        sym_beat_job_last;
  wire                        sym_head_valid;
  wire    [        CTX_W-1:0] sym_head_ctx;
  wire                        sym_head_first;
  wire    [      NUM_CTX-1:0] sym_ended;
  wire                        sym_drop_valid;
  wire    [        CTX_W-1:0] sym_drop_ctx;
  wire                        sym_gate_kbest;
  wire    [      BEATS_W-1:0] sym_gate_beats;
  wire                        sym_gate_known;

  // Admission order
  wire                        ce_oldest_valid;
  wire    [        CTX_W-1:0] ce_oldest_ctx;
  wire                        rx_oldest_valid;
  wire    [        CTX_W-1:0] rx_oldest_ctx;
  wire                        sym_oldest_valid;
  wire    [        CTX_W-1:0] sym_oldest_ctx;
  wire                        ce_behind_valid;
  wire    [        CTX_W-1:0] ce_behind_ctx;
  wire                        rx_behind_valid;
  wire    [        CTX_W-1:0] rx_behind_ctx;
  wire                        sym_behind_valid;
  wire    [        CTX_W-1:0] sym_behind_ctx;
  wire    [      NUM_CTX-1:0] writer_ended;
  wire                        writer_rx;
  wire                        writer_sym;
  wire    [        CTX_W-1:0] writer_ctx;

  // Sample buffer write side
  wire                        buf_wr_valid;
  wire                        buf_wr_ready;
  wire    [       BEAT_W-1:0] buf_wr_data;
  wire    [        LANES-1:0] buf_lane_en;
  wire    [        CTX_W-1:0] buf_wr_ctx;
  wire    [      GROUP_W-1:0] buf_wr_group;
  wire    [     SYMBOL_W-1:0] buf_wr_symbol;
  wire    [      BLOCK_W-1:0] buf_wr_block;
  wire                        buf_wr_re_first;
  wire                        buf_wr_re_last;
  wire                        buf_wr_group_last;
  wire                        buf_wr_job_first;
  wire                        buf_wr_job_last;
  wire                        samp_re_first;

  wire                        unused_fields;

  genvar lane;

  // Channel-estimate port
  hmd_ingest_port #(
      .PORT   (`HMD_PORT_CE),
      .NUM_ANT(NUM_ANT)
  ) u_ce_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tvalid        (s_axis_ce_tvalid),
      .s_tready        (s_axis_ce_tready),
      .s_tdata         (s_axis_ce_tdata),
      .s_tuser         (s_axis_ce_tuser),
      .s_tlast         (s_axis_ce_tlast),
      .job_valid       (ce_job_valid),
      .job_ctx         (ce_job_ctx),
      .job_bank        (ce_job_bank),
      .oldest_valid    (ce_oldest_valid),
      .oldest_ctx      (ce_oldest_ctx),
      .behind_valid    (ce_behind_valid),
      .behind_ctx      (ce_behind_ctx),
      .job_done        (ce_job_done),
      .job_done_ctx    (ce_job_done_ctx),
      .bank0_desc      (bank0_desc),
      .bank1_desc      (bank1_desc),
      .kill            (kill),
      .ctx_valid       (ctx_valid),
      .ctx_tag         (ctx_tag),
      .ctx_dir         (ctx_dir),
      .queue_valid     (queue_valid),
      .queue_tag       (queue_tag),
      .queue_dir       (queue_dir),
      .err_valid       (ce_err_valid),
      .err_ctx         (ce_err_ctx),
      .err_status      (ce_err_status),
      .stray           (ce_stray),
      .stray_ctx       (ce_stray_ctx),
      .stray_ctx_valid (ce_stray_ctx_valid),
      .win_open        (win_open[`HMD_PORT_CE]),
      .win_tag         (win_tag[`HMD_PORT_CE*TAG_W+:TAG_W]),
      .win_close       (win_close[`HMD_PORT_CE]),
      .gate_open       (ce_gate_open),
      .gate_ahead      (ce_gate_ahead),
      .gate_cut        (ce_gate_cut),
      .gate_free       (ce_gate_free),
      .beat_ready      (ce_beat_ready),
      .beat_valid      (ce_beat_valid),
      .beat_data       (ce_beat_data),
      .beat_lane_en    (ce_beat_lane_en),
      .beat_ctx        (ce_beat_ctx),
      .beat_bank       (ce_beat_bank),
      .beat_tag        (ce_beat_tag),
      .beat_group      (ce_beat_group),
      .beat_symbol     (ce_beat_symbol),
      .beat_block      (ce_beat_block),
      .beat_layer      (ce_beat_layer),
      .beat_re_first   (ce_beat_re_first),
      .beat_re_last    (ce_beat_re_last),
      .beat_group_last (ce_beat_group_last),
      .beat_first_group(ce_beat_first_group),
      .beat_last_group (ce_beat_last_group),
      .beat_job_last   (ce_beat_job_last),
      .head_valid      (ce_head_valid),
      .head_ctx        (ce_head_ctx),
      .head_first      (ce_head_first),
      .ended           (ce_ended),
      .drop_valid      (ce_drop_valid),
      .drop_ctx        (ce_drop_ctx),
      .gate_kbest      (ce_gate_kbest),
      .gate_beats      (ce_gate_beats),
      .gate_known      (ce_gate_known)
  );

  // Channel estimates to the Gram stage
  hmd_ce_gate #(
      .BEATS_W(BEATS_W)
  ) u_ce_gate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .queued_apply_cycles (queued_apply_cycles),
      .queued_tail_cycles  (queued_tail_cycles),
      .build_pending_cycles(build_pending_cycles),
      .build_short_cycles  (build_short_cycles),
      .gram_idle           (gram_idle),
      .head_kbest          (ce_gate_kbest),
      .head_beats          (ce_gate_beats),
      .head_known          (ce_gate_known),
      .gate_open           (ce_gate_open),
      .gate_ahead          (ce_gate_ahead),
      .gate_cut            (ce_gate_cut),
      .gate_free           (ce_gate_free),
      .s_valid             (ce_beat_valid),
      .s_ready             (ce_beat_ready),
      .s_data              (ce_beat_data),
      .s_lane_en           (ce_beat_lane_en),
      .s_ctx               (ce_beat_ctx),
      .s_bank              (ce_beat_bank),
      .s_tag               (ce_beat_tag),
      .s_group             (ce_beat_group),
      .s_first_group       (ce_beat_first_group),
      .s_last_group        (ce_beat_last_group),
      .s_block             (ce_beat_block),
      .s_layer             (ce_beat_layer),
      .s_last              (ce_beat_group_last),
      .drop_valid          (ce_drop_valid),
      .drop_ctx            (ce_drop_ctx),
      .kill                (kill),
      .m_ce_valid          (m_ce_valid),
      .m_ce_ready          (m_ce_ready),
      .m_ce_data           (m_ce_data),
      .m_ce_tok            (m_ce_tok),
      .m_ce_block          (m_ce_block),
      .m_ce_layer          (m_ce_layer),
      .m_ce_last           (m_ce_last),
      .ce_group_done       (ce_group_done),
      .ce_group_ctx        (ce_group_ctx)
  );

  // Uplink sample port
  hmd_ingest_port #(
      .PORT   (`HMD_PORT_RX),
      .NUM_ANT(NUM_ANT)
  ) u_rx_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tvalid        (s_axis_rx_tvalid),
      .s_tready        (s_axis_rx_tready),
      .s_tdata         (s_axis_rx_tdata),
      .s_tuser         (s_axis_rx_tuser),
      .s_tlast         (s_axis_rx_tlast),
      .job_valid       (rx_job_valid),
      .job_ctx         (rx_job_ctx),
      .job_bank        (rx_job_bank),
      .oldest_valid    (rx_oldest_valid),
      .oldest_ctx      (rx_oldest_ctx),
      .behind_valid    (rx_behind_valid),
      .behind_ctx      (rx_behind_ctx),
      .job_done        (rx_job_done),
      .job_done_ctx    (rx_job_done_ctx),
      .bank0_desc      (bank0_desc),
      .bank1_desc      (bank1_desc),
      .kill            (kill),
      .ctx_valid       (ctx_valid),
      .ctx_tag         (ctx_tag),
      .ctx_dir         (ctx_dir),
      .queue_valid     (queue_valid),
      .queue_tag       (queue_tag),
      .queue_dir       (queue_dir),
      .err_valid       (rx_err_valid),
      .err_ctx         (rx_err_ctx),
      .err_status      (rx_err_status),
      .stray           (rx_stray),
      .stray_ctx       (rx_stray_ctx),
      .stray_ctx_valid (rx_stray_ctx_valid),
      .win_open        (win_open[`HMD_PORT_RX]),
      .win_tag         (win_tag[`HMD_PORT_RX*TAG_W+:TAG_W]),
      .win_close       (win_close[`HMD_PORT_RX]),
      .gate_open       (1'b1),
      .gate_ahead      (1'b1),
      .gate_cut        (1'b1),
      .gate_free       (1'b1),
      .beat_ready      (rx_beat_ready),
      .beat_valid      (rx_beat_valid),
      .beat_data       (rx_beat_data),
      .beat_lane_en    (rx_beat_lane_en),
      .beat_ctx        (rx_beat_ctx),
      .beat_bank       (rx_beat_bank),
      .beat_tag        (rx_beat_tag),
      .beat_group      (rx_beat_group),
      .beat_symbol     (rx_beat_symbol),
      .beat_block      (rx_beat_block),
      .beat_layer      (rx_beat_layer),
      .beat_re_first   (rx_beat_re_first),
      .beat_re_last    (rx_beat_re_last),
      .beat_group_last (rx_beat_group_last),
      .beat_first_group(rx_beat_first_group),
      .beat_last_group (rx_beat_last_group),
      .beat_job_last   (rx_beat_job_last),
      .head_valid      (rx_head_valid),
      .head_ctx        (rx_head_ctx),
      .head_first      (rx_head_first),
      .ended           (rx_ended),
      .drop_valid      (rx_drop_valid),
      .drop_ctx        (rx_drop_ctx),
      .gate_kbest      (rx_gate_kbest),
      .gate_beats      (rx_gate_beats),
      .gate_known      (rx_gate_known)
  );

  // Downlink symbol port
  hmd_ingest_port #(
      .PORT   (`HMD_PORT_SYM),
      .NUM_ANT(NUM_ANT)
  ) u_sym_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tvalid        (s_axis_sym_tvalid),
      .s_tready        (s_axis_sym_tready),
      .s_tdata         (s_axis_sym_tdata),
      .s_tuser         (s_axis_sym_tuser),
      .s_tlast         (s_axis_sym_tlast),
      .job_valid       (sym_job_valid),
      .job_ctx         (sym_job_ctx),
      .job_bank        (sym_job_bank),
      .oldest_valid    (sym_oldest_valid),
      .oldest_ctx      (sym_oldest_ctx),
      .behind_valid    (sym_behind_valid),
      .behind_ctx      (sym_behind_ctx),
      .job_done        (sym_job_done),
      .job_done_ctx    (sym_job_done_ctx),
      .bank0_desc      (bank0_desc),
      .bank1_desc      (bank1_desc),
      .kill            (kill),
      .ctx_valid       (ctx_valid),
      .ctx_tag         (ctx_tag),
      .ctx_dir         (ctx_dir),
      .queue_valid     (queue_valid),
      .queue_tag       (queue_tag),
      .queue_dir       (queue_dir),
      .err_valid       (sym_err_valid),
      .err_ctx         (sym_err_ctx),
      .err_status      (sym_err_status),
      .stray           (sym_stray),
      .stray_ctx       (sym_stray_ctx),
      .stray_ctx_valid (sym_stray_ctx_valid),
      .win_open        (win_open[`HMD_PORT_SYM]),
      .win_tag         (win_tag[`HMD_PORT_SYM*TAG_W+:TAG_W]),
      .win_close       (win_close[`HMD_PORT_SYM]),
      .gate_open       (1'b1),
      .gate_ahead      (1'b1),
      .gate_cut        (1'b1),
      .gate_free       (1'b1),
      .beat_ready      (sym_beat_ready),
      .beat_valid      (sym_beat_valid),
      .beat_data       (sym_beat_data),
      .beat_lane_en    (sym_beat_lane_en),
      .beat_ctx        (sym_beat_ctx),
      .beat_bank       (sym_beat_bank),
      .beat_tag        (sym_beat_tag),
      .beat_group      (sym_beat_group),
      .beat_symbol     (sym_beat_symbol),
      .beat_block      (sym_beat_block),
      .beat_layer      (sym_beat_layer),
      .beat_re_first   (sym_beat_re_first),
      .beat_re_last    (sym_beat_re_last),
      .beat_group_last (sym_beat_group_last),
      .beat_first_group(sym_beat_first_group),
      .beat_last_group (sym_beat_last_group),
      .beat_job_last   (sym_beat_job_last),
      .head_valid      (sym_head_valid),
      .head_ctx        (sym_head_ctx),
      .head_first      (sym_head_first),
      .ended           (sym_ended),
      .drop_valid      (sym_drop_valid),
      .drop_ctx        (sym_drop_ctx),
      .gate_kbest      (sym_gate_kbest),
      .gate_beats      (sym_gate_beats),
      .gate_known      (sym_gate_known)
  );

  // Admission order
  hmd_ingest_order u_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_valid       (ctx_valid),
      .ctx_dir         (ctx_dir),
      .ce_ended        (ce_ended),
      .rx_ended        (rx_ended),
      .sym_ended       (sym_ended),
      .ce_oldest_valid (ce_oldest_valid),
      .ce_oldest_ctx   (ce_oldest_ctx),
      .ce_behind_valid (ce_behind_valid),
      .ce_behind_ctx   (ce_behind_ctx),
      .rx_oldest_valid (rx_oldest_valid),
      .rx_oldest_ctx   (rx_oldest_ctx),
      .rx_behind_valid (rx_behind_valid),
      .rx_behind_ctx   (rx_behind_ctx),
      .sym_oldest_valid(sym_oldest_valid),
      .sym_oldest_ctx  (sym_oldest_ctx),
      .sym_behind_valid(sym_behind_valid),
      .sym_behind_ctx  (sym_behind_ctx),
      .writer_ended    (writer_ended),
      .writer_rx       (writer_rx),
      .writer_sym      (writer_sym),
      .writer_ctx_out  (writer_ctx)
  );

  // Steer the writer's beats
  assign rx_beat_ready = writer_rx && rx_head_valid && (rx_head_ctx == writer_ctx) &&
      buf_wr_ready;
  assign sym_beat_ready = writer_sym && sym_head_valid && (sym_head_ctx == writer_ctx) &&
      buf_wr_ready;

  assign buf_wr_valid = writer_sym ? sym_beat_valid : rx_beat_valid;
  assign buf_lane_en = writer_sym ? sym_beat_lane_en : rx_beat_lane_en;
  assign buf_wr_ctx = writer_sym ? sym_beat_ctx : rx_beat_ctx;
  assign buf_wr_group = writer_sym ? sym_beat_group : rx_beat_group;
  assign buf_wr_symbol = writer_sym ? sym_beat_symbol : rx_beat_symbol;
  assign buf_wr_block = writer_sym ? sym_beat_block : rx_beat_block;
  assign buf_wr_re_first = writer_sym ? sym_beat_re_first : rx_beat_re_first;
  assign buf_wr_re_last = writer_sym ? sym_beat_re_last : rx_beat_re_last;
  assign buf_wr_group_last = writer_sym ? sym_beat_group_last : rx_beat_group_last;
  assign buf_wr_job_first = writer_sym ? sym_head_first : rx_head_first;
  assign buf_wr_job_last = writer_sym ? sym_beat_job_last : rx_beat_job_last;

  // Zero disabled antennas
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign buf_wr_data[lane*LANE_W+:LANE_W] = buf_lane_en[lane] ?
          (writer_sym ? sym_beat_data[lane*LANE_W+:LANE_W] :
          rx_beat_data[lane*LANE_W+:LANE_W]) :
          {LANE_W{1'b0}};
    end
  endgenerate

  // Fields that neither path takes
  assign unused_fields = ^{
    ce_beat_symbol,
    ce_beat_re_first,
    ce_beat_re_last,
    ce_beat_job_last,
    ce_head_valid,
    ce_head_ctx,
    ce_head_first,
    ce_ended,
    rx_gate_kbest,
    rx_gate_beats,
    rx_gate_known,
    sym_gate_kbest,
    sym_gate_beats,
    sym_gate_known,
    rx_beat_bank,
    rx_beat_tag,
    rx_beat_layer,
    rx_beat_first_group,
    rx_beat_last_group,
    rx_drop_valid,
    rx_drop_ctx,
    sym_beat_bank,
    sym_beat_tag,
    sym_beat_block,
    sym_beat_layer,
    sym_beat_first_group,
    sym_beat_last_group,
    sym_drop_valid,
    sym_drop_ctx,
    samp_re_first
  };

  hmd_sample_buf u_sample_buf (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_valid         (buf_wr_valid),
      .wr_ready         (buf_wr_ready),
      .wr_data          (buf_wr_data),
      .wr_ctx           (buf_wr_ctx),
      .wr_group         (buf_wr_group),
      .wr_symbol        (buf_wr_symbol),
      .wr_block         (buf_wr_block),
      .wr_re_first      (buf_wr_re_first),
      .wr_re_last       (buf_wr_re_last),
      .wr_group_last    (buf_wr_group_last),
      .wr_job_first     (buf_wr_job_first),
      .wr_job_last      (buf_wr_job_last),
      .wr_ended         (writer_ended),
      .kill             (kill),
      .m_samp_valid     (m_samp_valid),
      .m_samp_ready     (m_samp_ready),
      .m_samp_data      (m_samp_data),
      .m_samp_ctx       (m_samp_ctx),
      .m_samp_group     (m_samp_group),
      .m_samp_symbol    (m_samp_symbol),
      .m_samp_block     (m_samp_block),
      .m_samp_re_first  (samp_re_first),
      .m_samp_re_last   (m_samp_re_last),
      .m_samp_group_last(m_samp_group_last),
      .m_samp_job_last  (m_samp_job_last)
  );

endmodule
