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
    input wire [            1:0] eoj_ctx,
    input wire [            8:0] desc_bit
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

  // Bank owners and one descriptor bit of the last cycle
  // The solver picks the bit, which then holds for the whole trace, so that
  // the proof covers every bit without keeping two copies of each bank.
  reg  [NUM_CTX-1:0] owner0_past_reg;
  reg  [NUM_CTX-1:0] owner1_past_reg;
  reg                bank0_bit_past_reg;
  reg                bank1_bit_past_reg;
  reg  [        8:0] desc_bit_past_reg;
  wire [NUM_CTX-1:0] owner0;
  wire [NUM_CTX-1:0] owner1;

  assign owner0 = u_seq.ctx_has_bank_reg & ~u_seq.ctx_bank_reg;
  assign owner1 = u_seq.ctx_has_bank_reg & u_seq.ctx_bank_reg;

  always @(posedge clk) begin
    owner0_past_reg    <= owner0;
    owner1_past_reg    <= owner1;
    bank0_bit_past_reg <= bank0_desc[desc_bit];
    bank1_bit_past_reg <= bank1_desc[desc_bit];
    desc_bit_past_reg  <= desc_bit;
  end

  always @(*) begin
    assume (desc_bit < `HMD_DESC_W);
    if (!first_cycle_reg) assume (desc_bit == desc_bit_past_reg);
  end

  // Order queues of the model
  // Every admission is pushed to the queues of the ports its direction uses,
  // and a port's done or an end-of-job beat pops the head, so that the
  // sequencer's heads must follow admission order exactly.
  localparam ORDER_CE = 0;
  localparam ORDER_RX = 1;
  localparam ORDER_SYM = 2;
  localparam ORDER_LLR = 3;
  localparam ORDER_TX = 4;
  localparam NUM_ORDERS = 5;

  wire       head_dir;
  wire [4:0] model_push;
  wire [4:0] model_pop;
  wire [4:0] model_valid;
  wire [9:0] model_head;
  reg  [3:0] dir_reg;

  assign head_dir = queue_head_desc[`HMD_D_DIR_BIT];

  assign model_push[ORDER_CE]  = admit_valid;
  assign model_push[ORDER_RX]  = admit_valid && head_dir == `HMD_DIR_UL;
  assign model_push[ORDER_SYM] = admit_valid && head_dir == `HMD_DIR_DL;
  assign model_push[ORDER_LLR] = admit_valid && head_dir == `HMD_DIR_UL;
  assign model_push[ORDER_TX]  = admit_valid && head_dir == `HMD_DIR_DL;

  assign model_pop[ORDER_CE]   = ce_job_done;
  assign model_pop[ORDER_RX]   = rx_job_done;
  assign model_pop[ORDER_SYM]  = sym_job_done;
  assign model_pop[ORDER_LLR]  = eoj_sent && dir_reg[eoj_ctx] == `HMD_DIR_UL;
  assign model_pop[ORDER_TX]   = eoj_sent && dir_reg[eoj_ctx] == `HMD_DIR_DL;

  genvar q;
  generate
    for (q = 0; q < NUM_ORDERS; q = q + 1) begin : g_model
      reg [1:0] entry_reg[0:NUM_CTX-1];
      reg [1:0] write_reg;
      reg [1:0] read_reg;
      reg [2:0] level_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          write_reg <= 2'd0;
          read_reg  <= 2'd0;
          level_reg <= 3'd0;
        end else begin
          if (model_push[q]) begin
            entry_reg[write_reg] <= admit_ctx;
            write_reg <= write_reg + 2'd1;
          end
          if (model_pop[q]) read_reg <= read_reg + 2'd1;
          level_reg <= level_reg + (model_push[q] ? 3'd1 : 3'd0) - (model_pop[q] ? 3'd1 : 3'd0);
        end
      end

      assign model_valid[q] = level_reg != 3'd0;
      assign model_head[q*2+:2] = entry_reg[read_reg];
    end
  endgenerate

  // Job progress of the model
  // A port the job's direction does not use counts as done at admission.
  reg [3:0] sent_seen_reg;
  reg [11:0] done_seen_reg;
  wire [3:0] release_ready;
  reg [3:0] release_past_reg;
  reg admissible_past_reg;
  wire admissible;

  always @(posedge clk) begin : progress_model
    integer c;
    if (!rst_n) begin
      dir_reg       <= 4'd0;
      sent_seen_reg <= 4'd0;
      done_seen_reg <= 12'd0;
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (admit_valid && admit_ctx == c) begin
          dir_reg[c] <= head_dir;
          sent_seen_reg[c] <= 1'b0;
          done_seen_reg[c*3+:3] <= {head_dir == `HMD_DIR_UL, head_dir == `HMD_DIR_DL, 1'b0};
        end else begin
          if (eoj_sent && eoj_ctx == c) sent_seen_reg[c] <= 1'b1;
          if (ce_job_done && model_head[ORDER_CE*2+:2] == c) done_seen_reg[c*3+0] <= 1'b1;
          if (rx_job_done && model_head[ORDER_RX*2+:2] == c) done_seen_reg[c*3+1] <= 1'b1;
          if (sym_job_done && model_head[ORDER_SYM*2+:2] == c) done_seen_reg[c*3+2] <= 1'b1;
        end
      end
    end
  end

  generate
    for (q = 0; q < NUM_CTX; q = q + 1) begin : g_release
      assign release_ready[q] = ctx_valid[q] && sent_seen_reg[q] && (&done_seen_reg[q*3+:3]) &&
          !bld_busy_ctx[q] && !out_busy_ctx[q];
    end
  endgenerate

  // The queue head can be taken: enabled, no abort this cycle, a free
  // context, and a free bank unless the job is dead
  assign admissible = ctrl_enable && queue_head_valid && !abort_valid && ctx_valid != 4'hf &&
      (queue_head_dead || bank_busy != 2'b11);

  always @(posedge clk) begin
    release_past_reg    <= release_ready & {4{rst_n}};
    admissible_past_reg <= rst_n && admissible && !admit_valid;
  end

  // Invariants
  // The order queues of the sequencer and of the model advance together, and
  // a context sits in a queue exactly while the port still owes it its done or
  // its end-of-job beat. These are asserted and so proven with the rest, and
  // they give the solver the invariants that the progress properties need.
`ifndef HMD_FORMAL_SKIP_LEMMAS
  generate
    for (q = 0; q < NUM_ORDERS; q = q + 1) begin : g_lemma
      wire [1:0] rtl_read = u_seq.g_order[q].u_order.read_ptr_reg;
      wire [1:0] rtl_write = u_seq.g_order[q].u_order.write_ptr_reg;
      wire [2:0] rtl_level = u_seq.g_order[q].u_order.level_reg;
      wire rtl_ready = u_seq.g_order[q].u_order.s_ready_reg;
      wire [3:0] occupied;
      wire [3:0] member;
      genvar i;
      genvar c;

      for (i = 0; i < NUM_CTX; i = i + 1) begin : g_slot
        wire [1:0] offset = i[1:0] - g_model[q].read_reg;
        assign occupied[i] = {1'b0, offset} < g_model[q].level_reg;
      end

      for (c = 0; c < NUM_CTX; c = c + 1) begin : g_member
        assign member[c] = (occupied[0] && g_model[q].entry_reg[0] == c) ||
            (occupied[1] && g_model[q].entry_reg[1] == c) ||
            (occupied[2] && g_model[q].entry_reg[2] == c) ||
            (occupied[3] && g_model[q].entry_reg[3] == c);
      end

      always @(*) begin : lemma
        integer j;
        integer k;
        if (rst_n) begin
          assert (rtl_read == g_model[q].read_reg);
          assert (rtl_write == g_model[q].write_reg);
          assert (rtl_level == g_model[q].level_reg);
          assert (g_model[q].level_reg <= 3'd4);
          assert (rtl_ready == (g_model[q].level_reg != 3'd4) || !past_valid_reg);
          assert (u_seq.g_order[q].u_order.m_valid_reg == (g_model[q].level_reg != 3'd0));
          for (j = 0; j < NUM_CTX; j = j + 1) begin
            if (occupied[j]) begin
              assert (u_seq.g_order[q].u_order.entry_reg[j] == g_model[q].entry_reg[j]);
            end
            for (k = 0; k < NUM_CTX; k = k + 1) begin
              if (j != k && occupied[j] && occupied[k]) begin
                assert (g_model[q].entry_reg[j] != g_model[q].entry_reg[k]);
              end
            end
          end
          for (j = 0; j < NUM_CTX; j = j + 1) begin
            if (q < ORDER_LLR) begin
              assert (member[j] == (ctx_valid[j] && !done_seen_reg[j*3+q]));
            end else begin
              assert (member[j] == (ctx_valid[j] && !sent_seen_reg[j] &&
                                    dir_reg[j] == (q == ORDER_TX)));
            end
          end
        end
      end
    end
  endgenerate
`endif

`ifndef HMD_FORMAL_SKIP_LEMMAS
  always @(*) begin : tracking
    integer c;
    if (rst_n) begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (ctx_valid[c]) begin
          assert (u_seq.ctx_sent_reg[c] == sent_seen_reg[c]);
          assert (u_seq.ctx_finished_reg[c*3+:3] == done_seen_reg[c*3+:3]);
          assert (ctx_dir[c] == dir_reg[c]);
          assert (!sent_seen_reg[c] || u_seq.ctx_formed_reg[c]);
        end
      end
    end
  end
`endif

  // Properties
  always @(*) begin : immediate
    integer c;
    integer d;
    if (rst_n) begin
`ifndef HMD_FORMAL_SKIP_BANK
      // No admission when disabled, and only into a free context
      assert (!queue_pop || ctrl_enable);
      assert (!admit_valid || !ctx_valid[admit_ctx]);
      assert (!admit_valid || queue_head_dead || bank_busy != 2'b11);

      // Bank ownership is exclusive and matches the busy bits
      assert (bank_busy[0] == (owner0 != 4'd0));
      assert (bank_busy[1] == (owner1 != 4'd0));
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
`endif

`ifndef HMD_FORMAL_SKIP_ORDER
      // Each port's order queue holds exactly the admitted jobs it has not
      // yet finished, oldest at the head
      assert (ce_job_valid == model_valid[ORDER_CE]);
      assert (!ce_job_valid || ce_job_ctx == model_head[ORDER_CE*2+:2]);
      assert (rx_job_valid == model_valid[ORDER_RX]);
      assert (!rx_job_valid || rx_job_ctx == model_head[ORDER_RX*2+:2]);
      assert (sym_job_valid == model_valid[ORDER_SYM]);
      assert (!sym_job_valid || sym_job_ctx == model_head[ORDER_SYM*2+:2]);
      assert (llr_head_valid == model_valid[ORDER_LLR]);
      assert (!llr_head_valid || llr_head_ctx == model_head[ORDER_LLR*2+:2]);
      assert (tx_head_valid == model_valid[ORDER_TX]);
      assert (!tx_head_valid || tx_head_ctx == model_head[ORDER_TX*2+:2]);
`endif
    end
  end

  always @(posedge clk) begin : stepwise
    integer c;
    if (rst_n && past_valid_reg) begin
`ifndef HMD_FORMAL_SKIP_BANK
      // A dead job takes a context with its kill level up and no bank
      if (dead_admit_past_reg) begin
        assert (kill[admit_ctx_past_reg] && !u_seq.ctx_has_bank_reg[admit_ctx_past_reg]);
      end

      // The kill level stays up until its context is freed
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (kill_past_reg[c] && ctx_valid[c]) assert (kill[c]);
      end

      // A bank's descriptor holds while the same context owns it
      if (owner0_past_reg != 4'd0 && owner0 == owner0_past_reg) begin
        assert (bank0_desc[desc_bit] == bank0_bit_past_reg);
      end
      if (owner1_past_reg != 4'd0 && owner1 == owner1_past_reg) begin
        assert (bank1_desc[desc_bit] == bank1_bit_past_reg);
      end
`endif

`ifndef HMD_FORMAL_SKIP_RELEASE
      // A context is freed only after its end-of-job beat has gone and every
      // stage has let go of it, and then within one cycle
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (ctx_valid_past_reg[c] && !ctx_valid[c]) assert (release_past_reg[c]);
        if (release_past_reg[c]) assert (!ctx_valid[c]);
      end

      // An admissible queue head waits at most one cycle, the first one
      // after reset while the order queues come out of reset
      if (admissible_past_reg) assert (!admissible || admit_valid);
`endif
    end
  end

endmodule
