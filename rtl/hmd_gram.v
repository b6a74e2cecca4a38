// Gram matrix and channel-estimate buffer

`include "hmd_defs.vh"

module hmd_gram #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter NUM_BLOCKS = NUM_ANT / `HMD_LANES,
    parameter GH_WORDS = NUM_LAYERS * (NUM_LAYERS + 1) / 2,
    parameter ARR_SLOTS = `HMD_MAX_LAYERS / 2,
    parameter ARR_A_W = ARR_SLOTS * `HMD_LANES * 2 * `HMD_CHOL_W,
    parameter ARR_B_W = ARR_SLOTS * `HMD_LANES * 2 * `HMD_WORK_W,
    parameter SUM_W = 48,
    parameter ARR_SUM_W = ARR_SLOTS * 2 * SUM_W,
    parameter BLOCK_INDEX_W = 2,
    parameter ROW_INDEX_W = 4,
    parameter OP_TAG_W = 8
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire        [          `HMD_NUM_CTX-1:0] kill,
    input  wire        [           `HMD_DESC_W-1:0] bank0_desc,
    input  wire        [           `HMD_DESC_W-1:0] bank1_desc,
    // Channel estimates
    input  wire                                     s_ce_valid,
    output wire                                     s_ce_ready,
    input  wire        [           `HMD_BEAT_W-1:0] s_ce_data,
    input  wire        [            `HMD_TOK_W-1:0] s_ce_tok,
    input  wire        [         BLOCK_INDEX_W-1:0] s_ce_block,
    input  wire        [           ROW_INDEX_W-1:0] s_ce_layer,
    input  wire                                     s_ce_last,
    // Array ops
    input  wire                                     arr_op_valid,
    input  wire                                     arr_op_conj_a,
    input  wire        [               ARR_A_W-1:0] arr_op_a,
    input  wire        [               ARR_B_W-1:0] arr_op_b,
    input  wire        [              OP_TAG_W-1:0] arr_op_tag,
    output wire                                     arr_res_valid,
    output wire        [              OP_TAG_W-1:0] arr_res_tag,
    output wire        [             ARR_SUM_W-1:0] arr_res_sum,
    // Channel-estimate buffer reads
    input  wire                                     ceb_rd_en,
    input  wire                                     ceb_rd_slot,
    input  wire        [         BLOCK_INDEX_W-1:0] ceb_rd_block,
    input  wire        [           ROW_INDEX_W-1:0] ceb_rd_layer,
    output wire        [           `HMD_BEAT_W-1:0] ceb_rd_data,
    input  wire                                     ceb_release,
    // Hand-over
    output wire                                     gh_valid,
    input  wire                                     gh_take,
    output wire        [GH_WORDS*2*`HMD_CHOL_W-1:0] gh_a,
    output wire signed [        `HMD_BFP_EXP_W-1:0] gh_f,
    output wire        [            `HMD_TOK_W-1:0] gh_tok,
    output wire                                     gh_ce_slot,
    // Ownership
    output wire        [          `HMD_NUM_CTX-1:0] gram_busy_ctx,
    output wire                                     gram_group_drop,
    output wire        [            `HMD_CTX_W-1:0] gram_drop_ctx
);

  localparam SLOTS = NUM_LAYERS / 2;
  localparam LAYER_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;
  localparam STEP_W = $clog2(NUM_LAYERS + 1);
  localparam CEB_DEPTH = NUM_BLOCKS * NUM_LAYERS;
  localparam CEB_ADDR_W = $clog2(CEB_DEPTH);
  localparam LAYERS_W = `HMD_D_LAYERS_W;
  localparam CTX_W = `HMD_CTX_W;
  localparam BEAT_W = `HMD_BEAT_W;
  localparam ACC_W = `HMD_ACC_W;
  localparam [LAYERS_W-1:0] LAYER_ONE = 1;

  localparam STATE_W = 2;

  localparam [STATE_W-1:0] GROUP_IDLE = 2'd0;
  localparam [STATE_W-1:0] GROUP_ARRIVE = 2'd1;
  localparam [STATE_W-1:0] GROUP_BUILD = 2'd2;
  localparam [STATE_W-1:0] GROUP_READY = 2'd3;

  localparam [STATE_W-1:0] SLOT_FREE = 2'd0;
  localparam [STATE_W-1:0] SLOT_GRAM = 2'd1;
  localparam [STATE_W-1:0] SLOT_CHOL = 2'd2;

  // Group
  reg  [      STATE_W-1:0] group_state_reg;
  reg  [      STATE_W-1:0] group_state_next;
  reg  [        CTX_W-1:0] group_ctx_reg;
  reg  [   `HMD_TOK_W-1:0] group_tok_reg;
  reg  [     LAYERS_W-1:0] group_layers_reg;
  reg  [ `HMD_D_REG_W-1:0] group_reg_value_reg;
  reg                      group_conj_reg;
  reg                      group_slot_reg;
  reg                      drop_reg;
  reg  [        CTX_W-1:0] drop_ctx_reg;

  // Channel-estimate slots
  reg  [      STATE_W-1:0] slot_state_reg      [0:1];
  reg                      read_slot_reg;

  // Held beat
  reg                      hold_valid_reg;
  reg  [       BEAT_W-1:0] hold_data_reg;
  reg  [      LAYER_W-1:0] hold_layer_reg;
  reg  [BLOCK_INDEX_W-1:0] hold_block_reg;
  reg                      hold_block_done_reg;
  reg                      hold_first_reg;
  reg                      hold_last_reg;

  // Incoming beat
  wire                     in_bank;
  wire [        CTX_W-1:0] in_ctx;
  wire                     in_killed;
  wire [     LAYERS_W-1:0] in_layers;
  wire [ `HMD_D_REG_W-1:0] in_reg_value;
  wire                     in_dir;
  wire                     in_block_done;
  wire                     room_new;
  wire                     room_more;
  wire                     accept;
  wire                     take;
  wire                     starting;
  wire                     abandon;
  wire                     handed_over;
  wire                     slot_free_0;
  wire                     slot_free_1;
  wire                     alloc_slot;

  // Beat write
  wire                     write_valid;
  wire [       BEAT_W-1:0] write_data;
  wire [      LAYER_W-1:0] write_layer;
  wire [BLOCK_INDEX_W-1:0] write_block;
  wire                     write_block_done;
  wire                     write_first;
  wire                     write_last;
  wire                     write_slot;
  wire [   CEB_ADDR_W-1:0] write_addr;
  wire [   CEB_ADDR_W-1:0] read_addr;
  wire                     fill_ready;
  wire                     hold_load;
  wire [       BEAT_W-1:0] ram_data_0;
  wire [       BEAT_W-1:0] ram_data_1;

  // Array
  wire                     issue_valid;
  wire [      ARR_A_W-1:0] issue_a;
  wire [      ARR_B_W-1:0] issue_b;
  wire [       STEP_W-1:0] issue_step;
  wire                     issue_first;
  wire                     issue_last;
  wire [     OP_TAG_W-1:0] issue_tag;
  wire                     array_valid;
  wire [      ARR_A_W-1:0] array_a;
  wire [      ARR_B_W-1:0] array_b;
  wire [     OP_TAG_W-1:0] array_tag;
  wire                     res_valid;
  wire                     res_gram;
  wire [     OP_TAG_W-1:0] res_tag;
  wire [    ARR_SUM_W-1:0] res_sum;
  wire                     gram_result;

  // Accumulators and exponent
  wire                     sum_valid;
  wire [       STEP_W-1:0] sum_step;
  wire [  SLOTS*ACC_W-1:0] sum_re;
  wire [  SLOTS*ACC_W-1:0] sum_im;
  wire                     bfp_done;
  wire                     unused_inputs;

  // Decode the incoming beat
  assign in_bank = s_ce_tok[`HMD_T_BANK_BIT];
  assign in_ctx = s_ce_tok[`HMD_T_CTX_LSB+:CTX_W];
  assign in_killed = kill[in_ctx];
  assign in_layers = in_bank ? bank1_desc[`HMD_D_LAYERS_LSB+:LAYERS_W] : bank0_desc[`HMD_D_LAYERS_LSB+:LAYERS_W];
  assign in_reg_value = in_bank ? bank1_desc[`HMD_D_REG_LSB+:`HMD_D_REG_W] : bank0_desc[`HMD_D_REG_LSB+:`HMD_D_REG_W];
  assign in_dir = in_bank ? bank1_desc[`HMD_D_DIR_BIT] : bank0_desc[`HMD_D_DIR_BIT];
  assign in_block_done = ({1'b0, s_ce_layer} == in_layers - LAYER_ONE) || s_ce_last;

  // Open the port
  // A new group needs free accumulators and a free slot. A beat held for the
  // fill register closes the port for one cycle, which keeps s_ce_ready free
  // of the array op that decides whether the fill register empties.
  assign slot_free_0 = slot_state_reg[0] == SLOT_FREE;
  assign slot_free_1 = slot_state_reg[1] == SLOT_FREE;
  assign alloc_slot = !slot_free_0;
  assign abandon = group_state_reg != GROUP_IDLE && kill[group_ctx_reg];
  assign room_new = group_state_reg == GROUP_IDLE && (slot_free_0 || slot_free_1);
  assign room_more = group_state_reg == GROUP_ARRIVE && !hold_valid_reg && !kill[group_ctx_reg];
  assign s_ce_ready = room_new || room_more;

  assign accept = s_ce_valid && s_ce_ready;
  assign take = accept && !in_killed;
  assign starting = take && group_state_reg == GROUP_IDLE;

  // Write the beat
  // A beat goes to the fill register and its slot in the same cycle. It waits
  // in the hold register when the fill register is still full.
  assign write_valid = (hold_valid_reg || take) && fill_ready && !abandon;
  assign hold_load = take && !fill_ready;
  assign write_data = hold_valid_reg ? hold_data_reg : s_ce_data;
  assign write_layer = hold_valid_reg ? hold_layer_reg : s_ce_layer[LAYER_W-1:0];
  assign write_block = hold_valid_reg ? hold_block_reg : s_ce_block;
  assign write_block_done = hold_valid_reg ? hold_block_done_reg : in_block_done;
  assign write_first = hold_valid_reg ? hold_first_reg : starting;
  assign write_last = hold_valid_reg ? hold_last_reg : s_ce_last;
  assign write_slot = (group_state_reg == GROUP_IDLE) ? alloc_slot : group_slot_reg;

  // Address the slot by block, then layer
  generate
    if (NUM_BLOCKS > 1) begin : g_blocks
      localparam BLOCK_W = $clog2(NUM_BLOCKS);

      assign write_addr = {write_block[BLOCK_W-1:0], write_layer};
      assign read_addr  = {ceb_rd_block[BLOCK_W-1:0], ceb_rd_layer[LAYER_W-1:0]};
    end else begin : g_one_block
      assign write_addr = write_layer;
      assign read_addr  = ceb_rd_layer[LAYER_W-1:0];
    end
  endgenerate

  // Hold a beat
  always @(posedge clk) begin
    if (!rst_n || abandon) begin
      hold_valid_reg <= 1'b0;
    end else if (hold_load) begin
      hold_valid_reg <= 1'b1;
    end else if (fill_ready) begin
      hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (hold_load) begin
      hold_data_reg       <= s_ce_data;
      hold_layer_reg      <= s_ce_layer[LAYER_W-1:0];
      hold_block_reg      <= s_ce_block;
      hold_block_done_reg <= in_block_done;
      hold_first_reg      <= starting;
      hold_last_reg       <= s_ce_last;
    end
  end

  // Step the group state
  assign handed_over = group_state_reg == GROUP_READY && gh_take && !kill[group_ctx_reg];

  always @(*) begin
    group_state_next = group_state_reg;
    case (group_state_reg)
      GROUP_IDLE: begin
        if (starting) begin
          group_state_next = s_ce_last ? GROUP_BUILD : GROUP_ARRIVE;
        end
      end
      GROUP_ARRIVE: begin
        if (take && s_ce_last) begin
          group_state_next = GROUP_BUILD;
        end
      end
      GROUP_BUILD: begin
        if (bfp_done) begin
          group_state_next = GROUP_READY;
        end
      end
      default: begin
        if (handed_over) begin
          group_state_next = GROUP_IDLE;
        end
      end
    endcase
    if (abandon) begin
      group_state_next = GROUP_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      group_state_reg <= GROUP_IDLE;
      group_ctx_reg   <= {CTX_W{1'b0}};
      group_slot_reg  <= 1'b0;
    end else begin
      group_state_reg <= group_state_next;
      if (starting) begin
        group_ctx_reg  <= in_ctx;
        group_slot_reg <= alloc_slot;
      end
    end
  end

  // Capture the group settings
  // The bank stays loaded until the job's last group has left the weight
  // build, so the settings are taken once with the first beat.
  always @(posedge clk) begin
    if (starting) begin
      group_tok_reg       <= s_ce_tok;
      group_layers_reg    <= in_layers;
      group_reg_value_reg <= in_reg_value;
      group_conj_reg      <= in_dir == `HMD_DIR_DL;
    end
  end

  // Report a drop
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg     <= 1'b0;
      drop_ctx_reg <= {CTX_W{1'b0}};
    end else begin
      drop_reg <= abandon;
      if (abandon) begin
        drop_ctx_reg <= group_ctx_reg;
      end
    end
  end

  // Track slot ownership
  // A slot is owned by the group in the accumulators from its first beat, by
  // hmd_chol from the hand-over until it releases the slot, and is freed at
  // once when the group in the accumulators is dropped.
  generate
    genvar slot;
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_ce_slot
      localparam SLOT_INDEX = slot;

      reg [STATE_W-1:0] state_next;

      always @(*) begin
        state_next = slot_state_reg[slot];
        if (starting && alloc_slot == SLOT_INDEX[0]) begin
          state_next = SLOT_GRAM;
        end
        if (group_slot_reg == SLOT_INDEX[0] && slot_state_reg[slot] == SLOT_GRAM) begin
          if (abandon) begin
            state_next = SLOT_FREE;
          end else if (handed_over) begin
            state_next = SLOT_CHOL;
          end
        end
        if (ceb_release && ceb_rd_slot == SLOT_INDEX[0] && slot_state_reg[slot] == SLOT_CHOL) begin
          state_next = SLOT_FREE;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_state_reg[slot] <= SLOT_FREE;
        end else begin
          slot_state_reg[slot] <= state_next;
        end
      end
    end
  endgenerate

  // Buffer the estimates
  hmd_ram_sp #(
      .DEPTH(CEB_DEPTH),
      .WIDTH(BEAT_W)
  ) u_ceb_0 (
      .clk  (clk),
      .en   ((write_valid && !write_slot) || (ceb_rd_en && !ceb_rd_slot)),
      .we   (write_valid && !write_slot),
      .addr ((write_valid && !write_slot) ? write_addr : read_addr),
      .wdata(write_data),
      .rdata(ram_data_0)
  );

  hmd_ram_sp #(
      .DEPTH(CEB_DEPTH),
      .WIDTH(BEAT_W)
  ) u_ceb_1 (
      .clk  (clk),
      .en   ((write_valid && write_slot) || (ceb_rd_en && ceb_rd_slot)),
      .we   (write_valid && write_slot),
      .addr ((write_valid && write_slot) ? write_addr : read_addr),
      .wdata(write_data),
      .rdata(ram_data_1)
  );

  always @(posedge clk) begin
    if (ceb_rd_en) begin
      read_slot_reg <= ceb_rd_slot;
    end
  end

  assign ceb_rd_data = read_slot_reg ? ram_data_1 : ram_data_0;

  // Stage and issue blocks
  hmd_gram_stage #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_stage (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (abandon),
      .layers        (group_layers_reg),
      .wr_valid      (write_valid),
      .wr_layer      (write_layer),
      .wr_data       (write_data),
      .wr_block_done (write_block_done),
      .wr_group_first(write_first),
      .wr_group_last (write_last),
      .fill_ready    (fill_ready),
      .array_busy    (arr_op_valid),
      .issue_valid   (issue_valid),
      .issue_a       (issue_a),
      .issue_b       (issue_b),
      .issue_step    (issue_step),
      .issue_first   (issue_first),
      .issue_last    (issue_last)
  );

  // Share the array
  // Ops from hmd_chol always go first. Gram ops are conjugated in a and carry
  // their step and block flags in the tag.
  assign issue_tag   = {issue_last, issue_first, {(OP_TAG_W - 2 - STEP_W) {1'b0}}, issue_step};
  assign array_valid = arr_op_valid || issue_valid;
  assign array_a     = arr_op_valid ? arr_op_a : issue_a;
  assign array_b     = arr_op_valid ? arr_op_b : issue_b;
  assign array_tag   = arr_op_valid ? arr_op_tag : issue_tag;

  hmd_gram_array #(
      .SLOTS(SLOTS)
  ) u_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush_gram(abandon),
      .op_valid  (array_valid),
      .op_gram   (!arr_op_valid),
      .op_conj_a (arr_op_valid ? arr_op_conj_a : 1'b1),
      .op_a      (array_a),
      .op_b      (array_b),
      .op_tag    (array_tag),
      .res_valid (res_valid),
      .res_gram  (res_gram),
      .res_tag   (res_tag),
      .res_sum   (res_sum)
  );

  assign arr_res_valid = res_valid && !res_gram;
  assign arr_res_tag   = res_tag;
  assign arr_res_sum   = res_sum;
  assign gram_result   = res_valid && res_gram;

  // Accumulate
  hmd_gram_acc #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_acc (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abandon),
      .layers   (group_layers_reg),
      .reg_value(group_reg_value_reg),
      .conj_sums(group_conj_reg),
      .res_valid(gram_result),
      .res_step (res_tag[STEP_W-1:0]),
      .res_first(res_tag[6]),
      .res_last (res_tag[7]),
      .res_sum  (res_sum),
      .sum_valid(sum_valid),
      .sum_step (sum_step),
      .sum_re   (sum_re),
      .sum_im   (sum_im)
  );

  // Round to the Cholesky word
  hmd_gram_bfp #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_bfp (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (abandon),
      .release_group(handed_over),
      .layers       (group_layers_reg),
      .sum_valid    (sum_valid),
      .sum_step     (sum_step),
      .sum_re       (sum_re),
      .sum_im       (sum_im),
      .done         (bfp_done),
      .f            (gh_f),
      .a_words      (gh_a)
  );

  // Hand over
  // gh_valid leaves the kill level out, so that it does not run from hmd_seq
  // through this unit to hmd_chol. hmd_chol never takes a group of a killed
  // context, and the group is abandoned in the next cycle.
  assign gh_valid = group_state_reg == GROUP_READY;
  assign gh_tok = group_tok_reg;
  assign gh_ce_slot = group_slot_reg;
  assign gram_busy_ctx   = (group_state_reg != GROUP_IDLE) ?
      ({{(`HMD_NUM_CTX - 1) {1'b0}}, 1'b1} << group_ctx_reg) : {`HMD_NUM_CTX{1'b0}};
  assign gram_group_drop = drop_reg;
  assign gram_drop_ctx = drop_ctx_reg;

  // Sink the unused fields
  assign unused_inputs = &{
    1'b0,
    bank0_desc,
    bank1_desc,
    s_ce_layer,
    write_block,
    ceb_rd_layer,
    ceb_rd_block,
    res_tag[5:STEP_W]
  };

endmodule
