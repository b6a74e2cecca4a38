// Channel-estimate admission and token

`include "hmd_defs.vh"

module hmd_ce_gate #(
    // Derived, leave at default
    parameter CYCLES_W = 16,
    parameter BLOCK_INDEX_W = 2,
    parameter ROW_INDEX_W = 4,
    parameter BEATS_W = 7
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [      CYCLES_W-1:0] queued_apply_cycles,
    input  wire [      CYCLES_W-1:0] queued_tail_cycles,
    input  wire [      CYCLES_W-1:0] build_pending_cycles,
    input  wire [      CYCLES_W-1:0] build_short_cycles,
    input  wire                      gram_idle,
    input  wire                      head_kbest,
    input  wire [       BEATS_W-1:0] head_beats,
    input  wire                      head_known,
    output wire                      gate_open,
    output wire                      gate_ahead,
    output wire                      gate_cut,
    output wire                      gate_free,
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
  localparam SUM_W = CYCLES_W + 2;
  localparam [SUM_W-1:0] GATE_LIMIT = `HMD_CE_GATE_CYCLES;
  localparam [SUM_W-1:0] KB_TAIL = `HMD_KB_TAIL_CYCLES;

  reg               gate_open_reg;
  reg  [ SUM_W-1:0] base_limit_reg;
  reg  [ SUM_W-1:0] strict_limit_reg;
  wire [ SUM_W-1:0] tail_next;
  reg  [ SEQ_W-1:0] seq_reg;
  reg               out_valid_reg;
  reg  [ITEM_W-1:0] out_item_reg;
  reg               done_reg;
  reg  [ CTX_W-1:0] done_ctx_reg;

  wire [BEAT_W-1:0] masked_data;
  wire [ TOK_W-1:0] token;
  wire [ITEM_W-1:0] item_in;
  wire              fire;
  wire              out_last;
  wire [ TOK_W-1:0] out_tok;
  wire [ CTX_W-1:0] out_ctx;
  wire              out_killed;
  wire              out_leave;
  wire              exit_done;

  genvar lane;

  // Admission budget
  // A group still in the Gram stage is not yet counted by the build estimate,
  // so a new group is admitted only once the Gram stage and the register in
  // front of it are empty. Otherwise the second group of a burst slips in
  // behind the first one's build and misses the latency target.
  //
  // The K-best search tail is taken out of the queued work and counted as
  // the larger of the tail left ahead and, for a K-best group, its own
  // search. The latency target runs from the group's last estimate beat and
  // the work ahead drains while the beats arrive, so the tail is counted
  // less the group's beats. The rest of the work is counted in full.
  wire [SUM_W-1:0] beats;
  wire             base_fits;
  wire             tail_fits;
  wire             own_tail_fits;
  wire             strict_fits;
  wire             gate_next;
  wire             gate_fits;

  // Compare the work ahead with a limit
  // The sum and the limit's complement are added in one carry chain, which
  // carries out exactly when the work is above the limit.
  function automatic work_fits;
    input [CYCLES_W-1:0] build;
    input [SUM_W-1:0] limit;
    reg [SUM_W:0] total;
    begin
      total  = {3'b000, queued_apply_cycles} + {3'b000, build} + {1'b0, ~limit};
      work_fits = !total[SUM_W];
    end
  endfunction

  // Register the limits
  // The half cycle that the work inputs leave holds their sum and one
  // comparison, so the limits that the tail ahead sets are registered. The
  // tail ahead falls by one a cycle as the last K-best element drains, so
  // the register takes it one lower, and a tail that rises is only counted
  // a cycle late, which shuts the gate for that cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      base_limit_reg   <= GATE_LIMIT;
      strict_limit_reg <= GATE_LIMIT - KB_TAIL;
    end else begin
      base_limit_reg   <= GATE_LIMIT + tail_next;
      strict_limit_reg <= GATE_LIMIT - KB_TAIL + tail_next;
    end
  end

  assign tail_next     = (queued_tail_cycles == {CYCLES_W{1'b0}}) ? {SUM_W{1'b0}} :
      {2'b00, queued_tail_cycles - 1'b1};
  assign beats         = {{(SUM_W - BEATS_W) {1'b0}}, head_beats};
  assign base_fits     = work_fits(build_pending_cycles, base_limit_reg);
  assign tail_fits     = work_fits(build_pending_cycles, GATE_LIMIT + beats);
  assign own_tail_fits = work_fits(build_pending_cycles, strict_limit_reg + beats);
  assign strict_fits   = work_fits(build_pending_cycles, strict_limit_reg);
  assign gate_next     = gram_idle && base_fits && (head_kbest ? own_tail_fits : tail_fits);

  // Without a known head the next group is judged as the strictest, a K-best
  // group of no beats. The port gives no head in the cycle of a load, so no
  // path runs from the loading job's bank to the gate's registers, and the
  // loading job's own settings count from the next cycle.
  assign gate_fits     = head_known ? gate_next : (gram_idle && strict_fits);

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_open_reg <= 1'b0;
    end else begin
      gate_open_reg <= gate_fits;
    end
  end

  assign gate_free = gram_idle && !out_valid_reg;
  assign gate_open = gate_open_reg && gate_free;

  // Decide the port's TREADY hold
  // The port registers this for TREADY, so it is the gate of the next cycle,
  // with the register in front of the Gram stage empty and no beat entering
  // it.
  assign gate_ahead = gate_fits && !out_valid_reg && !s_valid;

  // A beat inside a group can still turn out to start the next job's group,
  // when it ends the head with TAG or when an abort reaches the port after
  // it. Such an end abandons the group in the Gram stage, so the strictest
  // group would then fit once that stage empties. Only a group of one or two
  // estimate beats can wait at the front after its last handshake, because
  // a longer group's later beats wait outside the port's buffer, so the
  // strictest group is judged with the work ahead of such a group.
  assign gate_cut = work_fits(build_short_cycles, strict_limit_reg);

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

  // Number groups
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_reg <= {SEQ_W{1'b0}};
    end else if ((fire && s_last) || drop_valid) begin
      seq_reg <= seq_reg + 1'b1;
    end
  end

  // Register towards the Gram stage
  // One beat is enough, because the port's input buffer already registers the
  // beat. The register keeps the port's judgment, which reads the job and
  // queue state, off the path to the Gram stage. Its ready follows the Gram
  // stage's ready, which that stage forms from its own registers.
  assign item_in    = {s_last, s_layer, s_block, token, masked_data};
  assign out_tok    = out_item_reg[BEAT_W+:TOK_W];
  assign out_ctx    = out_tok[`HMD_T_CTX_LSB+:CTX_W];
  assign out_last   = out_item_reg[ITEM_W-1];
  assign out_killed = kill[out_ctx];
  assign out_leave  = m_ce_ready || out_killed;
  assign s_ready    = !out_valid_reg || out_leave;
  assign fire       = s_valid && s_ready;
  assign exit_done  = out_valid_reg && out_leave && out_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (s_ready) begin
      out_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      out_item_reg <= item_in;
    end
  end

  // Drop beats of killed contexts
  assign m_ce_valid = rst_n && out_valid_reg && !out_killed;
  assign m_ce_data  = out_item_reg[BEAT_W-1:0];
  assign m_ce_tok   = out_tok;
  assign m_ce_block = out_item_reg[BEAT_W+TOK_W+:BLOCK_INDEX_W];
  assign m_ce_layer = out_item_reg[BEAT_W+TOK_W+BLOCK_INDEX_W+:ROW_INDEX_W];
  assign m_ce_last  = out_last;

  // Report groups sent or dropped
  // A group cut short at the port is reported from the port's drop. The port
  // drops a group only while it is open, and the register holds one beat, so
  // a group's last beat has always left the register before the next group
  // can be cut short and the two reports never meet.
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg     <= 1'b0;
      done_ctx_reg <= {CTX_W{1'b0}};
    end else begin
      done_reg     <= exit_done || drop_valid;
      done_ctx_reg <= exit_done ? out_ctx : drop_ctx;
    end
  end

  assign ce_group_done = done_reg;
  assign ce_group_ctx  = done_ctx_reg;

endmodule
