// Head group back stage

`include "hmd_defs.vh"

module hmd_chol_head #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    parameter ROW_INDEX_W = 4,
    parameter DD_W = 32,
    // Derived, leave at default
    parameter NUM_BLOCKS = NUM_ANT / `HMD_LANES
) (
    input  wire                              clk,
    input  wire                              rst_n,
    // Head group
    input  wire                              busy,
    input  wire                              killed,
    input  wire                              jacobi,
    input  wire                              kbest,
    input  wire                              dl,
    input  wire                              pivots_done,
    input  wire                              front_clear,
    input  wire                              noise_ready,
    input  wire                              ns,
    input  wire                              written,
    input  wire                              ce_released,
    input  wire                              dd_ready,
    input  wire        [NUM_LAYERS*DD_W-1:0] dd_vec,
    output wire                              complete,
    // Backward substitution
    input  wire                              bwd_busy,
    input  wire                              reads_pending,
    output wire                              bwd_start,
    // Record fields
    input  wire        [     `HMD_CTX_W-1:0] ctx,
    input  wire        [     `HMD_TOK_W-1:0] tok,
    input  wire                              mode,
    input  wire        [`HMD_D_LAYERS_W-1:0] layers,
    input  wire        [     NUM_BLOCKS-1:0] blocks,
    input  wire        [   `HMD_D_MOD_W-1:0] mod,
    input  wire                              outsel,
    input  wire        [ `HMD_D_GSIZE_W-1:0] gsize,
    input  wire        [  `HMD_D_ITER_W-1:0] iter,
    input  wire        [    `HMD_D_JW_W-1:0] weight,
    input  wire        [ `HMD_R_KB_S2_W-1:0] s2,
    input  wire        [`HMD_RCP_MANT_W-1:0] noise_mr,
    input  wire        [ `HMD_RCP_EXP_W-1:0] noise_kr,
    input  wire signed [ `HMD_BFP_EXP_W-1:0] f,
    input  wire        [   `HMD_D_REG_W-1:0] reg_value,
    input  wire        [  `HMD_D_LLRS_W-1:0] llr_scale,
    // Kill of the other group
    input  wire                              other_killed,
    input  wire        [     `HMD_CTX_W-1:0] other_ctx,
    input  wire                              other_last,
    // W slot
    output wire                              bld_claim,
    output wire                              bld_claimed,
    input  wire                              bld_slot_free,
    input  wire                              bld_claim_slot,
    output wire                              bld_rec_we,
    output wire                              bld_rec_slot,
    output wire        [     `HMD_REC_W-1:0] bld_rec,
    output wire                              bld_slot,
    output wire                              bld_ns_set,
    output wire                              bld_done,
    output wire                              bld_abandon,
    // Parameter step
    output wire                              prm_req_valid,
    input  wire                              prm_req_ready,
    output wire                              prm_req_slot,
    output wire        [    ROW_INDEX_W-1:0] prm_req_layer,
    output wire        [           DD_W-1:0] prm_req_dd,
    output wire                              prm_req_last,
    output wire signed [ `HMD_BFP_EXP_W-1:0] prm_req_f,
    output wire        [   `HMD_D_REG_W-1:0] prm_req_reg,
    output wire        [  `HMD_D_LLRS_W-1:0] prm_req_llrs,
    output wire        [     `HMD_CTX_W-1:0] prm_req_ctx,
    // Group-done events
    output wire                              group_done,
    output wire        [     `HMD_CTX_W-1:0] group_ctx,
    output wire                              group_last
);

  localparam ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;

  // W slot claim, record and completion
  reg  claimed_reg;
  reg  slot_reg;
  reg  record_reg;
  reg  ns_set_reg;
  reg  ns_sent_reg;
  reg  done_reg;
  reg  done_sent_reg;
  reg  abandon_reg;
  reg  prm_finished_reg;

  wire leave;
  wire claim;

  assign leave = killed || complete;

  // A Jacobi group claims at once, and a clamped pivot raises its flag after
  // the record. A claim waits for the abandon of a killed head's slot.
  assign claim = busy && !killed && !claimed_reg && !abandon_reg && (jacobi || pivots_done) && bld_slot_free
      && (!kbest || noise_ready);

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
      ns_set_reg  <= (record_reg || claimed_reg) && ns && !ns_set_reg && !ns_sent_reg && !killed;
      done_reg    <= busy && written && !done_reg && !done_sent_reg && !killed;
      abandon_reg <= killed && claimed_reg && !done_sent_reg;
      if (leave) begin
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

  // Backward substitution
  // It starts once the head has left the front stage, holds a W slot and no
  // factorization read of the newest group is due.
  reg  back_reg;

  wire waiting;

  assign waiting   = busy && !killed && !back_reg && front_clear;
  assign bwd_start = waiting && claimed_reg && !bwd_busy && !reads_pending;

  always @(posedge clk) begin
    if (!rst_n || leave) begin
      back_reg <= 1'b0;
    end else if (bwd_start) begin
      back_reg <= 1'b1;
    end
  end

  reg [`HMD_REC_W-1:0] record;

  always @(*) begin
    record = {`HMD_REC_W{1'b0}};
    record[`HMD_R_CTX_LSB+:`HMD_CTX_W] = ctx;
    record[`HMD_R_TAG_LSB+:`HMD_U_TAG_W] = tok[`HMD_T_TAG_LSB+:`HMD_U_TAG_W];
    record[`HMD_R_GROUP_LSB+:`HMD_U_GROUP_W] = tok[`HMD_T_GROUP_LSB+:`HMD_U_GROUP_W];
    record[`HMD_R_FIRST_BIT] = tok[`HMD_T_FIRST_BIT];
    record[`HMD_R_LAST_BIT] = tok[`HMD_T_LAST_BIT];
    record[`HMD_R_DIR_BIT] = dl;
    record[`HMD_R_MODE_BIT] = mode;
    record[`HMD_R_LAYERS_LSB+:`HMD_D_LAYERS_W] = layers;
    record[`HMD_R_BLOCKS_LSB+:NUM_BLOCKS] = blocks;
    record[`HMD_R_MOD_LSB+:`HMD_D_MOD_W] = mod;
    record[`HMD_R_OUTSEL_BIT] = outsel;
    record[`HMD_R_NS_BIT] = ns;
    record[`HMD_R_GSIZE_LSB+:`HMD_R_GSIZE_W] = gsize;
    if (jacobi) begin
      record[`HMD_R_ITER_LSB+:`HMD_R_ITER_W] = iter;
      record[`HMD_R_JW_LSB+:`HMD_R_JW_W] = weight;
    end
    if (kbest) begin
      record[`HMD_R_KBEST_BIT] = 1'b1;
      record[`HMD_R_KB_S2_LSB+:`HMD_R_KB_S2_W] = s2;
      record[`HMD_R_KB_MR_LSB+:`HMD_R_KB_MR_W] = noise_mr;
      record[`HMD_R_KB_KR_LSB+:`HMD_R_KB_KR_W] = noise_kr;
      record[`HMD_R_KB_LLRS_LSB+:`HMD_R_KB_LLRS_W] = llr_scale;
    end
  end

  assign bld_claim    = claim;
  assign bld_claimed  = claimed_reg;
  assign bld_rec_we   = record_reg && !killed;
  assign bld_rec_slot = slot_reg;
  assign bld_rec      = record;
  assign bld_slot     = slot_reg;
  assign bld_ns_set   = ns_set_reg;
  assign bld_done     = done_reg;
  assign bld_abandon  = abandon_reg;

  // Parameter step requests, one layer at a time once dd is known
  reg prm_valid_reg;
  reg prm_last_reg;
  reg [ROW_INDEX_W-1:0] prm_layer_reg;
  reg [DD_W-1:0] prm_dd_reg;
  reg [`HMD_D_LAYERS_W-1:0] prm_next_reg;

  wire prm_load;
  wire prm_accept;

  assign prm_accept = prm_valid_reg && prm_req_ready;
  assign prm_load   = busy && !killed && !dl && !kbest && dd_ready && claimed_reg && (prm_next_reg < layers)
      && (!prm_valid_reg || prm_req_ready);

  always @(posedge clk) begin
    if (!rst_n || leave) begin
      prm_valid_reg    <= 1'b0;
      prm_finished_reg <= 1'b0;
      prm_next_reg     <= {`HMD_D_LAYERS_W{1'b0}};
    end else begin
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
      prm_dd_reg    <= dd_vec[prm_next_reg[ROW_W-1:0]*DD_W+:DD_W];
      prm_last_reg  <= (prm_next_reg == layers - 1'b1);
    end
  end

  assign prm_req_valid = prm_valid_reg;
  assign prm_req_slot = slot_reg;
  assign prm_req_layer = prm_layer_reg;
  assign prm_req_dd = prm_dd_reg;
  assign prm_req_last = prm_last_reg;
  assign prm_req_f = f;
  assign prm_req_reg = reg_value;
  assign prm_req_llrs = llr_scale;
  assign prm_req_ctx = ctx;

  // Group completion
  // A downlink or K-best group has no parameter step.
  assign complete = busy && !killed && done_sent_reg && (prm_finished_reg || dl || kbest) && ce_released;

  // Group-done events
  // The head's event goes out first. A second event in the same cycle, from
  // a kill of the other group, follows a cycle later.
  reg group_done_reg;
  reg [`HMD_CTX_W-1:0] group_ctx_reg;
  reg group_last_reg;
  reg pending_reg;
  reg [`HMD_CTX_W-1:0] pending_ctx_reg;
  reg pending_last_reg;

  wire head_event;

  assign head_event = busy && leave;

  always @(posedge clk) begin
    if (!rst_n) begin
      group_done_reg <= 1'b0;
      pending_reg    <= 1'b0;
    end else begin
      group_done_reg <= head_event || other_killed || pending_reg;
      pending_reg    <= head_event && other_killed;
    end
  end

  always @(posedge clk) begin
    if (head_event) begin
      group_ctx_reg  <= ctx;
      group_last_reg <= tok[`HMD_T_LAST_BIT];
    end else if (other_killed) begin
      group_ctx_reg  <= other_ctx;
      group_last_reg <= other_last;
    end else begin
      group_ctx_reg  <= pending_ctx_reg;
      group_last_reg <= pending_last_reg;
    end
    pending_ctx_reg  <= other_ctx;
    pending_last_reg <= other_last;
  end

  assign group_done = group_done_reg;
  assign group_ctx  = group_ctx_reg;
  assign group_last = group_last_reg;

  // Token fields outside the record
  wire unused_tok;

  assign unused_tok = &{1'b0, tok};

endmodule
