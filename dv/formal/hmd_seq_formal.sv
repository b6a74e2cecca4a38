// Formal harness for the job sequencer

`include "hmd_defs.vh"

module hmd_seq_formal #(
    parameter NUM_ANT = 4,
    parameter NUM_LAYERS = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   ctrl_enable,
    input wire                   queue_head_valid,
    input wire [`HMD_DESC_W-1:0] queue_head_desc,
    input wire                   queue_head_dead,
    input wire                   abort_valid,
    input wire [            7:0] abort_tag,
    input wire                   ce_job_done,
    input wire                   rx_job_done,
    input wire                   sym_job_done,
    input wire                   ce_err_valid,
    input wire [            1:0] ce_err_ctx,
    input wire [            3:0] ce_err_status,
    input wire                   rx_err_valid,
    input wire [            1:0] rx_err_ctx,
    input wire [            3:0] rx_err_status,
    input wire                   sym_err_valid,
    input wire [            1:0] sym_err_ctx,
    input wire [            3:0] sym_err_status,
    input wire [            3:0] bld_busy_ctx,
    input wire [            3:0] out_busy_ctx,
    input wire                   eoj_formed,
    input wire [            1:0] eoj_formed_ctx,
    input wire                   eoj_sent,
    input wire [            1:0] eoj_ctx
);

  localparam NUM_CTX = `HMD_NUM_CTX;

  wire                   queue_pop;
  wire                   admit_valid;
  wire [            1:0] admit_ctx;
  wire [`HMD_DESC_W-1:0] bank0_desc;
  wire [`HMD_DESC_W-1:0] bank1_desc;
  wire [            1:0] bank_busy;
  wire [            3:0] ctx_valid;
  wire [           31:0] ctx_tag;
  wire [            3:0] ctx_dir;
  wire [           15:0] ctx_status;
  wire [            3:0] kill;
  wire                   ce_job_valid;
  wire [            1:0] ce_job_ctx;
  wire                   ce_job_bank;
  wire                   rx_job_valid;
  wire [            1:0] rx_job_ctx;
  wire                   rx_job_bank;
  wire                   sym_job_valid;
  wire [            1:0] sym_job_ctx;
  wire                   sym_job_bank;
  wire                   llr_head_valid;
  wire [            1:0] llr_head_ctx;
  wire                   tx_head_valid;
  wire [            1:0] tx_head_ctx;

  reg                    past_valid_reg = 1'b0;
  reg                    dead_admit_past_reg;
  reg  [            1:0] admit_ctx_past_reg;
  reg  [            3:0] kill_past_reg;
  reg  [            3:0] ctx_valid_past_reg;
  reg  [            3:0] sent_reg;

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

  // Environment
  // The harness starts in reset. The ports report done only for their head
  // and a port error only for an admitted context, and egress forms and sends
  // the end-of-job beat of its direction's head once.
  reg first_cycle_reg = 1'b1;

  always @(posedge clk) first_cycle_reg <= 1'b0;

  always @(*) begin
    if (first_cycle_reg) assume (!rst_n);

    // Descriptors of the reduced build
    assume (queue_head_desc[`HMD_D_MASK_LSB+NUM_ANT+:`HMD_D_MASK_W-NUM_ANT] == 0);
    assume (queue_head_desc[`HMD_D_LAYERS_LSB+:`HMD_D_LAYERS_W] <= NUM_LAYERS);
    assume (queue_head_desc[`HMD_D_POWER_LSB+16*NUM_LAYERS+:`HMD_D_POWER_W-16*NUM_LAYERS] == 0);

    if (rst_n) begin
      assume (!ce_job_done || ce_job_valid);
      assume (!rx_job_done || rx_job_valid);
      assume (!sym_job_done || sym_job_valid);
      assume (!ce_err_valid || ctx_valid[ce_err_ctx]);
      assume (!rx_err_valid || ctx_valid[rx_err_ctx]);
      assume (!sym_err_valid || ctx_valid[sym_err_ctx]);
      assume (!eoj_formed || (ctx_dir[eoj_formed_ctx] ? (tx_head_valid && tx_head_ctx == eoj_formed_ctx) :
                                                       (llr_head_valid && llr_head_ctx == eoj_formed_ctx)));
      assume (!eoj_sent || (ctx_dir[eoj_ctx] ? (tx_head_valid && tx_head_ctx == eoj_ctx) :
                                               (llr_head_valid && llr_head_ctx == eoj_ctx)));
      assume (!eoj_sent || !sent_reg[eoj_ctx]);
      assume (!eoj_sent || eoj_formed_seen(eoj_ctx));
    end
  end

  // Egress sends only a beat it has formed, in this cycle or before
  function eoj_formed_seen;
    input [1:0] ctx;
    begin
      eoj_formed_seen = u_seq.ctx_formed_reg[ctx] || (eoj_formed && eoj_formed_ctx == ctx);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= 4'd0;
    end else begin
      sent_reg <= (sent_reg | ((eoj_sent ? 4'd1 : 4'd0) << eoj_ctx)) & ctx_valid;
    end
  end

  // History
  always @(posedge clk) begin
    past_valid_reg      <= rst_n;
    dead_admit_past_reg <= admit_valid && queue_head_dead;
    admit_ctx_past_reg  <= admit_ctx;
    kill_past_reg       <= kill;
    ctx_valid_past_reg  <= ctx_valid;
  end

  // Properties
  always @(*) begin : immediate
    integer c;
    integer d;
    if (rst_n) begin
      // No admission when disabled, and only into a free context
      assert (!queue_pop || ctrl_enable);
      assert (!admit_valid || !ctx_valid[admit_ctx]);
      assert (!admit_valid || queue_head_dead || bank_busy != 2'b11);

      // Bank ownership is exclusive and matches the busy bits
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        assert (!u_seq.ctx_has_bank_reg[c] || ctx_valid[c]);
        assert (!u_seq.ctx_has_bank_reg[c] || bank_busy[u_seq.ctx_bank_reg[c]]);
        assert (!kill[c] || ctx_valid[c]);
        for (d = 0; d < NUM_CTX; d = d + 1) begin
          if (c != d) begin
            assert (!(u_seq.ctx_has_bank_reg[c] && u_seq.ctx_has_bank_reg[d] &&
                      u_seq.ctx_bank_reg[c] == u_seq.ctx_bank_reg[d]));
          end
        end
      end
    end
  end

  always @(posedge clk) begin : stepwise
    integer c;
    if (rst_n && past_valid_reg) begin
      // A dead job takes a context with its kill level up and no bank
      if (dead_admit_past_reg) begin
        assert (kill[admit_ctx_past_reg] && !u_seq.ctx_has_bank_reg[admit_ctx_past_reg]);
      end

      // The kill level stays up until its context is freed
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (kill_past_reg[c] && ctx_valid[c]) assert (kill[c]);
        if (ctx_valid_past_reg[c] && !ctx_valid[c]) assert (sent_reg[c]);
      end
    end
  end

endmodule
