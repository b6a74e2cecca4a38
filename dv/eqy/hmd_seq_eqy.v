// Sequencer wrapper for equivalence proofs

`include "hmd_defs.vh"

module hmd_seq_eqy (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      ctrl_enable,
    input  wire                      queue_head_valid,
    input  wire [   `HMD_DESC_W-1:0] queue_head_desc,
    input  wire                      queue_head_dead,
    output wire                      queue_pop,
    input  wire                      abort_valid,
    input  wire [               7:0] abort_tag,
    output wire                      admit_valid,
    output wire [    `HMD_CTX_W-1:0] admit_ctx,
    output wire [   `HMD_DESC_W-1:0] bank0_desc,
    output wire [   `HMD_DESC_W-1:0] bank1_desc,
    output wire [`HMD_NUM_BANKS-1:0] bank_busy,
    output wire [  `HMD_NUM_CTX-1:0] ctx_valid,
    output wire [`HMD_NUM_CTX*8-1:0] ctx_tag,
    output wire [  `HMD_NUM_CTX-1:0] ctx_dir,
    output wire [`HMD_NUM_CTX*4-1:0] ctx_status,
    output wire [  `HMD_NUM_CTX-1:0] kill,
    output wire                      ce_job_valid,
    output wire [    `HMD_CTX_W-1:0] ce_job_ctx,
    output wire                      ce_job_bank,
    input  wire                      ce_job_done,
    output wire                      rx_job_valid,
    output wire [    `HMD_CTX_W-1:0] rx_job_ctx,
    output wire                      rx_job_bank,
    input  wire                      rx_job_done,
    output wire                      sym_job_valid,
    output wire [    `HMD_CTX_W-1:0] sym_job_ctx,
    output wire                      sym_job_bank,
    input  wire                      sym_job_done,
    input  wire                      ce_err_valid,
    input  wire [    `HMD_CTX_W-1:0] ce_err_ctx,
    input  wire [               3:0] ce_err_status,
    input  wire                      rx_err_valid,
    input  wire [    `HMD_CTX_W-1:0] rx_err_ctx,
    input  wire [               3:0] rx_err_status,
    input  wire                      sym_err_valid,
    input  wire [    `HMD_CTX_W-1:0] sym_err_ctx,
    input  wire [               3:0] sym_err_status,
    input  wire [  `HMD_NUM_CTX-1:0] bld_busy_ctx,
    input  wire [  `HMD_NUM_CTX-1:0] out_busy_ctx,
    output wire                      llr_head_valid,
    output wire [    `HMD_CTX_W-1:0] llr_head_ctx,
    output wire                      tx_head_valid,
    output wire [    `HMD_CTX_W-1:0] tx_head_ctx,
    input  wire                      eoj_formed,
    input  wire [    `HMD_CTX_W-1:0] eoj_formed_ctx,
    input  wire                      eoj_sent,
    input  wire [    `HMD_CTX_W-1:0] eoj_ctx
);

  wire [`HMD_CTX_W-1:0] seq_ce_ctx;
  wire                  seq_ce_bank;
  wire [`HMD_CTX_W-1:0] seq_rx_ctx;
  wire                  seq_rx_bank;
  wire [`HMD_CTX_W-1:0] seq_sym_ctx;
  wire                  seq_sym_bank;
  wire [`HMD_CTX_W-1:0] seq_llr_ctx;
  wire [`HMD_CTX_W-1:0] seq_tx_ctx;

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
      .ce_job_ctx      (seq_ce_ctx),
      .ce_job_bank     (seq_ce_bank),
      .ce_job_done     (ce_job_done),
      .rx_job_valid    (rx_job_valid),
      .rx_job_ctx      (seq_rx_ctx),
      .rx_job_bank     (seq_rx_bank),
      .rx_job_done     (rx_job_done),
      .sym_job_valid   (sym_job_valid),
      .sym_job_ctx     (seq_sym_ctx),
      .sym_job_bank    (seq_sym_bank),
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
      .llr_head_ctx    (seq_llr_ctx),
      .tx_head_valid   (tx_head_valid),
      .tx_head_ctx     (seq_tx_ctx),
      .eoj_formed      (eoj_formed),
      .eoj_formed_ctx  (eoj_formed_ctx),
      .eoj_sent        (eoj_sent),
      .eoj_ctx         (eoj_ctx)
  );

  // Qualify the head fields with their valid
  // A head's context and bank are read only while the head is valid, so the
  // proof compares them only then.
  assign ce_job_ctx   = ce_job_valid ? seq_ce_ctx : {`HMD_CTX_W{1'b0}};
  assign ce_job_bank  = ce_job_valid && seq_ce_bank;
  assign rx_job_ctx   = rx_job_valid ? seq_rx_ctx : {`HMD_CTX_W{1'b0}};
  assign rx_job_bank  = rx_job_valid && seq_rx_bank;
  assign sym_job_ctx  = sym_job_valid ? seq_sym_ctx : {`HMD_CTX_W{1'b0}};
  assign sym_job_bank = sym_job_valid && seq_sym_bank;
  assign llr_head_ctx = llr_head_valid ? seq_llr_ctx : {`HMD_CTX_W{1'b0}};
  assign tx_head_ctx  = tx_head_valid ? seq_tx_ctx : {`HMD_CTX_W{1'b0}};

endmodule
