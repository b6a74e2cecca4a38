// Job sequencer

`include "hmd_defs.vh"

module hmd_seq (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    ctrl_enable,
    input  wire                                    queue_head_valid,
    input  wire [                 `HMD_DESC_W-1:0] queue_head_desc,
    input  wire                                    queue_head_dead,
    output wire                                    queue_pop,
    input  wire                                    abort_valid,
    input  wire [                `HMD_U_TAG_W-1:0] abort_tag,
    output wire                                    admit_valid,
    output wire [                  `HMD_CTX_W-1:0] admit_ctx,
    output wire [                 `HMD_DESC_W-1:0] bank0_desc,
    output wire [                 `HMD_DESC_W-1:0] bank1_desc,
    output wire [              `HMD_NUM_BANKS-1:0] bank_busy,
    output wire [                `HMD_NUM_CTX-1:0] ctx_valid,
    output wire [   `HMD_NUM_CTX*`HMD_U_TAG_W-1:0] ctx_tag,
    output wire [                `HMD_NUM_CTX-1:0] ctx_dir,
    output wire [`HMD_NUM_CTX*`HMD_U_STATUS_W-1:0] ctx_status,
    output wire [                `HMD_NUM_CTX-1:0] kill,
    output wire                                    ce_job_valid,
    output wire [                  `HMD_CTX_W-1:0] ce_job_ctx,
    output wire                                    ce_job_bank,
    input  wire                                    ce_job_done,
    output wire                                    rx_job_valid,
    output wire [                  `HMD_CTX_W-1:0] rx_job_ctx,
    output wire                                    rx_job_bank,
    input  wire                                    rx_job_done,
    output wire                                    sym_job_valid,
    output wire [                  `HMD_CTX_W-1:0] sym_job_ctx,
    output wire                                    sym_job_bank,
    input  wire                                    sym_job_done,
    input  wire                                    ce_err_valid,
    input  wire [                  `HMD_CTX_W-1:0] ce_err_ctx,
    input  wire [             `HMD_U_STATUS_W-1:0] ce_err_status,
    input  wire                                    rx_err_valid,
    input  wire [                  `HMD_CTX_W-1:0] rx_err_ctx,
    input  wire [             `HMD_U_STATUS_W-1:0] rx_err_status,
    input  wire                                    sym_err_valid,
    input  wire [                  `HMD_CTX_W-1:0] sym_err_ctx,
    input  wire [             `HMD_U_STATUS_W-1:0] sym_err_status,
    input  wire [                `HMD_NUM_CTX-1:0] bld_busy_ctx,
    input  wire [                `HMD_NUM_CTX-1:0] out_busy_ctx,
    output wire                                    llr_head_valid,
    output wire [                  `HMD_CTX_W-1:0] llr_head_ctx,
    output wire                                    tx_head_valid,
    output wire [                  `HMD_CTX_W-1:0] tx_head_ctx,
    input  wire                                    eoj_formed,
    input  wire [                  `HMD_CTX_W-1:0] eoj_formed_ctx,
    input  wire                                    eoj_sent,
    input  wire [                  `HMD_CTX_W-1:0] eoj_ctx
);

  localparam NUM_CTX = `HMD_NUM_CTX;
  localparam NUM_BANKS = `HMD_NUM_BANKS;
  localparam CTX_WIDTH = `HMD_CTX_W;
  localparam DESC_WIDTH = `HMD_DESC_W;
  localparam TAG_WIDTH = `HMD_U_TAG_W;
  localparam STATUS_WIDTH = `HMD_U_STATUS_W;
  localparam NUM_PORTS = `HMD_NUM_PORTS;
  localparam PORT_CE = 0;
  localparam PORT_RX = 1;
  localparam PORT_SYM = 2;
  localparam ORDER_LLR = 3;
  localparam ORDER_TX = 4;
  localparam NUM_ORDERS = 5;
  localparam ORDER_DEPTH = NUM_CTX;
  localparam ORDER_LEVEL_WIDTH = 3;

  // Context state
  reg  [                     NUM_CTX-1:0] ctx_valid_reg;
  reg  [           NUM_CTX*TAG_WIDTH-1:0] ctx_tag_reg;
  reg  [                     NUM_CTX-1:0] ctx_dir_reg;
  reg  [                     NUM_CTX-1:0] ctx_bank_reg;
  reg  [                     NUM_CTX-1:0] ctx_has_bank_reg;
  reg  [        NUM_CTX*STATUS_WIDTH-1:0] ctx_status_reg;
  reg  [                     NUM_CTX-1:0] ctx_kill_reg;
  reg  [                     NUM_CTX-1:0] ctx_formed_reg;
  reg  [                     NUM_CTX-1:0] ctx_sent_reg;
  reg  [           NUM_CTX*NUM_PORTS-1:0] ctx_finished_reg;

  // Bank state
  reg  [                   NUM_BANKS-1:0] bank_busy_reg;
  reg  [                  DESC_WIDTH-1:0] bank_desc_reg    [0:NUM_BANKS-1];

  // Admission
  reg  [                   CTX_WIDTH-1:0] free_ctx;
  reg                                     ctx_available;
  reg                                     free_bank;
  reg                                     bank_available;
  wire                                    head_dir;
  wire                                    order_ready;
  wire                                    admit;

  // Per-context events
  reg  [                     NUM_CTX-1:0] frozen;
  reg  [                     NUM_CTX-1:0] abort_hit;
  reg  [           NUM_CTX*NUM_PORTS-1:0] error_hit;
  reg  [           NUM_CTX*NUM_PORTS-1:0] port_done;
  reg  [                     NUM_CTX-1:0] finished_all;
  reg  [                     NUM_CTX-1:0] bank_release;
  reg  [                     NUM_CTX-1:0] ctx_free;

  // Order queues: ingest ports, then output ports
  wire [                  NUM_ORDERS-1:0] order_push;
  wire [                  NUM_ORDERS-1:0] order_push_ready;
  wire [                  NUM_ORDERS-1:0] order_valid;
  wire [                  NUM_ORDERS-1:0] order_pop;
  wire [        NUM_ORDERS*CTX_WIDTH-1:0] order_ctx;
  wire [NUM_ORDERS*ORDER_LEVEL_WIDTH-1:0] order_level;
  wire [                   NUM_PORTS-1:0] job_done;
  wire [         NUM_PORTS*CTX_WIDTH-1:0] err_ctx;
  wire [                   NUM_PORTS-1:0] err_valid;

  genvar q;

  assign job_done  = {sym_job_done, rx_job_done, ce_job_done};
  assign err_valid = {sym_err_valid, rx_err_valid, ce_err_valid};
  assign err_ctx   = {sym_err_ctx, rx_err_ctx, ce_err_ctx};

  // Pick the lowest free context and bank
  always @(*) begin : pick_free
    integer c;
    free_ctx      = {CTX_WIDTH{1'b0}};
    ctx_available = 1'b0;
    for (c = NUM_CTX - 1; c >= 0; c = c - 1) begin
      if (!ctx_valid_reg[c]) begin
        free_ctx      = c[CTX_WIDTH-1:0];
        ctx_available = 1'b1;
      end
    end

    free_bank      = bank_busy_reg[0];
    bank_available = bank_busy_reg != {NUM_BANKS{1'b1}};
  end

  // Admission
  // An abort write holds admission for its cycle, so that an abort of the
  // queue head either marks it dead or finds it in a context.
  assign head_dir = queue_head_desc[`HMD_D_DIR_BIT];
  assign order_ready = &order_push_ready;
  assign admit = ctrl_enable && queue_head_valid && !abort_valid && ctx_available &&
      (queue_head_dead || bank_available) && order_ready;

  // Context events
  // The status of a context is frozen once egress has formed its end-of-job
  // beat, so that the beat and the completion record always agree.
  always @(*) begin : context_events
    integer c;
    integer p;
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      frozen[c] = ctx_formed_reg[c] || (eoj_formed && (eoj_formed_ctx == c[CTX_WIDTH-1:0]));
      abort_hit[c] = abort_valid && ctx_valid_reg[c] && !ctx_kill_reg[c] && !frozen[c] &&
          (ctx_tag_reg[c*TAG_WIDTH+:TAG_WIDTH] == abort_tag);
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        error_hit[c*NUM_PORTS+p] = err_valid[p] && ctx_valid_reg[c] && !ctx_kill_reg[c] &&
            !frozen[c] && (err_ctx[p*CTX_WIDTH+:CTX_WIDTH] == c[CTX_WIDTH-1:0]);
        port_done[c*NUM_PORTS+p] = job_done[p] && order_valid[p] &&
            (order_ctx[p*CTX_WIDTH+:CTX_WIDTH] == c[CTX_WIDTH-1:0]);
      end
      finished_all[c] = &ctx_finished_reg[c*NUM_PORTS+:NUM_PORTS];
      bank_release[c] = ctx_has_bank_reg[c] && finished_all[c] && !bld_busy_ctx[c];
      ctx_free[c] = ctx_valid_reg[c] && ctx_sent_reg[c] && finished_all[c] &&
          !bld_busy_ctx[c] && !out_busy_ctx[c];
    end
  end

  // Context registers
  always @(posedge clk) begin : context_state
    integer c;
    integer p;
    if (!rst_n) begin
      ctx_valid_reg    <= {NUM_CTX{1'b0}};
      ctx_has_bank_reg <= {NUM_CTX{1'b0}};
      ctx_kill_reg     <= {NUM_CTX{1'b0}};
      ctx_formed_reg   <= {NUM_CTX{1'b0}};
      ctx_sent_reg     <= {NUM_CTX{1'b0}};
      ctx_finished_reg <= {NUM_CTX * NUM_PORTS{1'b0}};
      ctx_status_reg   <= {NUM_CTX * STATUS_WIDTH{1'b0}};
      ctx_tag_reg      <= {NUM_CTX * TAG_WIDTH{1'b0}};
      ctx_dir_reg      <= {NUM_CTX{1'b0}};
      ctx_bank_reg     <= {NUM_CTX{1'b0}};
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (admit && (free_ctx == c[CTX_WIDTH-1:0])) begin
          // Take the queue head
          ctx_valid_reg[c] <= 1'b1;
          ctx_tag_reg[c*TAG_WIDTH+:TAG_WIDTH] <= queue_head_desc[`HMD_D_TAG_LSB+:TAG_WIDTH];
          ctx_dir_reg[c] <= head_dir;
          ctx_bank_reg[c] <= free_bank;
          ctx_has_bank_reg[c] <= !queue_head_dead;
          ctx_kill_reg[c] <= queue_head_dead;
          ctx_status_reg[c*STATUS_WIDTH+:STATUS_WIDTH] <= queue_head_dead ? `HMD_ST_ABORT :
              `HMD_ST_OK;
          ctx_formed_reg[c] <= 1'b0;
          ctx_sent_reg[c] <= 1'b0;
          ctx_finished_reg[c*NUM_PORTS+PORT_CE] <= 1'b0;
          ctx_finished_reg[c*NUM_PORTS+PORT_RX] <= head_dir != `HMD_DIR_UL;
          ctx_finished_reg[c*NUM_PORTS+PORT_SYM] <= head_dir != `HMD_DIR_DL;
        end else begin
          // End the job on the first event, an abort before any port error
          // and a lower port before a higher one
          if (abort_hit[c]) begin
            ctx_kill_reg[c] <= 1'b1;
            ctx_status_reg[c*STATUS_WIDTH+:STATUS_WIDTH] <= `HMD_ST_ABORT;
          end else if (error_hit[c*NUM_PORTS+PORT_CE]) begin
            ctx_kill_reg[c] <= 1'b1;
            ctx_status_reg[c*STATUS_WIDTH+:STATUS_WIDTH] <= ce_err_status;
          end else if (error_hit[c*NUM_PORTS+PORT_RX]) begin
            ctx_kill_reg[c] <= 1'b1;
            ctx_status_reg[c*STATUS_WIDTH+:STATUS_WIDTH] <= rx_err_status;
          end else if (error_hit[c*NUM_PORTS+PORT_SYM]) begin
            ctx_kill_reg[c] <= 1'b1;
            ctx_status_reg[c*STATUS_WIDTH+:STATUS_WIDTH] <= sym_err_status;
          end

          // Track the ports and the end-of-job beat
          for (p = 0; p < NUM_PORTS; p = p + 1) begin
            if (port_done[c*NUM_PORTS+p]) begin
              ctx_finished_reg[c*NUM_PORTS+p] <= 1'b1;
            end
          end

          if (eoj_formed && (eoj_formed_ctx == c[CTX_WIDTH-1:0])) begin
            ctx_formed_reg[c] <= 1'b1;
          end

          if (eoj_sent && (eoj_ctx == c[CTX_WIDTH-1:0])) begin
            ctx_sent_reg[c] <= 1'b1;
          end

          if (bank_release[c]) begin
            ctx_has_bank_reg[c] <= 1'b0;
          end

          // Free the context once every stage has let go of the job
          if (ctx_free[c]) begin
            ctx_valid_reg[c] <= 1'b0;
            ctx_kill_reg[c]  <= 1'b0;
          end
        end
      end
    end
  end

  // Bank registers
  always @(posedge clk) begin : bank_state
    integer c;
    if (!rst_n) begin
      bank_busy_reg <= {NUM_BANKS{1'b0}};
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (bank_release[c]) begin
          bank_busy_reg[ctx_bank_reg[c]] <= 1'b0;
        end
      end
      if (admit && !queue_head_dead) begin
        bank_busy_reg[free_bank] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (admit && !queue_head_dead) begin
      bank_desc_reg[free_bank] <= queue_head_desc;
    end
  end

  // Order queues
  // Every admitted job, dead ones included, passes through the order queues
  // of the ports it uses, so that ingest opens its windows and egress sends
  // its end-of-job beat in queue order.
  assign order_push[PORT_CE] = admit;
  assign order_push[PORT_RX] = admit && (head_dir == `HMD_DIR_UL);
  assign order_push[PORT_SYM] = admit && (head_dir == `HMD_DIR_DL);
  assign order_push[ORDER_LLR] = admit && (head_dir == `HMD_DIR_UL);
  assign order_push[ORDER_TX] = admit && (head_dir == `HMD_DIR_DL);

  assign order_pop[NUM_PORTS-1:0] = job_done;
  assign order_pop[ORDER_LLR] = eoj_sent && (ctx_dir_reg[eoj_ctx] == `HMD_DIR_UL);
  assign order_pop[ORDER_TX] = eoj_sent && (ctx_dir_reg[eoj_ctx] == `HMD_DIR_DL);

  generate
    for (q = 0; q < NUM_ORDERS; q = q + 1) begin : g_order
      hmd_fifo #(
          .DEPTH(ORDER_DEPTH),
          .WIDTH(CTX_WIDTH)
      ) u_order (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(order_push[q]),
          .s_ready(order_push_ready[q]),
          .s_data (free_ctx),
          .m_valid(order_valid[q]),
          .m_ready(order_pop[q]),
          .m_data (order_ctx[q*CTX_WIDTH+:CTX_WIDTH]),
          .level  (order_level[q*ORDER_LEVEL_WIDTH+:ORDER_LEVEL_WIDTH])
      );
    end
  endgenerate

  // Outputs
  assign queue_pop      = admit;
  assign admit_valid    = admit;
  assign admit_ctx      = free_ctx;

  assign bank0_desc     = bank_desc_reg[0];
  assign bank1_desc     = bank_desc_reg[1];
  assign bank_busy      = bank_busy_reg;

  assign ctx_valid      = ctx_valid_reg;
  assign ctx_tag        = ctx_tag_reg;
  assign ctx_dir        = ctx_dir_reg;
  assign ctx_status     = ctx_status_reg;
  assign kill           = ctx_kill_reg;

  assign ce_job_valid   = order_valid[PORT_CE];
  assign ce_job_ctx     = order_ctx[PORT_CE*CTX_WIDTH+:CTX_WIDTH];
  assign ce_job_bank    = ctx_bank_reg[ce_job_ctx];
  assign rx_job_valid   = order_valid[PORT_RX];
  assign rx_job_ctx     = order_ctx[PORT_RX*CTX_WIDTH+:CTX_WIDTH];
  assign rx_job_bank    = ctx_bank_reg[rx_job_ctx];
  assign sym_job_valid  = order_valid[PORT_SYM];
  assign sym_job_ctx    = order_ctx[PORT_SYM*CTX_WIDTH+:CTX_WIDTH];
  assign sym_job_bank   = ctx_bank_reg[sym_job_ctx];

  assign llr_head_valid = order_valid[ORDER_LLR];
  assign llr_head_ctx   = order_ctx[ORDER_LLR*CTX_WIDTH+:CTX_WIDTH];
  assign tx_head_valid  = order_valid[ORDER_TX];
  assign tx_head_ctx    = order_ctx[ORDER_TX*CTX_WIDTH+:CTX_WIDTH];

  // Unused outputs
  wire unused_level;
  assign unused_level = ^order_level;

endmodule
