// Job sequencer checker

module hmd_seq_chk #(
    parameter int NUM_CTX = 4,
    parameter int NUM_BANKS = 2,
    parameter int CTX_W = 2,
    parameter int NUM_PORTS = 3,
    parameter int DESC_W = 447
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ctrl_enable,
    input logic                         queue_pop,
    input logic                         queue_head_valid,
    input logic                         queue_head_dead,
    input logic                         admit_valid,
    input logic [            CTX_W-1:0] admit_ctx,
    input logic                         abort_valid,
    input logic                         head_dir,
    input logic [         DESC_W-1:0] bank0_desc,
    input logic [         DESC_W-1:0] bank1_desc,
    input logic [        NUM_BANKS-1:0] bank_busy,
    input logic [          NUM_CTX-1:0] ctx_valid,
    input logic [          NUM_CTX-1:0] ctx_dir,
    input logic [          NUM_CTX-1:0] ctx_bank,
    input logic [          NUM_CTX-1:0] ctx_has_bank,
    input logic [        NUM_CTX*4-1:0] ctx_status,
    input logic [          NUM_CTX-1:0] ctx_formed,
    input logic [          NUM_CTX-1:0] ctx_sent,
    input logic [NUM_CTX*NUM_PORTS-1:0] ctx_finished,
    input logic [          NUM_CTX-1:0] kill,
    input logic                         ce_job_valid,
    input logic [            CTX_W-1:0] ce_job_ctx,
    input logic                         ce_job_done,
    input logic                         rx_job_valid,
    input logic [            CTX_W-1:0] rx_job_ctx,
    input logic                         rx_job_done,
    input logic                         sym_job_valid,
    input logic [            CTX_W-1:0] sym_job_ctx,
    input logic                         sym_job_done,
    input logic [          NUM_CTX-1:0] bld_busy_ctx,
    input logic [          NUM_CTX-1:0] out_busy_ctx,
    input logic                         llr_head_valid,
    input logic [            CTX_W-1:0] llr_head_ctx,
    input logic                         tx_head_valid,
    input logic [            CTX_W-1:0] tx_head_ctx,
    input logic                         eoj_formed,
    input logic [            CTX_W-1:0] eoj_formed_ctx,
    input logic                         eoj_sent,
    input logic [            CTX_W-1:0] eoj_ctx
);

  localparam int PORT_CE = 0;
  localparam int PORT_RX = 1;
  localparam int PORT_SYM = 2;

  // Admission
  a_admit_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> ctrl_enable);

  a_admit_is_pop :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid == queue_pop);

  a_admit_head :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_head_valid);

  a_admit_free_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |-> !ctx_valid[admit_ctx]);

  a_admit_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_valid && !queue_head_dead |-> bank_busy != '1);

  a_dead_no_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_valid && queue_head_dead |=> ctx_valid[$past(
      admit_ctx
  )] && !ctx_has_bank[$past(
      admit_ctx
  )] && kill[$past(
      admit_ctx
  )]);

  // Port heads
  a_ce_done_head :
  assert property (@(posedge clk) disable iff (!rst_n) ce_job_done |-> ce_job_valid);

  a_rx_done_head :
  assert property (@(posedge clk) disable iff (!rst_n) rx_job_done |-> rx_job_valid);

  a_sym_done_head :
  assert property (@(posedge clk) disable iff (!rst_n) sym_job_done |-> sym_job_valid);

  a_ce_head_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      ce_job_valid |-> ctx_valid[ce_job_ctx] && !ctx_finished[ce_job_ctx*NUM_PORTS+PORT_CE]);

  a_rx_head_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_job_valid |-> ctx_valid[rx_job_ctx] && !ctx_dir[rx_job_ctx] &&
          !ctx_finished[rx_job_ctx*NUM_PORTS+PORT_RX]);

  a_sym_head_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_job_valid |-> ctx_valid[sym_job_ctx] && ctx_dir[sym_job_ctx] &&
          !ctx_finished[sym_job_ctx*NUM_PORTS+PORT_SYM]);

  // End-of-job beats
  a_eoj_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      eoj_sent |-> (ctx_dir[eoj_ctx] ? (tx_head_valid && tx_head_ctx == eoj_ctx) :
                                       (llr_head_valid && llr_head_ctx == eoj_ctx)));

  a_eoj_formed_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      eoj_formed |-> ctx_valid[eoj_formed_ctx] && !ctx_sent[eoj_formed_ctx]);

  a_eoj_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      eoj_sent |-> ctx_valid[eoj_ctx] && !ctx_sent[eoj_ctx]);

  // Banks and contexts
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [NUM_CTX-1:0] owner;
    always_comb begin
      for (int c = 0; c < NUM_CTX; c++) owner[c] = ctx_has_bank[c] && (ctx_bank[c] == b[0]);
    end

    a_bank_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(owner));

    a_bank_busy_owned :
    assert property (@(posedge clk) disable iff (!rst_n) bank_busy[b] == (owner != '0));
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    a_bank_in_context :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_has_bank[c] |-> ctx_valid[c]);

    a_kill_in_context :
    assert property (@(posedge clk) disable iff (!rst_n) kill[c] |-> ctx_valid[c]);

    // The kill level only drops when the context is freed
    a_kill_held :
    assert property (@(posedge clk) disable iff (!rst_n) kill[c] |=> kill[c] || !ctx_valid[c]);

    a_kill_status :
    assert property (@(posedge clk) disable iff (!rst_n) kill[c] |-> ctx_status[c*4+:4] != 4'd0);

    // A context is freed once, after its end-of-job beat and with no work left
    a_free_after_eoj :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_valid[c] ##1 !ctx_valid[c] |-> $past(
        ctx_sent[c] && !bld_busy_ctx[c] && !out_busy_ctx[c] &&
                                                 (&ctx_finished[c*NUM_PORTS+:NUM_PORTS])
    ));

    a_status_frozen :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_valid[c] && ctx_formed[c] |=> $stable(
        ctx_status[c*4+:4]
    ) || !ctx_valid[c]);

    a_sent_after_formed :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_sent[c] |-> ctx_formed[c]);
  end

  // Bank descriptors
  // A bank's descriptor holds while the same context owns it
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_desc
    logic [NUM_CTX-1:0] owner;
    logic [NUM_CTX-1:0] owner_past;
    logic [ DESC_W-1:0] desc;
    logic [ DESC_W-1:0] desc_past;
    always_comb begin
      for (int c = 0; c < NUM_CTX; c++) owner[c] = ctx_has_bank[c] && (ctx_bank[c] == b[0]);
      desc = (b == 0) ? bank0_desc : bank1_desc;
    end

    always_ff @(posedge clk) begin
      owner_past <= rst_n ? owner : '0;
      desc_past  <= desc;
    end

    a_bank_desc_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        owner_past != '0 && owner == owner_past |-> desc == desc_past);
  end

  // Order queues of the model
  // Every admission is pushed to the queues of the ports its direction uses,
  // and a port's done or an end-of-job beat pops the head, so that the
  // sequencer's heads must follow admission order with no job lost or
  // repeated.
  localparam int ORDER_LLR = 3;
  localparam int ORDER_TX = 4;
  localparam int NUM_ORDERS = 5;

  logic [NUM_CTX-1:0] model_dir;
  logic [NUM_ORDERS-1:0] model_push;
  logic [NUM_ORDERS-1:0] model_pop;
  logic [NUM_ORDERS-1:0] model_valid;
  logic [CTX_W-1:0] model_head[NUM_ORDERS];
  logic [NUM_ORDERS-1:0] head_valid;
  logic [CTX_W-1:0] head_ctx[NUM_ORDERS];

  always_comb begin
    model_push[PORT_CE]   = admit_valid;
    model_push[PORT_RX]   = admit_valid && !head_dir;
    model_push[PORT_SYM]  = admit_valid && head_dir;
    model_push[ORDER_LLR] = admit_valid && !head_dir;
    model_push[ORDER_TX]  = admit_valid && head_dir;
    model_pop[PORT_CE]    = ce_job_done;
    model_pop[PORT_RX]    = rx_job_done;
    model_pop[PORT_SYM]   = sym_job_done;
    model_pop[ORDER_LLR]  = eoj_sent && !model_dir[eoj_ctx];
    model_pop[ORDER_TX]   = eoj_sent && model_dir[eoj_ctx];
    head_valid = {tx_head_valid, llr_head_valid, sym_job_valid, rx_job_valid, ce_job_valid};
    head_ctx[PORT_CE]     = ce_job_ctx;
    head_ctx[PORT_RX]     = rx_job_ctx;
    head_ctx[PORT_SYM]    = sym_job_ctx;
    head_ctx[ORDER_LLR]   = llr_head_ctx;
    head_ctx[ORDER_TX]    = tx_head_ctx;
  end

  for (genvar q = 0; q < NUM_ORDERS; q++) begin : g_order
    logic [CTX_W-1:0] entry[NUM_CTX];
    logic [CTX_W-1:0] write_ptr;
    logic [CTX_W-1:0] read_ptr;
    logic [CTX_W:0] level;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr  <= '0;
        level     <= '0;
      end else begin
        if (model_push[q]) begin
          entry[write_ptr] <= admit_ctx;
          write_ptr <= write_ptr + 1'b1;
        end
        if (model_pop[q]) read_ptr <= read_ptr + 1'b1;
        level <= level + (CTX_W + 1)'(model_push[q]) - (CTX_W + 1)'(model_pop[q]);
      end
    end

    assign model_valid[q] = level != '0;
    assign model_head[q]  = entry[read_ptr];

    a_order_valid :
    assert property (@(posedge clk) disable iff (!rst_n) head_valid[q] == model_valid[q]);

    a_order_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[q] |-> head_ctx[q] == model_head[q]);
  end

  // Job progress of the model
  // A port the job's direction does not use counts as done at admission.
  logic [NUM_CTX-1:0] sent_seen;
  logic [NUM_CTX*NUM_PORTS-1:0] done_seen;
  logic [NUM_CTX-1:0] release_ready;
  logic admissible;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_dir <= '0;
      sent_seen <= '0;
      done_seen <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (admit_valid && admit_ctx == CTX_W'(c)) begin
          model_dir[c] <= head_dir;
          sent_seen[c] <= 1'b0;
          done_seen[c*NUM_PORTS+:NUM_PORTS] <= {!head_dir, head_dir, 1'b0};
        end else begin
          if (eoj_sent && eoj_ctx == CTX_W'(c)) sent_seen[c] <= 1'b1;
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (model_pop[p] && model_head[p] == CTX_W'(c)) done_seen[c*NUM_PORTS+p] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      release_ready[c] = ctx_valid[c] && sent_seen[c] && (&done_seen[c*NUM_PORTS+:NUM_PORTS]) &&
          !bld_busy_ctx[c] && !out_busy_ctx[c];
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_release
    // A context is freed only after its end-of-job beat and every stage,
    // and then in the next cycle
    a_free_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_valid[c] ##1 !ctx_valid[c] |-> $past(release_ready[c]));

    a_free_progress :
    assert property (@(posedge clk) disable iff (!rst_n) release_ready[c] |=> !ctx_valid[c]);
  end

  // The queue head can be taken: enabled, no abort this cycle, a free
  // context, and a free bank unless the job is dead. It waits at most one
  // cycle, the first one after reset while the order queues come out of
  // reset.
  assign admissible = ctrl_enable && queue_head_valid && !abort_valid && ctx_valid != '1 &&
      (queue_head_dead || bank_busy != '1);

  a_admit_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      admissible && !admit_valid |=> !admissible || admit_valid);

endmodule

bind hmd_seq hmd_seq_chk #(
    .DESC_W(`HMD_DESC_W)
) u_seq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl_enable     (ctrl_enable),
    .queue_pop       (queue_pop),
    .queue_head_valid(queue_head_valid),
    .queue_head_dead (queue_head_dead),
    .admit_valid     (admit_valid),
    .admit_ctx       (admit_ctx),
    .abort_valid     (abort_valid),
    .head_dir        (head_dir),
    .bank0_desc      (bank0_desc),
    .bank1_desc      (bank1_desc),
    .bank_busy       (bank_busy),
    .ctx_valid       (ctx_valid),
    .ctx_dir         (ctx_dir),
    .ctx_bank        (ctx_bank_reg),
    .ctx_has_bank    (ctx_has_bank_reg),
    .ctx_status      (ctx_status),
    .ctx_formed      (ctx_formed_reg),
    .ctx_sent        (ctx_sent_reg),
    .ctx_finished    (ctx_finished_reg),
    .kill            (kill),
    .ce_job_valid    (ce_job_valid),
    .ce_job_ctx      (ce_job_ctx),
    .ce_job_done     (ce_job_done),
    .rx_job_valid    (rx_job_valid),
    .rx_job_ctx      (rx_job_ctx),
    .rx_job_done     (rx_job_done),
    .sym_job_valid   (sym_job_valid),
    .sym_job_ctx     (sym_job_ctx),
    .sym_job_done    (sym_job_done),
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
