// Cholesky group control and op schedule

`include "hmd_defs.vh"

module hmd_chol_ctrl #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter SLOTS = NUM_LAYERS / 2,
    parameter NUM_BLOCKS = NUM_ANT / 16,
    parameter CHUNKS = (NUM_ANT + NUM_LAYERS) / SLOTS,
    parameter CHUNK_W = $clog2(CHUNKS)
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire        [                        3:0] kill,
    input  wire        [            `HMD_DESC_W-1:0] bank0_desc,
    input  wire        [            `HMD_DESC_W-1:0] bank1_desc,
    // Gram hand-over
    input  wire                                      gh_valid,
    output wire                                      gh_take,
    input  wire signed [                        4:0] gh_f,
    input  wire        [             `HMD_TOK_W-1:0] gh_tok,
    input  wire                                      gh_ce_slot,
    // Group settings
    output wire                                      take,
    output wire                                      flush,
    output wire        [                        3:0] gen,
    output wire        [                        4:0] layers,
    output wire signed [                        4:0] f,
    output wire        [             NUM_BLOCKS-1:0] blocks,
    output wire                                      dl,
    output wire        [NUM_LAYERS*`HMD_POWER_W-1:0] power,
    output wire                                      take_jacobi,
    output wire        [                NUM_ANT-1:0] take_mask,
    // Factorization status
    input  wire                                      fact_read,
    input  wire        [                        3:0] fact_col,
    input  wire                                      fact_pass,
    input  wire        [             NUM_LAYERS-1:0] ms_valid,
    input  wire                                      near_singular,
    // Ops, registered
    output wire                                      op_read,
    output wire        [                        1:0] op_type,
    output wire        [                        3:0] op_row,
    output wire                                      op_pass,
    output wire        [                CHUNK_W-1:0] op_chunk,
    output wire        [                        7:0] op_tag,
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
    input  wire        [          NUM_LAYERS*32-1:0] dd_vec,
    input  wire                                      w_done,
    // Jacobi build progress
    input  wire                                      jacobi_read_done,
    input  wire                                      jacobi_dd_ready,
    input  wire        [          NUM_LAYERS*32-1:0] jacobi_dd_vec,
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
    output wire        [                        3:0] prm_req_layer,
    output wire        [                       31:0] prm_req_dd,
    output wire                                      prm_req_last,
    output wire signed [                        4:0] prm_req_f,
    output wire        [                       31:0] prm_req_reg,
    output wire        [                       15:0] prm_req_llrs,
    output wire        [                        1:0] prm_req_ctx,
    // Sequencer
    output wire                                      bld_group_done,
    output wire        [                        1:0] bld_group_ctx,
    output wire                                      bld_group_last,
    output wire        [                        3:0] chol_busy_ctx,
    output wire        [                       15:0] build_pending_cycles
);

  localparam ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;
  localparam BLOCK_W = (NUM_BLOCKS > 1) ? $clog2(NUM_BLOCKS) : 1;
  localparam BLOCK_CHUNKS = 16 / SLOTS;
  localparam BLOCK_CHUNK_W = $clog2(BLOCK_CHUNKS);
  localparam POS_W = 7;
  localparam ID_CHUNKS = 2;
  localparam [POS_W-1:0] ROW_MIN = 7'd8;
  localparam [4:0] SLOTS_COUNT = SLOTS[4:0];

  localparam [1:0] OP_FACT = 2'd0;
  localparam [1:0] OP_FWD = 2'd1;
  localparam [1:0] OP_BWD = 2'd2;

  // Build time estimate for the CE gate: pivots, rows and a fixed tail
  // that covers the forward tail, the last W writes and the parameter step.
  localparam [15:0] PIVOT_CYCLES = 16'd17;
  localparam [15:0] TAIL_CYCLES = 16'd50;
  localparam [15:0] PRECODE_CYCLES = 16'd30;
  localparam [15:0] APPLY_UNIT = 16'd168;

  // A Jacobi build writes one W row a cycle, the antenna blocks and R, and
  // waits for the pivots before the parameter step.
  localparam [15:0] JACOBI_TAIL_CYCLES = 16'd30;
  localparam [15:0] LAYER_ROWS = NUM_LAYERS[15:0];

  genvar unit;
  integer list_index;

  // Group state
  reg busy_reg;
  reg [3:0] gen_reg;
  reg [`HMD_TOK_W-1:0] tok_reg;
  reg signed [4:0] f_reg;
  reg [4:0] layers_reg;
  reg [NUM_BLOCKS-1:0] blocks_reg;
  reg ce_slot_reg;
  reg [31:0] reg_value_reg;
  reg [15:0] llr_scale_reg;
  reg [31:0] mod_reg;
  reg dir_reg;
  reg mode_reg;
  reg jacobi_reg;
  reg [`HMD_D_ITER_W-1:0] iter_reg;
  reg [`HMD_D_JW_W-1:0] weight_reg;
  reg outsel_reg;
  reg [1:0] gsize_reg;
  reg [NUM_LAYERS*`HMD_POWER_W-1:0] power_reg;

  wire [`HMD_DESC_W-1:0] desc;
  wire [1:0] gh_ctx;
  wire [1:0] ctx;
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
      gen_reg  <= 4'd0;
    end else if (gh_take) begin
      busy_reg <= 1'b1;
      gen_reg  <= gen_reg + 4'd1;
    end else if (abort || complete) begin
      busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (gh_take) begin
      tok_reg       <= gh_tok;
      f_reg         <= gh_f;
      ce_slot_reg   <= gh_ce_slot;
      layers_reg    <= desc[`HMD_D_LAYERS_LSB+:5];
      reg_value_reg <= desc[`HMD_D_REG_LSB+:32];
      llr_scale_reg <= desc[`HMD_D_LLRS_LSB+:16];
      mod_reg       <= desc[`HMD_D_MOD_LSB+:32];
      dir_reg       <= desc[`HMD_D_DIR_BIT];
      mode_reg      <= desc[`HMD_D_MODE_BIT];
      jacobi_reg    <= take_jacobi;
      iter_reg      <= desc[`HMD_D_ITER_LSB+:`HMD_D_ITER_W];
      weight_reg    <= desc[`HMD_D_JW_LSB+:`HMD_D_JW_W];
      outsel_reg    <= desc[`HMD_D_OUTSEL_BIT];
      gsize_reg     <= desc[`HMD_D_GSIZE_LSB+:2];
      power_reg     <= desc[`HMD_D_POWER_LSB+:NUM_LAYERS*`HMD_POWER_W];
    end
  end

  // A block is active when any of its antennas is enabled
  generate
    for (unit = 0; unit < NUM_BLOCKS; unit = unit + 1) begin : g_block
      always @(posedge clk) begin
        if (gh_take) begin
          blocks_reg[unit] <= |desc[`HMD_D_MASK_LSB+16*unit+:16];
        end
      end
    end
  endgenerate

  // Active blocks in order and the chunk counts
  reg [4*BLOCK_W-1:0] block_list;
  reg [2:0] block_count;

  always @(*) begin
    block_list  = {4 * BLOCK_W{1'b0}};
    block_count = 3'd0;
    for (list_index = 0; list_index < NUM_BLOCKS; list_index = list_index + 1) begin
      if (blocks_reg[list_index]) begin
        block_list[block_count[1:0]*BLOCK_W+:BLOCK_W] = list_index[BLOCK_W-1:0];
        block_count = block_count + 3'd1;
      end
    end
  end

  wire [POS_W-1:0] antenna_chunks;
  wire [POS_W-1:0] id_chunks;
  wire [POS_W-1:0] fwd_chunks;
  wire [POS_W-1:0] row_period;

  assign antenna_chunks = {{(POS_W - 3) {1'b0}}, block_count} << BLOCK_CHUNK_W;
  assign id_chunks      = dir_reg ? 7'd0 : (layers_reg > SLOTS_COUNT) ? 7'd2 : 7'd1;
  assign fwd_chunks     = id_chunks + antenna_chunks;
  assign row_period     = (antenna_chunks > ROW_MIN) ? antenna_chunks : ROW_MIN;

  // Chunk index of the k-th antenna chunk
  localparam KPOS_W = (CHUNK_W > BLOCK_CHUNK_W + 2) ? CHUNK_W : BLOCK_CHUNK_W + 2;
  localparam integer PART_MASK_VALUE = BLOCK_CHUNKS - 1;
  localparam [CHUNK_W-1:0] FIRST_ANTENNA = ID_CHUNKS;
  localparam [CHUNK_W-1:0] PART_MASK = PART_MASK_VALUE[CHUNK_W-1:0];

  function [CHUNK_W-1:0] antenna_chunk;
    input [KPOS_W-1:0] position;
    input [4*BLOCK_W-1:0] list;
    begin
      antenna_chunk = FIRST_ANTENNA
          + ({{(CHUNK_W - BLOCK_W) {1'b0}}, list[position[BLOCK_CHUNK_W+:2]*BLOCK_W+:BLOCK_W]} << BLOCK_CHUNK_W)
          + (position[CHUNK_W-1:0] & PART_MASK);
    end
  endfunction

  // Rows of Z finished per chunk
  wire [CHUNKS*5-1:0] zrows;

  generate
    for (unit = 0; unit < CHUNKS; unit = unit + 1) begin : g_zrows
      localparam [CHUNK_W-1:0] CHUNK_ID = unit;

      reg [4:0] count_reg;

      always @(posedge clk) begin
        if (gh_take) begin
          count_reg <= 5'd0;
        end else if (z_we && (z_chunk == CHUNK_ID)) begin
          count_reg <= count_reg + 5'd1;
        end
      end

      assign zrows[unit*5+:5] = count_reg;
    end
  endgenerate

  // Forward substitution
  // Rows go in order, identity chunks first. An op waits for the pivot of
  // its row and for the row above in its own chunk, and yields to the
  // factorization, whose ops are fixed in time.
  reg fwd_active_reg;
  reg fwd_issued_reg;
  reg [3:0] fwd_row_reg;
  reg [POS_W-1:0] fwd_pos_reg;
  reg fallback_reg;

  wire [CHUNK_W-1:0] fwd_chunk;
  wire fallback_start;
  wire [POS_W-1:0] fwd_antenna;
  wire fwd_pos_last;
  wire fwd_row_last;
  wire fwd_go;

  assign fwd_antenna = fwd_pos_reg - id_chunks;
  assign fwd_chunk = (fwd_pos_reg < id_chunks) ? fwd_pos_reg[CHUNK_W-1:0] : antenna_chunk(
      fwd_antenna[KPOS_W-1:0], block_list
  );
  assign fwd_pos_last = (fwd_pos_reg == fwd_chunks - 7'd1);
  assign fwd_row_last = ({1'b0, fwd_row_reg} == layers_reg - 5'd1);
  assign fwd_go       = fwd_active_reg && !fact_read && ms_valid[fwd_row_reg[ROW_W-1:0]]
      && (zrows[fwd_chunk*5+:5] == {1'b0, fwd_row_reg});

  // The backward substitution reads the last Z row of antenna chunk c at the
  // c-th op, sixteen cycles after the forward op that writes it at the
  // earliest. The last forward row issues its antenna chunks in the same
  // order, one or more cycles apart, so the start waits only for the last
  // chunk, less the chunks ahead of it.
  localparam [POS_W-1:0] BWD_LEAD = 7'd15;

  reg [POS_W-1:0] bwd_wait_reg;

  wire fwd_last_op;

  assign fwd_last_op = fwd_go && fwd_row_last && fwd_pos_last;

  always @(posedge clk) begin
    if (!rst_n || abort || gh_take) begin
      bwd_wait_reg <= 7'd0;
    end else if (fwd_last_op) begin
      bwd_wait_reg <= (antenna_chunks < BWD_LEAD) ? BWD_LEAD - antenna_chunks : 7'd0;
    end else if (bwd_wait_reg != 7'd0) begin
      bwd_wait_reg <= bwd_wait_reg - 7'd1;
    end
  end

  assign fallback_start = busy_reg && fallback && jacobi_written && !fallback_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      fwd_active_reg <= 1'b0;
      fwd_issued_reg <= 1'b0;
      fallback_reg   <= 1'b0;
    end else if (gh_take) begin
      fwd_active_reg <= !take_jacobi;
      fwd_issued_reg <= 1'b0;
      fallback_reg   <= 1'b0;
      fwd_row_reg    <= 4'd0;
      fwd_pos_reg    <= {POS_W{1'b0}};
    end else if (fallback_start) begin
      fwd_active_reg <= 1'b1;
      fallback_reg   <= 1'b1;
    end else if (fwd_go) begin
      if (fwd_pos_last) begin
        fwd_pos_reg <= {POS_W{1'b0}};
        fwd_row_reg <= fwd_row_reg + 4'd1;
        if (fwd_row_last) begin
          fwd_active_reg <= 1'b0;
          fwd_issued_reg <= 1'b1;
        end
      end else begin
        fwd_pos_reg <= fwd_pos_reg + 7'd1;
      end
    end
  end

  // Backward substitution
  // A fixed period of at least eight cycles a row lets each chunk take the
  // last term of the row below straight from the scaler.
  reg bwd_active_reg;
  reg bwd_done_reg;
  reg [3:0] bwd_row_reg;
  reg [POS_W-1:0] bwd_pos_reg;
  reg claimed_reg;

  wire bwd_start;
  wire bwd_issue;
  wire bwd_pos_last;
  wire [CHUNK_W-1:0] bwd_chunk;

  assign bwd_start    = busy_reg && fwd_issued_reg && claimed_reg && (bwd_wait_reg == 7'd0) && !bwd_active_reg
      && !bwd_done_reg;
  assign bwd_issue = bwd_active_reg && (bwd_pos_reg < antenna_chunks);
  assign bwd_pos_last = (bwd_pos_reg == row_period - 7'd1);
  assign bwd_chunk = antenna_chunk(bwd_pos_reg[KPOS_W-1:0], block_list);

  always @(posedge clk) begin
    if (!rst_n || abort || gh_take) begin
      bwd_active_reg <= 1'b0;
      bwd_done_reg   <= 1'b0;
    end else if (bwd_start) begin
      bwd_active_reg <= 1'b1;
      bwd_row_reg    <= layers_reg[3:0] - 4'd1;
      bwd_pos_reg    <= {POS_W{1'b0}};
    end else if (bwd_active_reg) begin
      if (bwd_pos_last) begin
        bwd_pos_reg <= {POS_W{1'b0}};
        bwd_row_reg <= bwd_row_reg - 4'd1;
        if (bwd_row_reg == 4'd0) begin
          bwd_active_reg <= 1'b0;
          bwd_done_reg   <= 1'b1;
        end
      end else begin
        bwd_pos_reg <= bwd_pos_reg + 7'd1;
      end
    end
  end

  // Op registers
  reg op_read_reg;
  reg op_sub_reg;
  reg [1:0] op_type_reg;
  reg [3:0] op_row_reg;
  reg op_pass_reg;
  reg [CHUNK_W-1:0] op_chunk_reg;
  reg op_row_last_reg;
  reg op_dd_last_reg;
  reg op_ceb_last_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      op_read_reg <= 1'b0;
      op_sub_reg  <= 1'b0;
    end else begin
      op_read_reg <= fact_read || fwd_go || bwd_issue;
      op_sub_reg  <= !fact_read && (fwd_go || bwd_issue);
    end
  end

  always @(posedge clk) begin
    op_pass_reg     <= fact_pass;
    op_row_last_reg <= bwd_issue && (bwd_pos_reg == antenna_chunks - 7'd1);
    op_dd_last_reg  <= fwd_go && fwd_row_last && !dir_reg && (fwd_pos_reg == id_chunks - 7'd1);
    op_ceb_last_reg <= fwd_last_op;
    if (fact_read) begin
      op_type_reg  <= OP_FACT;
      op_row_reg   <= fact_col;
      op_chunk_reg <= {CHUNK_W{1'b0}};
    end else if (bwd_issue) begin
      op_type_reg  <= OP_BWD;
      op_row_reg   <= bwd_row_reg;
      op_chunk_reg <= bwd_chunk;
    end else begin
      op_type_reg  <= OP_FWD;
      op_row_reg   <= fwd_row_reg;
      op_chunk_reg <= fwd_chunk;
    end
  end

  assign op_read     = op_read_reg;
  assign op_type     = op_type_reg;
  assign op_row      = op_row_reg;
  assign op_pass     = op_pass_reg;
  assign op_chunk    = op_chunk_reg;
  assign op_tag      = {gen_reg, op_type_reg, op_row_reg[1:0]};
  assign op_sub      = op_sub_reg;
  assign op_bwd      = (op_type_reg == OP_BWD);
  assign op_row_last = op_row_last_reg;
  assign op_dd_last  = op_dd_last_reg;
  assign op_ceb_last = op_ceb_last_reg;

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
  reg [3:0] prm_layer_reg;
  reg [31:0] prm_dd_reg;
  reg [4:0] prm_next_reg;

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
      prm_next_reg     <= 5'd0;
    end else begin
      if (dd_done || (jacobi_kept && jacobi_dd_ready)) begin
        dd_ready_reg <= 1'b1;
      end

      if (prm_load) begin
        prm_valid_reg <= 1'b1;
        prm_next_reg  <= prm_next_reg + 5'd1;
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
      prm_layer_reg <= prm_next_reg[3:0];
      prm_dd_reg    <= jacobi_kept ? jacobi_dd_vec[prm_next_reg[ROW_W-1:0]*32+:32]
          : dd_vec[prm_next_reg[ROW_W-1:0]*32+:32];
      prm_last_reg <= (prm_next_reg == layers_reg - 5'd1);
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
  reg [1:0] group_ctx_reg;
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
  assign chol_busy_ctx  = busy_reg ? (4'd1 << ctx) : 4'd0;

  // Pending build and apply cycles of the group in build
  reg [15:0] remaining_reg;
  reg [15:0] apply_reg;
  reg estimate_reg;

  wire [15:0] pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      estimate_reg <= 1'b0;
    end else begin
      estimate_reg <= gh_take;
    end
  end

  // Cycles of the apply array per resource element
  wire [3:0] demap_cycles;
  wire [3:0] matrix_cycles;
  wire [3:0] element_cycles;

  assign demap_cycles   = {1'b0, layers_reg[4:2]} + {3'd0, |layers_reg[1:0]};
  assign matrix_cycles  = {1'b0, block_count} + (jacobi_reg ? {2'd0, iter_reg} + 4'd2 : 4'd0);
  assign element_cycles = (!dir_reg && (demap_cycles > matrix_cycles)) ? demap_cycles : matrix_cycles;

  wire [15:0] jacobi_rows;
  wire [15:0] jacobi_pivots;

  assign jacobi_rows   = LAYER_ROWS * ({13'd0, block_count} + 16'd1);
  assign jacobi_pivots = PIVOT_CYCLES * {11'd0, layers_reg};

  always @(posedge clk) begin
    if (estimate_reg) begin
      if (jacobi_reg) begin
        remaining_reg <= ((jacobi_rows > jacobi_pivots) ? jacobi_rows : jacobi_pivots) + JACOBI_TAIL_CYCLES;
      end else begin
        remaining_reg <= PIVOT_CYCLES * {11'd0, layers_reg} + {9'd0, row_period} * {11'd0, layers_reg}
            + TAIL_CYCLES + (dir_reg ? PRECODE_CYCLES + ({13'd0, block_count} << 4) : 16'd0);
      end
      apply_reg <= (APPLY_UNIT * {12'd0, element_cycles}) << gsize_reg;
    end else if (remaining_reg != 16'd0) begin
      remaining_reg <= remaining_reg - 16'd1;
    end
  end

  assign pending = remaining_reg + apply_reg;
  // Report the most work while the estimate is formed, so that the estimate
  // gate never sees a gap between the Gram stage and the build.
  assign build_pending_cycles = !busy_reg ? 16'd0 : estimate_reg ? 16'hFFFF : pending;

  // Unused token fields
  wire unused_ctrl;

  assign unused_ctrl = &{1'b0, tok_reg[`HMD_T_BANK_BIT], tok_reg[`HMD_T_SEQ_LSB+:4], fwd_antenna, bwd_pos_reg, desc};

endmodule
