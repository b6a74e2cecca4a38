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
    parameter CYCLES_W = 16
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire        [           `HMD_NUM_CTX-1:0] kill,
    input  wire        [            `HMD_DESC_W-1:0] bank0_desc,
    input  wire        [            `HMD_DESC_W-1:0] bank1_desc,
    // Gram hand-over
    input  wire                                      gh_valid,
    output wire                                      gh_take,
    input  wire signed [         `HMD_BFP_EXP_W-1:0] gh_f,
    input  wire        [             `HMD_TOK_W-1:0] gh_tok,
    input  wire                                      gh_ce_slot,
    // Group settings
    output wire                                      take,
    output wire                                      flush,
    output wire        [                  GEN_W-1:0] gen,
    output wire        [        `HMD_D_LAYERS_W-1:0] layers,
    output wire signed [         `HMD_BFP_EXP_W-1:0] f,
    output wire        [             NUM_BLOCKS-1:0] blocks,
    output wire                                      dl,
    output wire        [NUM_LAYERS*`HMD_POWER_W-1:0] power,
    output wire                                      take_jacobi,
    output wire        [                NUM_ANT-1:0] take_mask,
    // Factorization status
    input  wire                                      fact_read,
    input  wire        [            ROW_INDEX_W-1:0] fact_col,
    input  wire                                      fact_pass,
    input  wire        [             NUM_LAYERS-1:0] ms_valid,
    input  wire                                      near_singular,
    // Ops, registered
    output wire                                      op_read,
    output wire        [              OP_TYPE_W-1:0] op_type,
    output wire        [            ROW_INDEX_W-1:0] op_row,
    output wire                                      op_pass,
    output wire        [                CHUNK_W-1:0] op_chunk,
    output wire        [               OP_TAG_W-1:0] op_tag,
    output wire                                      op_sub,
    output wire                                      op_bwd,
    output wire                                      op_row_last,
    output wire                                      op_dd_last,
    output wire                                      op_ceb_last,
    // Substitution progress
    input  wire                                      z_we,
    input  wire        [                CHUNK_W-1:0] z_chunk,
    input  wire                                      ceb_done,
    input  wire                                      dd_done,
    input  wire        [        NUM_LAYERS*DD_W-1:0] dd_vec,
    input  wire                                      w_done,
    // Jacobi build progress
    input  wire                                      jacobi_read_done,
    input  wire                                      jacobi_dd_ready,
    input  wire        [        NUM_LAYERS*DD_W-1:0] jacobi_dd_vec,
    input  wire                                      jacobi_written,
    // Channel-estimate slot
    output wire                                      ceb_rd_slot,
    output wire                                      ceb_release,
    // W slot
    output wire                                      bld_claim,
    output wire                                      bld_claimed,
    input  wire                                      bld_slot_free,
    input  wire                                      bld_claim_slot,
    output wire                                      bld_rec_we,
    output wire                                      bld_rec_slot,
    output wire        [             `HMD_REC_W-1:0] bld_rec,
    output wire                                      bld_slot,
    output wire                                      bld_ns_set,
    output wire                                      bld_done,
    output wire                                      bld_abandon,
    // Parameter step
    output wire                                      prm_req_valid,
    input  wire                                      prm_req_ready,
    output wire                                      prm_req_slot,
    output wire        [            ROW_INDEX_W-1:0] prm_req_layer,
    output wire        [                   DD_W-1:0] prm_req_dd,
    output wire                                      prm_req_last,
    output wire signed [         `HMD_BFP_EXP_W-1:0] prm_req_f,
    output wire        [           `HMD_D_REG_W-1:0] prm_req_reg,
    output wire        [          `HMD_D_LLRS_W-1:0] prm_req_llrs,
    output wire        [             `HMD_CTX_W-1:0] prm_req_ctx,
    // Sequencer
    output wire                                      bld_group_done,
    output wire        [             `HMD_CTX_W-1:0] bld_group_ctx,
    output wire                                      bld_group_last,
    output wire        [           `HMD_NUM_CTX-1:0] chol_busy_ctx,
    output wire        [               CYCLES_W-1:0] build_pending_cycles
);

  localparam ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;
  localparam POS_W = 7;
  localparam BLOCK_COUNT_W = 3;
  localparam ELEMENT_W = 4;
  localparam DEMAP_WAYS_W = 2;
  localparam [ELEMENT_W-1:0] ESTIMATE_CYCLES = 4'd2;
  localparam LANE_W = $clog2(`HMD_LANES);

  // Build time estimate for the CE gate: pivots, rows and a fixed tail
  // that covers the forward tail, the last W writes and the parameter step.
  localparam [CYCLES_W-1:0] PIVOT_CYCLES = 16'd17;
  localparam [CYCLES_W-1:0] TAIL_CYCLES = 16'd50;
  localparam [CYCLES_W-1:0] PRECODE_CYCLES = 16'd30;
  localparam [CYCLES_W-1:0] APPLY_UNIT = 16'd168;

  // A Jacobi build writes one W row a cycle, the antenna blocks and R, and
  // waits for the pivots before the parameter step.
  localparam [CYCLES_W-1:0] JACOBI_TAIL_CYCLES = 16'd30;
  localparam [CYCLES_W-1:0] LAYER_ROWS = NUM_LAYERS[CYCLES_W-1:0];

  genvar unit;

  // Group state
  reg busy_reg;
  reg [GEN_W-1:0] gen_reg;
  reg [`HMD_TOK_W-1:0] tok_reg;
  reg signed [`HMD_BFP_EXP_W-1:0] f_reg;
  reg [`HMD_D_LAYERS_W-1:0] layers_reg;
  reg [NUM_BLOCKS-1:0] blocks_reg;
  reg ce_slot_reg;
  reg [`HMD_D_REG_W-1:0] reg_value_reg;
  reg [`HMD_D_LLRS_W-1:0] llr_scale_reg;
  reg [`HMD_D_MOD_W-1:0] mod_reg;
  reg dir_reg;
  reg mode_reg;
  reg jacobi_reg;
  reg [`HMD_D_ITER_W-1:0] iter_reg;
  reg [`HMD_D_JW_W-1:0] weight_reg;
  reg outsel_reg;
  reg [`HMD_D_GSIZE_W-1:0] gsize_reg;
  reg [NUM_LAYERS*`HMD_POWER_W-1:0] power_reg;

  wire [`HMD_DESC_W-1:0] desc;
  wire [`HMD_CTX_W-1:0] gh_ctx;
  wire [`HMD_CTX_W-1:0] ctx;
  wire abort;
  wire complete;

  assign desc        = gh_tok[`HMD_T_BANK_BIT] ? bank1_desc : bank0_desc;
  assign gh_ctx      = gh_tok[`HMD_T_CTX_LSB+:2];
  assign ctx         = tok_reg[`HMD_T_CTX_LSB+:2];
  assign gh_take     = !busy_reg && gh_valid && !kill[gh_ctx];
  assign abort       = busy_reg && kill[ctx];

  assign take        = gh_take;
  assign flush       = abort;
  assign gen         = gen_reg;
  assign layers      = layers_reg;
  assign f           = f_reg;
  assign blocks      = blocks_reg;
  assign dl          = dir_reg;
  assign power       = power_reg;

  // An uplink group in Jacobi mode runs the Jacobi build beside the
  // factorization
  assign take_jacobi = desc[`HMD_D_MODE_BIT] && !desc[`HMD_D_DIR_BIT];
  assign take_mask   = desc[`HMD_D_MASK_LSB+:NUM_ANT];

  // A Jacobi group is factored as well, and a clamped pivot sends it down
  // the exact path once its Jacobi writes are finished
  wire pivots_done;
  wire jacobi_kept;
  wire fallback;

  assign pivots_done = ms_valid[layers_reg[ROW_W-1:0]-1'b1];
  assign jacobi_kept = jacobi_reg && pivots_done && !near_singular;
  assign fallback    = jacobi_reg && pivots_done && near_singular;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      gen_reg  <= {GEN_W{1'b0}};
    end else if (gh_take) begin
      busy_reg <= 1'b1;
      gen_reg  <= gen_reg + 1'b1;
    end else if (abort || complete) begin
      busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (gh_take) begin
      tok_reg       <= gh_tok;
      f_reg         <= gh_f;
      ce_slot_reg   <= gh_ce_slot;
      layers_reg    <= desc[`HMD_D_LAYERS_LSB+:`HMD_D_LAYERS_W];
      reg_value_reg <= desc[`HMD_D_REG_LSB+:`HMD_D_REG_W];
      llr_scale_reg <= desc[`HMD_D_LLRS_LSB+:`HMD_D_LLRS_W];
      mod_reg       <= desc[`HMD_D_MOD_LSB+:`HMD_D_MOD_W];
      dir_reg       <= desc[`HMD_D_DIR_BIT];
      mode_reg      <= desc[`HMD_D_MODE_BIT];
      jacobi_reg    <= take_jacobi;
      iter_reg      <= desc[`HMD_D_ITER_LSB+:`HMD_D_ITER_W];
      weight_reg    <= desc[`HMD_D_JW_LSB+:`HMD_D_JW_W];
      outsel_reg    <= desc[`HMD_D_OUTSEL_BIT];
      gsize_reg     <= desc[`HMD_D_GSIZE_LSB+:`HMD_D_GSIZE_W];
      power_reg     <= desc[`HMD_D_POWER_LSB+:NUM_LAYERS*`HMD_POWER_W];
    end
  end

  // A block is active when any of its antennas is enabled
  generate
    for (unit = 0; unit < NUM_BLOCKS; unit = unit + 1) begin : g_block
      always @(posedge clk) begin
        if (gh_take) begin
          blocks_reg[unit] <= |desc[`HMD_D_MASK_LSB+`HMD_LANES*unit+:`HMD_LANES];
        end
      end
    end
  endgenerate


  // Op schedule
  reg fallback_reg;
  reg claimed_reg;

  wire fallback_start;
  wire [BLOCK_COUNT_W-1:0] block_count;
  wire [POS_W-1:0] row_period;

  assign fallback_start = busy_reg && fallback && jacobi_written && !fallback_reg;

  always @(posedge clk) begin
    if (!rst_n || abort || gh_take) begin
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
      .flush         (abort),
      .gh_take       (gh_take),
      .take_jacobi   (take_jacobi),
      .fallback_start(fallback_start),
      .busy          (busy_reg),
      .claimed       (claimed_reg),
      .gen           (gen_reg),
      .layers        (layers_reg),
      .dir           (dir_reg),
      .blocks        (blocks_reg),
      .fact_read     (fact_read),
      .fact_col      (fact_col),
      .fact_pass     (fact_pass),
      .ms_valid      (ms_valid),
      .z_we          (z_we),
      .z_chunk       (z_chunk),
      .op_read       (op_read),
      .op_type       (op_type),
      .op_row        (op_row),
      .op_pass       (op_pass),
      .op_chunk      (op_chunk),
      .op_tag        (op_tag),
      .op_sub        (op_sub),
      .op_bwd        (op_bwd),
      .op_row_last   (op_row_last),
      .op_dd_last    (op_dd_last),
      .op_ceb_last   (op_ceb_last),
      .active_blocks (block_count),
      .row_cycles    (row_period)
  );

  // Channel-estimate slot
  // A Jacobi group keeps the estimates until it knows it needs no exact path
  reg  ce_released_reg;
  reg  release_reg;

  wire ce_done;

  assign ce_done = ceb_done || (jacobi_kept && jacobi_read_done);

  always @(posedge clk) begin
    if (!rst_n) begin
      ce_released_reg <= 1'b0;
      release_reg     <= 1'b0;
    end else begin
      release_reg <= (abort && !ce_released_reg) || (busy_reg && !abort && ce_done && !ce_released_reg);
      if (gh_take) begin
        ce_released_reg <= 1'b0;
      end else if (abort || (busy_reg && ce_done)) begin
        ce_released_reg <= 1'b1;
      end
    end
  end

  assign ceb_rd_slot = ce_slot_reg;
  assign ceb_release = release_reg;

  // W slot claim, record and completion
  reg  slot_reg;
  reg  record_reg;
  reg  ns_set_reg;
  reg  ns_sent_reg;
  reg  done_reg;
  reg  done_sent_reg;
  reg  abandon_reg;

  wire claim;

  // A Jacobi group claims at once, and a clamped pivot raises its flag after
  // the record
  assign claim = busy_reg && !abort && !claimed_reg && (jacobi_reg || pivots_done) && bld_slot_free;

  // The W rows are done when the exact path or the kept Jacobi build is
  wire written;

  assign written = w_done || (jacobi_kept && jacobi_written);

  always @(posedge clk) begin
    if (!rst_n) begin
      claimed_reg   <= 1'b0;
      record_reg    <= 1'b0;
      ns_set_reg    <= 1'b0;
      ns_sent_reg   <= 1'b0;
      done_reg      <= 1'b0;
      done_sent_reg <= 1'b0;
      abandon_reg   <= 1'b0;
    end else begin
      record_reg  <= claim;
      ns_set_reg  <= (record_reg || claimed_reg) && near_singular && !ns_set_reg && !ns_sent_reg && !abort;
      done_reg    <= written && !done_reg && !done_sent_reg && !abort;
      abandon_reg <= abort && claimed_reg && !done_sent_reg;
      if (gh_take || abort) begin
        claimed_reg   <= 1'b0;
        done_sent_reg <= 1'b0;
        ns_sent_reg   <= 1'b0;
      end else begin
        if (ns_set_reg) begin
          ns_sent_reg <= 1'b1;
        end
        if (claim) begin
          claimed_reg <= 1'b1;
        end
        if (done_reg) begin
          done_sent_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (claim) begin
      slot_reg <= bld_claim_slot;
    end
  end

  reg [`HMD_REC_W-1:0] record;

  always @(*) begin
    record = {`HMD_REC_W{1'b0}};
    record[`HMD_R_CTX_LSB+:2] = ctx;
    record[`HMD_R_TAG_LSB+:8] = tok_reg[`HMD_T_TAG_LSB+:8];
    record[`HMD_R_GROUP_LSB+:10] = tok_reg[`HMD_T_GROUP_LSB+:10];
    record[`HMD_R_FIRST_BIT] = tok_reg[`HMD_T_FIRST_BIT];
    record[`HMD_R_LAST_BIT] = tok_reg[`HMD_T_LAST_BIT];
    record[`HMD_R_DIR_BIT] = dir_reg;
    record[`HMD_R_MODE_BIT] = mode_reg;
    record[`HMD_R_LAYERS_LSB+:5] = layers_reg;
    record[`HMD_R_BLOCKS_LSB+:NUM_BLOCKS] = blocks_reg;
    record[`HMD_R_MOD_LSB+:32] = mod_reg;
    record[`HMD_R_OUTSEL_BIT] = outsel_reg;
    record[`HMD_R_NS_BIT] = near_singular;
    record[`HMD_R_GSIZE_LSB+:2] = gsize_reg;
    if (jacobi_reg) begin
      record[`HMD_R_ITER_LSB+:`HMD_R_ITER_W] = iter_reg;
      record[`HMD_R_JW_LSB+:`HMD_R_JW_W] = weight_reg;
    end
  end

  assign bld_claim    = claim;
  assign bld_claimed  = claimed_reg;
  assign bld_rec_we   = record_reg && !abort;
  assign bld_rec_slot = slot_reg;
  assign bld_rec      = record;
  assign bld_slot     = slot_reg;
  assign bld_ns_set   = ns_set_reg;
  assign bld_done     = done_reg;
  assign bld_abandon  = abandon_reg;

  // Parameter step requests, one layer at a time once dd is known
  reg dd_ready_reg;
  reg prm_valid_reg;
  reg prm_last_reg;
  reg prm_finished_reg;
  reg [ROW_INDEX_W-1:0] prm_layer_reg;
  reg [DD_W-1:0] prm_dd_reg;
  reg [`HMD_D_LAYERS_W-1:0] prm_next_reg;

  wire prm_load;
  wire prm_accept;

  assign prm_accept = prm_valid_reg && prm_req_ready;
  assign prm_load = busy_reg && !abort && !dir_reg && dd_ready_reg && claimed_reg && (prm_next_reg < layers_reg)
      && (!prm_valid_reg || prm_req_ready);

  always @(posedge clk) begin
    if (!rst_n || abort || gh_take) begin
      dd_ready_reg     <= 1'b0;
      prm_valid_reg    <= 1'b0;
      prm_finished_reg <= 1'b0;
      prm_next_reg     <= {`HMD_D_LAYERS_W{1'b0}};
    end else begin
      if (dd_done || (jacobi_kept && jacobi_dd_ready)) begin
        dd_ready_reg <= 1'b1;
      end

      if (prm_load) begin
        prm_valid_reg <= 1'b1;
        prm_next_reg  <= prm_next_reg + 1'b1;
      end else if (prm_accept) begin
        prm_valid_reg <= 1'b0;
      end

      if (prm_accept && prm_last_reg) begin
        prm_finished_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (prm_load) begin
      prm_layer_reg <= prm_next_reg[ROW_INDEX_W-1:0];
      prm_dd_reg    <= jacobi_kept ? jacobi_dd_vec[prm_next_reg[ROW_W-1:0]*DD_W+:DD_W]
          : dd_vec[prm_next_reg[ROW_W-1:0]*DD_W+:DD_W];
      prm_last_reg <= (prm_next_reg == layers_reg - 1'b1);
    end
  end

  assign prm_req_valid = prm_valid_reg;
  assign prm_req_slot  = slot_reg;
  assign prm_req_layer = prm_layer_reg;
  assign prm_req_dd    = prm_dd_reg;
  assign prm_req_last  = prm_last_reg;
  assign prm_req_f     = f_reg;
  assign prm_req_reg   = reg_value_reg;
  assign prm_req_llrs  = llr_scale_reg;
  assign prm_req_ctx   = ctx;

  // Group completion
  reg group_done_reg;
  reg [`HMD_CTX_W-1:0] group_ctx_reg;
  reg group_last_reg;

  // A downlink group has no parameter step
  assign complete = busy_reg && !abort && done_sent_reg && (prm_finished_reg || dir_reg) && ce_released_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      group_done_reg <= 1'b0;
    end else begin
      group_done_reg <= abort || complete;
    end
  end

  always @(posedge clk) begin
    group_ctx_reg  <= ctx;
    group_last_reg <= tok_reg[`HMD_T_LAST_BIT];
  end

  assign bld_group_done = group_done_reg;
  assign bld_group_ctx  = group_ctx_reg;
  assign bld_group_last = group_last_reg;
  assign chol_busy_ctx  = busy_reg ? ({{(`HMD_NUM_CTX - 1) {1'b0}}, 1'b1} << ctx) : {`HMD_NUM_CTX{1'b0}};

  // Pending build and apply cycles of the group in build
  reg [CYCLES_W-1:0] remaining_reg;
  reg [CYCLES_W-1:0] apply_reg;
  reg estimate_reg;

  wire [CYCLES_W-1:0] pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      estimate_reg <= 1'b0;
    end else begin
      estimate_reg <= gh_take;
    end
  end

  // Cycles of the apply array per resource element
  wire [ELEMENT_W-1:0] demap_cycles;
  wire [ELEMENT_W-1:0] matrix_cycles;
  wire [ELEMENT_W-1:0] element_cycles;

  assign demap_cycles = {1'b0, layers_reg[`HMD_D_LAYERS_W-1:DEMAP_WAYS_W]}
      + {{(ELEMENT_W - 1) {1'b0}}, |layers_reg[DEMAP_WAYS_W-1:0]};
  assign matrix_cycles = {{(ELEMENT_W - BLOCK_COUNT_W) {1'b0}}, block_count}
      + (jacobi_reg ? {{(ELEMENT_W - `HMD_D_ITER_W) {1'b0}}, iter_reg} + ESTIMATE_CYCLES : {ELEMENT_W{1'b0}});
  assign element_cycles = (!dir_reg && (demap_cycles > matrix_cycles)) ? demap_cycles : matrix_cycles;

  // Widen the counts to the cycle width
  wire [CYCLES_W-1:0] layer_count;
  wire [CYCLES_W-1:0] block_total;
  wire [CYCLES_W-1:0] row_cycles;
  wire [CYCLES_W-1:0] element_total;

  assign layer_count   = {{(CYCLES_W - `HMD_D_LAYERS_W) {1'b0}}, layers_reg};
  assign block_total   = {{(CYCLES_W - BLOCK_COUNT_W) {1'b0}}, block_count};
  assign row_cycles    = {{(CYCLES_W - POS_W) {1'b0}}, row_period};
  assign element_total = {{(CYCLES_W - ELEMENT_W) {1'b0}}, element_cycles};

  wire [CYCLES_W-1:0] jacobi_rows;
  wire [CYCLES_W-1:0] jacobi_pivots;

  assign jacobi_rows   = LAYER_ROWS * (block_total + 1'b1);
  assign jacobi_pivots = PIVOT_CYCLES * layer_count;

  always @(posedge clk) begin
    if (estimate_reg) begin
      if (jacobi_reg) begin
        remaining_reg <= ((jacobi_rows > jacobi_pivots) ? jacobi_rows : jacobi_pivots) + JACOBI_TAIL_CYCLES;
      end else begin
        remaining_reg <= PIVOT_CYCLES * layer_count + row_cycles * layer_count + TAIL_CYCLES
            + (dir_reg ? PRECODE_CYCLES + (block_total << LANE_W) : {CYCLES_W{1'b0}});
      end
      apply_reg <= (APPLY_UNIT * element_total) << gsize_reg;
    end else if (remaining_reg != {CYCLES_W{1'b0}}) begin
      remaining_reg <= remaining_reg - 1'b1;
    end
  end

  assign pending = remaining_reg + apply_reg;
  // Report the most work while the estimate is formed, so that the estimate
  // gate never sees a gap between the Gram stage and the build.
  assign build_pending_cycles = !busy_reg ? {CYCLES_W{1'b0}} : estimate_reg ? {CYCLES_W{1'b1}} : pending;

  // Unused token fields
  wire unused_ctrl;

  assign unused_ctrl = &{1'b0, tok_reg[`HMD_T_BANK_BIT], tok_reg[`HMD_T_SEQ_LSB+:4], desc};

endmodule

