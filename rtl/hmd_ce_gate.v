// Channel-estimate admission and token

`include "hmd_defs.vh"

module hmd_ce_gate #(
    // Derived, leave at default
    parameter CYCLES_W = 16,
    parameter BLOCK_INDEX_W = 2,
    parameter ROW_INDEX_W = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [      CYCLES_W-1:0] queued_apply_cycles,
    input  wire [      CYCLES_W-1:0] build_pending_cycles,
    input  wire                      gram_idle,
    output wire                      gate_open,
    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire [   `HMD_BEAT_W-1:0] s_data,
    input  wire [    `HMD_LANES-1:0] s_lane_en,
    input  wire [    `HMD_CTX_W-1:0] s_ctx,
    input  wire                      s_bank,
    input  wire [  `HMD_U_TAG_W-1:0] s_tag,
    input  wire [`HMD_U_GROUP_W-1:0] s_group,
    input  wire                      s_first_group,
    input  wire                      s_last_group,
    input  wire [ BLOCK_INDEX_W-1:0] s_block,
    input  wire [   ROW_INDEX_W-1:0] s_layer,
    input  wire                      s_last,
    input  wire                      drop_valid,
    input  wire [    `HMD_CTX_W-1:0] drop_ctx,
    input  wire [  `HMD_NUM_CTX-1:0] kill,
    output wire                      m_ce_valid,
    input  wire                      m_ce_ready,
    output wire [   `HMD_BEAT_W-1:0] m_ce_data,
    output wire [    `HMD_TOK_W-1:0] m_ce_tok,
    output wire [ BLOCK_INDEX_W-1:0] m_ce_block,
    output wire [   ROW_INDEX_W-1:0] m_ce_layer,
    output wire                      m_ce_last,
    output wire                      ce_group_done,
    output wire [    `HMD_CTX_W-1:0] ce_group_ctx
);

  localparam BEAT_W = `HMD_BEAT_W;
  localparam LANES = `HMD_LANES;
  localparam LANE_W = BEAT_W / LANES;
  localparam TOK_W = `HMD_TOK_W;
  localparam CTX_W = `HMD_CTX_W;
  localparam SEQ_W = `HMD_SEQ_W;
  localparam ITEM_W = BEAT_W + TOK_W + BLOCK_INDEX_W + ROW_INDEX_W + 1;
  localparam [CYCLES_W:0] GATE_LIMIT = `HMD_CE_GATE_CYCLES;

  reg               gate_open_reg;
  reg  [ SEQ_W-1:0] seq_reg;
  reg               drop_pending_reg;
  reg  [ CTX_W-1:0] drop_pending_ctx_reg;
  reg               done_reg;
  reg  [ CTX_W-1:0] done_ctx_reg;

  wire [BEAT_W-1:0] masked_data;
  wire [ TOK_W-1:0] token;
  wire [ITEM_W-1:0] item_in;
  wire [ITEM_W-1:0] item_out;
  wire              skid_ready;
  wire              skid_valid;
  wire              skid_take;
  wire              fire;
  wire              out_last;
  wire [ TOK_W-1:0] out_tok;
  wire [ CTX_W-1:0] out_ctx;
  wire              out_killed;
  wire              exit_done;

  genvar lane;

  // Admission budget
  // A group still in the Gram stage is not yet counted by the build estimate,
  // so a new group is admitted only once the Gram stage and the register in
  // front of it are empty. Otherwise the second group of a burst slips in
  // behind the first one's build and misses the latency target.
  always @(posedge clk) begin
    if (!rst_n) begin
      gate_open_reg <= 1'b0;
    end else begin
      gate_open_reg <= gram_idle && (({1'b0, queued_apply_cycles} + {1'b0, build_pending_cycles}) <= GATE_LIMIT);
    end
  end

  // Zero disabled antennas
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign masked_data[lane*LANE_W+:LANE_W] = s_lane_en[lane] ? s_data[lane*LANE_W+:LANE_W] : {LANE_W{1'b0}};
    end
  endgenerate

  // Build the group token
  assign token[`HMD_T_BANK_BIT]                  = s_bank;
  assign token[`HMD_T_CTX_LSB+:CTX_W]            = s_ctx;
  assign token[`HMD_T_TAG_LSB+:`HMD_U_TAG_W]     = s_tag;
  assign token[`HMD_T_GROUP_LSB+:`HMD_U_GROUP_W] = s_group;
  assign token[`HMD_T_FIRST_BIT]                 = s_first_group;
  assign token[`HMD_T_LAST_BIT]                  = s_last_group;
  assign token[`HMD_T_SEQ_LSB+:SEQ_W]            = seq_reg;

  // Register towards the Gram stage
  hmd_skid #(
      .WIDTH(ITEM_W)
  ) u_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fire),
      .s_ready(skid_ready),
      .s_data (item_in),
      .m_valid(skid_valid),
      .m_ready(skid_take),
      .m_data (item_out)
  );

  // Hold new beats while a dropped group waits to be reported, so that at
  // most one report is ever pending.
  assign s_ready = skid_ready && !drop_pending_reg;
  assign fire = s_valid && s_ready;
  assign item_in = {s_last, s_layer, s_block, token, masked_data};

  // Drop beats of killed contexts
  assign out_tok    = item_out[BEAT_W+:TOK_W];
  assign out_ctx    = out_tok[`HMD_T_CTX_LSB+:CTX_W];
  assign out_last   = item_out[ITEM_W-1];
  assign out_killed = kill[out_ctx];
  assign skid_take  = m_ce_ready || out_killed;
  assign exit_done  = skid_valid && skid_take && out_last;

  assign m_ce_valid = rst_n && skid_valid && !out_killed;
  assign m_ce_data  = item_out[BEAT_W-1:0];
  assign m_ce_tok   = out_tok;
  assign m_ce_block = item_out[BEAT_W+TOK_W+:BLOCK_INDEX_W];
  assign m_ce_layer = item_out[BEAT_W+TOK_W+BLOCK_INDEX_W+:ROW_INDEX_W];
  assign m_ce_last  = out_last;

  // Number groups
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_reg <= {SEQ_W{1'b0}};
    end else if ((fire && s_last) || drop_valid) begin
      seq_reg <= seq_reg + 1'b1;
    end
  end

  // Report groups sent or dropped
  // A group cut short at the port never reaches the skid end, so it is
  // reported from the port's drop and waits while a group leaves.
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg             <= 1'b0;
      done_ctx_reg         <= {CTX_W{1'b0}};
      drop_pending_reg     <= 1'b0;
      drop_pending_ctx_reg <= {CTX_W{1'b0}};
    end else begin
      done_reg <= exit_done || drop_pending_reg || drop_valid;
      if (exit_done) begin
        done_ctx_reg <= out_ctx;
      end else if (drop_pending_reg) begin
        done_ctx_reg <= drop_pending_ctx_reg;
      end else begin
        done_ctx_reg <= drop_ctx;
      end

      if (exit_done) begin
        drop_pending_reg <= drop_pending_reg || drop_valid;
        if (!drop_pending_reg) begin
          drop_pending_ctx_reg <= drop_ctx;
        end
      end else if (drop_pending_reg) begin
        drop_pending_reg     <= drop_valid;
        drop_pending_ctx_reg <= drop_ctx;
      end
    end
  end

  assign gate_open     = gate_open_reg && gram_idle && !skid_valid;
  assign ce_group_done = done_reg;
  assign ce_group_ctx  = done_ctx_reg;

endmodule
