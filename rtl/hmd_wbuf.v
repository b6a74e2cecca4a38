// W slot double buffer

`include "hmd_defs.vh"

module hmd_wbuf #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter LAYER_W = $clog2(`HMD_MAX_LAYERS),
    parameter ENTRY_W = $clog2(`HMD_MAX_ANT),
    parameter CYCLES_W = 16,
    parameter KB_ROWS = (NUM_LAYERS < `HMD_KB_MAX_LAYERS) ? NUM_LAYERS : `HMD_KB_MAX_LAYERS,
    parameter WR_DATA_W = `HMD_WR_DATA_W(NUM_ANT, NUM_LAYERS),
    parameter WR_SHIFT_W = `HMD_WR_SHIFT_W(NUM_ANT)
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [              `HMD_NUM_CTX-1:0] kill,
    input  wire                                  bld_claim,
    output wire                                  bld_slot_free,
    output wire                                  bld_claim_slot,
    input  wire                                  bld_rec_we,
    input  wire                                  bld_rec_slot,
    input  wire [                `HMD_REC_W-1:0] bld_rec,
    input  wire                                  bld_we,
    input  wire                                  bld_slot,
    input  wire [                   LAYER_W-1:0] bld_row,
    input  wire [               `HMD_WBLK_W-1:0] bld_block,
    input  wire [                 WR_DATA_W-1:0] bld_wdata,
    input  wire                                  bld_shift_we,
    input  wire [                   ENTRY_W-1:0] bld_shift_row,
    input  wire [                WR_SHIFT_W-1:0] bld_shift,
    input  wire                                  bld_ns_set,
    input  wire                                  bld_done,
    input  wire                                  bld_abandon,
    input  wire                                  jr_we,
    input  wire                                  jr_slot,
    input  wire [                   LAYER_W-1:0] jr_layer,
    input  wire [                 `HMD_JR_W-1:0] jr_data,
    input  wire                                  prm_we,
    input  wire                                  prm_slot,
    input  wire [                   LAYER_W-1:0] prm_layer,
    input  wire [                `HMD_PRM_W-1:0] prm_data,
    input  wire                                  prm_done,
    output wire                                  app_valid,
    output wire                                  app_slot,
    output wire [                `HMD_REC_W-1:0] app_rec,
    output wire [     KB_ROWS*`HMD_KB_ROW_W-1:0] app_kb_rows,
    input  wire                                  app_take,
    input  wire                                  app_rd_slot,
    input  wire [               `HMD_WBLK_W-1:0] app_rd_block,
    output wire [    NUM_LAYERS*`HMD_BEAT_W-1:0] app_rd_coef,
    output wire [ `HMD_MAX_ANT*`HMD_SHIFT_W-1:0] app_shift_vec,
    output wire [`HMD_MAX_LAYERS*`HMD_PRM_W-1:0] app_prm_vec,
    output wire [ `HMD_MAX_LAYERS*`HMD_JR_W-1:0] app_jr_vec,
    input  wire                                  app_release,
    input  wire                                  app_release_slot,
    input  wire [                  CYCLES_W-1:0] app_remaining,
    input  wire [                  CYCLES_W-1:0] out_backlog,
    output wire [                  CYCLES_W-1:0] queued_apply_cycles,
    output wire [                  CYCLES_W-1:0] queued_tail_cycles
);

  localparam NUM_BLOCKS = NUM_ANT / `HMD_LANES;
  localparam SLOTS = 2;
  localparam REC_W = `HMD_REC_W;
  localparam PRM_W = `HMD_PRM_W;
  localparam SHIFT_W = `HMD_SHIFT_W;
  localparam ROWS = `HMD_MAX_LAYERS;
  localparam ENTRIES = `HMD_MAX_ANT;
  localparam GRANULES = `HMD_LANES;
  localparam GRANULE_W = NUM_LAYERS * 2 * `HMD_IQ_W;
  localparam ROW_GRANULES = GRANULES / NUM_LAYERS;
  localparam BUS_GRANULES = WR_DATA_W / GRANULE_W;
  localparam BLOCK_SLOTS = `HMD_MAX_BLOCKS + 1;
  localparam BLOCK_R = `HMD_WBLK_R;
  localparam JR_W = `HMD_JR_W;
  localparam R_ROW = `HMD_JAC_R_SHIFT_ROW;
  localparam WORD_W = $clog2(SLOTS * BLOCK_SLOTS);
  localparam [WORD_W-1:0] SLOT_STRIDE = BLOCK_SLOTS;
  localparam CTX_W = `HMD_CTX_W;
  localparam BLOCKS_W = `HMD_R_MOD_LSB - `HMD_R_BLOCKS_LSB;
  localparam GSIZE_W = `HMD_R_GSIZE_W;
  localparam GROUP_CYCLES_W = 13;
  localparam [CYCLES_W:0] CYCLES_MAX = {1'b0, {CYCLES_W{1'b1}}};
  localparam KB_ROW_W = `HMD_KB_ROW_W;
  localparam ROW_W = ROW_GRANULES * GRANULE_W;
  localparam integer KB_TAIL_CYCLES = `HMD_KB_TAIL_CYCLES;
  localparam TAIL_W = $clog2(KB_TAIL_CYCLES + 1);
  localparam [TAIL_W-1:0] KB_TAIL = KB_TAIL_CYCLES[TAIL_W-1:0];

  // Slot states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] SLOT_FREE = 2'd0;
  localparam [STATE_W-1:0] SLOT_BUILDING = 2'd1;
  localparam [STATE_W-1:0] SLOT_READY = 2'd2;
  localparam [STATE_W-1:0] SLOT_IN_USE = 2'd3;

  // Apply cycles per element cycle of a group of 14 symbols by 12
  // subcarriers, doubled for each step of the group size
  localparam [GROUP_CYCLES_W-1:0] BLOCK_CYCLES_12 = `HMD_SYMBOLS * 12;
  localparam SIZE_SHIFT_W = 2;
  localparam [SIZE_SHIFT_W-1:0] SIZE_SHIFT_12 = 0;
  localparam [SIZE_SHIFT_W-1:0] SIZE_SHIFT_24 = 1;
  localparam [SIZE_SHIFT_W-1:0] SIZE_SHIFT_48 = 2;

  genvar slot_index;
  genvar row;
  genvar block;

  integer                            slot;
  integer                            queued_slot;

  // Control registers
  reg     [       SLOTS*STATE_W-1:0] slot_state_reg;
  reg     [       SLOTS*STATE_W-1:0] slot_state_next;
  reg     [               SLOTS-1:0] w_done_reg;
  reg     [               SLOTS-1:0] w_done_next;
  reg     [               SLOTS-1:0] prm_done_reg;
  reg     [               SLOTS-1:0] prm_done_next;
  reg     [               SLOTS-1:0] rec_valid_reg;
  reg     [               SLOTS-1:0] rec_valid_next;
  reg     [               SLOTS-1:0] ns_reg;
  reg     [               SLOTS-1:0] ns_next;
  reg                                oldest_reg;
  reg                                oldest_next;
  reg     [            CYCLES_W-1:0] queued_apply_cycles_reg;
  reg     [            CYCLES_W-1:0] queued_tail_cycles_reg;

  // Slot records
  reg     [         SLOTS*REC_W-1:0] rec_reg;
  reg     [SLOTS*GROUP_CYCLES_W-1:0] group_cycles_reg;
  reg     [SLOTS*GROUP_CYCLES_W-1:0] exact_cycles_reg;
  reg     [               REC_W-1:0] app_rec_value;

  // Per-slot conditions
  wire    [               SLOTS-1:0] is_free;
  wire    [               SLOTS-1:0] is_building;
  wire    [               SLOTS-1:0] is_ready;
  wire    [               SLOTS-1:0] is_pending;
  wire    [               SLOTS-1:0] killed;
  wire    [               SLOTS-1:0] claim_hit;
  wire    [               SLOTS-1:0] rec_hit;
  wire    [               SLOTS-1:0] done_hit;
  wire    [               SLOTS-1:0] abandon_hit;
  wire    [               SLOTS-1:0] ns_hit;
  wire    [               SLOTS-1:0] prm_done_hit;
  wire    [               SLOTS-1:0] take_hit;
  wire    [               SLOTS-1:0] release_hit;
  wire    [               SLOTS-1:0] not_free_next;
  wire    [               SLOTS-1:0] slot_dl;
  wire    [               SLOTS-1:0] slot_jacobi;
  wire    [               SLOTS-1:0] slot_kbest;
  wire    [               SLOTS-1:0] is_in_use;

  wire                               candidate;

  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_condition
      wire [STATE_W-1:0] state;
      wire [  CTX_W-1:0] ctx;

      assign state = slot_state_reg[slot_index*STATE_W+:STATE_W];
      assign ctx = rec_reg[slot_index*REC_W+`HMD_R_CTX_LSB+:CTX_W];

      assign slot_dl[slot_index] = rec_valid_reg[slot_index] && rec_reg[slot_index*REC_W+`HMD_R_DIR_BIT];
      assign slot_jacobi[slot_index] = rec_valid_reg[slot_index] && !rec_reg[slot_index*REC_W+`HMD_R_DIR_BIT]
          && rec_reg[slot_index*REC_W+`HMD_R_MODE_BIT];
      assign slot_kbest[slot_index] = rec_valid_reg[slot_index] && !rec_reg[slot_index*REC_W+`HMD_R_DIR_BIT]
          && rec_reg[slot_index*REC_W+`HMD_R_KBEST_BIT];
      assign is_free[slot_index] = (state == SLOT_FREE);
      assign is_building[slot_index] = (state == SLOT_BUILDING);
      assign is_ready[slot_index] = (state == SLOT_READY);
      assign is_in_use[slot_index] = (state == SLOT_IN_USE);
      assign is_pending[slot_index] = is_building[slot_index] || is_ready[slot_index];
      assign killed[slot_index] = rec_valid_reg[slot_index] && kill[ctx];

      assign claim_hit[slot_index] = bld_claim && is_free[slot_index] && (bld_claim_slot == slot_index);
      assign rec_hit[slot_index] = bld_rec_we && (bld_rec_slot == slot_index)
          && (is_building[slot_index] || claim_hit[slot_index]);
      assign done_hit[slot_index] = bld_done && (bld_slot == slot_index);
      assign abandon_hit[slot_index] = bld_abandon && (bld_slot == slot_index);
      assign ns_hit[slot_index] = bld_ns_set && (bld_slot == slot_index)
          && (is_building[slot_index] || claim_hit[slot_index]);
      assign prm_done_hit[slot_index] = prm_done && (prm_slot == slot_index);
      assign take_hit[slot_index] = app_take && app_valid && (app_slot == slot_index);
      assign release_hit[slot_index] = app_release && (app_release_slot == slot_index);
      assign not_free_next[slot_index] = (slot_state_next[slot_index*STATE_W+:STATE_W] != SLOT_FREE);
    end
  endgenerate

  // Build side
  // A claim takes the lowest free slot.
  assign bld_slot_free  = |is_free;
  assign bld_claim_slot = !is_free[0];

  // Slot state machines
  // A READY slot of a killed context is freed at once. A BUILDING slot of a
  // killed context is freed by bld_abandon, or when bld_done has been seen,
  // because the parameter step of a dropped group may never finish. A
  // downlink or K-best slot has no parameter step.
  always @(*) begin
    slot_state_next = slot_state_reg;
    w_done_next     = w_done_reg;
    prm_done_next   = prm_done_reg;
    rec_valid_next  = rec_valid_reg;
    ns_next         = ns_reg;

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      case (slot_state_reg[slot*STATE_W+:STATE_W])
        SLOT_FREE: begin
          if (claim_hit[slot]) begin
            slot_state_next[slot*STATE_W+:STATE_W] = SLOT_BUILDING;
            w_done_next[slot]                      = 1'b0;
            prm_done_next[slot]                    = 1'b0;
            rec_valid_next[slot]                   = rec_hit[slot];
            ns_next[slot]                          = ns_hit[slot];
          end
        end

        SLOT_BUILDING: begin
          w_done_next[slot]    = w_done_reg[slot] || done_hit[slot];
          prm_done_next[slot]  = prm_done_reg[slot] || prm_done_hit[slot];
          rec_valid_next[slot] = rec_valid_reg[slot] || rec_hit[slot];
          ns_next[slot]        = ns_reg[slot] || ns_hit[slot];

          if (abandon_hit[slot]) begin
            slot_state_next[slot*STATE_W+:STATE_W] = SLOT_FREE;
          end else if (killed[slot] && w_done_next[slot]) begin
            slot_state_next[slot*STATE_W+:STATE_W] = SLOT_FREE;
          end else if (w_done_next[slot] && (prm_done_next[slot] || slot_dl[slot] || slot_kbest[slot])) begin
            slot_state_next[slot*STATE_W+:STATE_W] = SLOT_READY;
          end
        end

        SLOT_READY: begin
          if (killed[slot]) begin
            slot_state_next[slot*STATE_W+:STATE_W] = SLOT_FREE;
          end else if (take_hit[slot]) begin
            slot_state_next[slot*STATE_W+:STATE_W] = SLOT_IN_USE;
          end
        end

        SLOT_IN_USE: begin
          if (release_hit[slot]) begin
            slot_state_next[slot*STATE_W+:STATE_W] = SLOT_FREE;
          end
        end
      endcase
    end
  end

  // Build order
  // oldest_reg names the slot claimed first among the slots in use. A slot
  // claimed while the other is free or being freed becomes the oldest.
  always @(*) begin
    oldest_next = oldest_reg;

    if (claim_hit[0] && !not_free_next[1]) begin
      oldest_next = 1'b0;
    end else if (claim_hit[1] && !not_free_next[0]) begin
      oldest_next = 1'b1;
    end else if (!not_free_next[oldest_reg] && not_free_next[!oldest_reg]) begin
      oldest_next = !oldest_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_state_reg <= {SLOTS{SLOT_FREE}};
      w_done_reg     <= {SLOTS{1'b0}};
      prm_done_reg   <= {SLOTS{1'b0}};
      rec_valid_reg  <= {SLOTS{1'b0}};
      ns_reg         <= {SLOTS{1'b0}};
      oldest_reg     <= 1'b0;
    end else begin
      slot_state_reg <= slot_state_next;
      w_done_reg     <= w_done_next;
      prm_done_reg   <= prm_done_next;
      rec_valid_reg  <= rec_valid_next;
      ns_reg         <= ns_next;
      oldest_reg     <= oldest_next;
    end
  end

  // Apply hand-over
  // Slots go to apply in build order. The oldest slot that apply has not
  // taken yet is offered once it is READY. The kill of a slot's context
  // wins over a take in the same cycle, on this side and in apply, so that
  // the kill level reaches neither app_valid nor app_take.
  assign candidate = is_pending[oldest_reg] ? oldest_reg : !oldest_reg;
  assign app_valid = is_ready[candidate];
  assign app_slot  = candidate;
  assign app_rec   = app_rec_value;

  // The near-singular flag can be raised after the record is written
  always @(*) begin
    app_rec_value = rec_reg[candidate*REC_W+:REC_W];
    app_rec_value[`HMD_R_NS_BIT] = app_rec_value[`HMD_R_NS_BIT] || ns_reg[candidate];
  end

  // Records
  // The apply cycles of the group are worked out when its record arrives,
  // at the cost of one element: its blocks on the downlink, the larger of
  // its blocks and its demapper cycles on the uplink, and in Jacobi mode
  // the blocks, the initial estimate and the K iterations in place of the
  // blocks. A Jacobi group found near-singular later is applied as an
  // exact group, so its exact cost is kept as well. A K-best group costs
  // the larger of its blocks and the search interval.
  localparam DEMAP_WAYS = (NUM_LAYERS < 4) ? NUM_LAYERS : 4;
  localparam WAYS_LOG2 = $clog2(DEMAP_WAYS);
  localparam integer WAYS_LESS_ONE = DEMAP_WAYS - 1;
  localparam LAYERS_W = `HMD_D_LAYERS_W;
  localparam PASSES_W = LAYERS_W + 1;
  localparam COUNT_W = $clog2(`HMD_MAX_BLOCKS + 1);
  localparam COST_W = 4;
  localparam [PASSES_W-1:0] WAYS_ROUND = WAYS_LESS_ONE[PASSES_W-1:0];

  // The initial estimate, and one more because the field holds K - 1
  localparam [COST_W-1:0] ESTIMATE_COST = 2;
  localparam [COST_W-1:0] KB_INTERVAL = `HMD_KB_INTERVAL;

  wire [      BLOCKS_W-1:0] rec_blocks;
  wire [       COUNT_W-1:0] rec_block_count;
  wire [      PASSES_W-1:0] rec_passes;
  wire [        COST_W-1:0] rec_block_cost;
  wire [        COST_W-1:0] rec_loop_cost;
  wire [        COST_W-1:0] rec_cost;
  wire [        COST_W-1:0] rec_exact_cost;
  wire [        COST_W-1:0] rec_kb_cost;
  wire                      rec_dl;
  wire                      rec_jacobi;
  wire                      rec_kbest;

  reg  [  SIZE_SHIFT_W-1:0] rec_size_shift;
  wire [GROUP_CYCLES_W-1:0] rec_group_cycles;
  wire [GROUP_CYCLES_W-1:0] rec_exact_cycles;

  assign rec_blocks = bld_rec[`HMD_R_BLOCKS_LSB+:BLOCKS_W];
  assign rec_dl = bld_rec[`HMD_R_DIR_BIT];
  assign rec_jacobi = bld_rec[`HMD_R_MODE_BIT] && !rec_dl;
  assign rec_kbest = bld_rec[`HMD_R_KBEST_BIT] && !rec_dl;
  assign rec_passes = ({1'b0, bld_rec[`HMD_R_LAYERS_LSB+:LAYERS_W]} + WAYS_ROUND) >> WAYS_LOG2;
  assign rec_block_cost = {{(COST_W - COUNT_W) {1'b0}}, rec_block_count};
  assign rec_loop_cost = rec_jacobi
      ? rec_block_cost + {{(COST_W - `HMD_R_ITER_W) {1'b0}}, bld_rec[`HMD_R_ITER_LSB+:`HMD_R_ITER_W]} + ESTIMATE_COST
      : rec_block_cost;
  assign rec_kb_cost = (rec_block_cost > KB_INTERVAL) ? rec_block_cost : KB_INTERVAL;
  assign rec_cost = rec_kbest ? rec_kb_cost
                  : rec_dl ? rec_block_cost
                  : ({{(PASSES_W - COST_W) {1'b0}}, rec_loop_cost} < rec_passes) ? rec_passes[COST_W-1:0]
                  : rec_loop_cost;
  assign rec_exact_cost = rec_kbest ? rec_kb_cost
                        : (rec_dl || {{(PASSES_W - COUNT_W) {1'b0}}, rec_block_count} >= rec_passes)
                        ? rec_block_cost : rec_passes[COST_W-1:0];

  // Count the active blocks
  reg [COUNT_W-1:0] block_count;

  always @(*) begin : b_block_count
    integer b;

    block_count = {COUNT_W{1'b0}};
    for (b = 0; b < BLOCKS_W; b = b + 1) begin
      block_count = block_count + {{(COUNT_W - 1) {1'b0}}, rec_blocks[b]};
    end
  end

  assign rec_block_count = block_count;

  // Scale the cost by the group size
  // The cost is multiplied by a constant and shifted, so that no multiplier
  // of two record fields sits behind the record port.
  always @(*) begin
    case (bld_rec[`HMD_R_GSIZE_LSB+:GSIZE_W])
      `HMD_GS_12: rec_size_shift = SIZE_SHIFT_12;
      `HMD_GS_24: rec_size_shift = SIZE_SHIFT_24;
      default: rec_size_shift = SIZE_SHIFT_48;
    endcase
  end

  assign rec_group_cycles = ({{(GROUP_CYCLES_W - COST_W) {1'b0}}, rec_cost} * BLOCK_CYCLES_12) << rec_size_shift;
  assign rec_exact_cycles = ({{(GROUP_CYCLES_W - COST_W) {1'b0}}, rec_exact_cost} * BLOCK_CYCLES_12) << rec_size_shift;

  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_record
      always @(posedge clk) begin
        if (rec_hit[slot_index]) begin
          rec_reg[slot_index*REC_W+:REC_W] <= bld_rec;
          group_cycles_reg[slot_index*GROUP_CYCLES_W+:GROUP_CYCLES_W] <= rec_group_cycles;
          exact_cycles_reg[slot_index*GROUP_CYCLES_W+:GROUP_CYCLES_W] <= rec_exact_cycles;
        end
      end
    end
  endgenerate

  // Queued apply work
  // A slot counts from the end of its weight writes until apply takes it,
  // and the IN_USE slot counts through app_remaining. The build stops
  // counting its group when the last parameter request is taken, several
  // cycles before prm_done, so a slot waiting for its parameters is counted
  // here to leave no gap for a group to slip through the estimate gate.
  // While a K-best group is counted, queued or with cycles left in apply,
  // the search tail is added once, because later groups leave only after
  // the search has drained. Once its last element has left apply, the tail
  // counts down, which keeps the mark until that element has left the search.
  // The output beats of started elements are added at a cycle each, because
  // a later group's output leaves the port behind them.
  reg [CYCLES_W:0] slot_work;
  reg [SLOTS*GROUP_CYCLES_W-1:0] slot_cycles;
  reg [SLOTS-1:0] slot_counted;
  reg kb_queued;
  reg kb_in_use;
  reg [TAIL_W-1:0] kb_tail_reg;
  wire kb_counted;
  wire [TAIL_W-1:0] kb_tail_left;
  wire [CYCLES_W:0] full_tail_work;
  wire [CYCLES_W:0] left_tail_work;
  wire [CYCLES_W:0] queued_sum;

  always @(*) begin : b_slot_cycles
    integer index;

    for (index = 0; index < SLOTS; index = index + 1) begin
      slot_cycles[index*GROUP_CYCLES_W+:GROUP_CYCLES_W] =
          (ns_reg[index] || rec_reg[index*REC_W+`HMD_R_NS_BIT])
          ? exact_cycles_reg[index*GROUP_CYCLES_W+:GROUP_CYCLES_W]
          : group_cycles_reg[index*GROUP_CYCLES_W+:GROUP_CYCLES_W];
    end
  end

  // Sum the slots
  always @(*) begin
    slot_work = {(CYCLES_W + 1) {1'b0}};
    kb_queued = 1'b0;
    kb_in_use = 1'b0;
    for (queued_slot = 0; queued_slot < SLOTS; queued_slot = queued_slot + 1) begin
      slot_counted[queued_slot] = (is_ready[queued_slot] || (is_building[queued_slot] && w_done_reg[queued_slot]))
          && !killed[queued_slot];
      if (slot_counted[queued_slot]) begin
        slot_work = slot_work
            + {{(CYCLES_W + 1 - GROUP_CYCLES_W) {1'b0}}, slot_cycles[queued_slot*GROUP_CYCLES_W+:GROUP_CYCLES_W]};
      end
      kb_queued = kb_queued || (slot_kbest[queued_slot] && slot_counted[queued_slot]);
      kb_in_use = kb_in_use || (slot_kbest[queued_slot] && is_in_use[queued_slot]);
    end
  end

  // Add the search tail both ways
  assign full_tail_work = slot_work + {{(CYCLES_W + 1 - TAIL_W) {1'b0}}, KB_TAIL};
  assign left_tail_work = slot_work + {{(CYCLES_W + 1 - TAIL_W) {1'b0}}, kb_tail_reg};

  // Add the ports last
  hmd_wbuf_sum #(
      .CYCLES_W(CYCLES_W)
  ) u_sum (
      .app_remaining (app_remaining),
      .out_backlog   (out_backlog),
      .kb_queued     (kb_queued),
      .kb_in_use     (kb_in_use),
      .full_tail_work(full_tail_work),
      .left_tail_work(left_tail_work),
      .kb_counted    (kb_counted),
      .queued_sum    (queued_sum)
  );

  // Count down the search tail
  assign kb_tail_left = kb_counted ? KB_TAIL : kb_tail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kb_tail_reg <= {TAIL_W{1'b0}};
    end else if (kb_counted) begin
      kb_tail_reg <= KB_TAIL;
    end else if (kb_tail_reg != {TAIL_W{1'b0}}) begin
      kb_tail_reg <= kb_tail_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_apply_cycles_reg <= {CYCLES_W{1'b0}};
    end else if (queued_sum > CYCLES_MAX) begin
      queued_apply_cycles_reg <= {CYCLES_W{1'b1}};
    end else begin
      queued_apply_cycles_reg <= queued_sum[CYCLES_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_tail_cycles_reg <= {CYCLES_W{1'b0}};
    end else begin
      queued_tail_cycles_reg <= {{(CYCLES_W - TAIL_W) {1'b0}}, kb_tail_left};
    end
  end

  assign queued_apply_cycles = queued_apply_cycles_reg;
  assign queued_tail_cycles  = queued_tail_cycles_reg;

  // Coefficient storage
  // Each block word of a slot is cut into sixteen granules of one antenna's
  // layers. A downlink write fills one granule of every block of the slot's
  // record, block b from bus granule b, and an uplink write fills the
  // granules of one layer row. The writers repeat their data across the bus,
  // so that at 16 layers, and with one block, both kinds find a granule in
  // the same bits. The Jacobi matrix is a fifth block of layer rows. The
  // read port registers the block of app_rd_slot for every granule.
  localparam BLOCK_BITS = GRANULES * GRANULE_W;
  localparam integer R_WORD = {29'd0, BLOCK_R};

  wire                        write_dl;
  wire [    NUM_BLOCKS-1:0] write_blocks;
  wire [        WORD_W-1:0] rd_word;
  wire [SLOTS*BLOCK_BITS-1:0] r_blocks;

  assign write_dl = slot_dl[bld_slot];
  assign write_blocks = rec_reg[bld_slot*REC_W+`HMD_R_BLOCKS_LSB+:NUM_BLOCKS];
  assign rd_word  = app_rd_slot ? SLOT_STRIDE + {1'b0, app_rd_block} : {1'b0, app_rd_block};

  generate
    for (row = 0; row < GRANULES; row = row + 1) begin : g_granule
      localparam [LAYER_W-1:0] GRANULE_ID = row;
      localparam integer LAYER_INDEX = row / ROW_GRANULES;
      localparam [LAYER_W-1:0] LAYER_ROW = LAYER_INDEX[LAYER_W-1:0];
      localparam ROW_LSB = (row % ROW_GRANULES) * GRANULE_W;

      wire [SLOTS*BLOCK_SLOTS*GRANULE_W-1:0] words;
      wire row_hit;

      reg [GRANULE_W-1:0] rd_coef_reg;

      assign row_hit = write_dl ? (bld_row == GRANULE_ID) : (bld_row == LAYER_ROW);

      for (block = 0; block < BLOCK_SLOTS; block = block + 1) begin : g_block
        if (block < NUM_BLOCKS || block == BLOCK_R) begin : g_stored
          localparam DL_LSB = ((NUM_BLOCKS > 1) ? block % NUM_BLOCKS : row % BUS_GRANULES) * GRANULE_W;
          localparam UL_LSB = (ROW_GRANULES > 1) ? ROW_LSB : (block % BUS_GRANULES) * GRANULE_W;

          wire block_hit;
          wire [GRANULE_W-1:0] write_data;

          if (block < NUM_BLOCKS) begin : g_antennas
            assign block_hit = write_dl ? write_blocks[block] : (bld_block == block);
          end else begin : g_r
            assign block_hit = !write_dl && (bld_block == block);
          end

          assign write_data = write_dl ? bld_wdata[DL_LSB+:GRANULE_W] : bld_wdata[UL_LSB+:GRANULE_W];

          for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_slot
            reg [GRANULE_W-1:0] coef_reg;

            always @(posedge clk) begin
              if (bld_we && is_building[slot_index] && (bld_slot == slot_index) && row_hit && block_hit) begin
                coef_reg <= write_data;
              end
            end

            assign words[(slot_index*BLOCK_SLOTS+block)*GRANULE_W+:GRANULE_W] = coef_reg;
          end
        end else begin : g_absent
          for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_slot
            assign words[(slot_index*BLOCK_SLOTS+block)*GRANULE_W+:GRANULE_W] = {GRANULE_W{1'b0}};
          end
        end
      end

      always @(posedge clk) begin
        rd_coef_reg <= words[rd_word*GRANULE_W+:GRANULE_W];
      end

      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_r_block
        assign r_blocks[slot_index*BLOCK_BITS+row*GRANULE_W+:GRANULE_W] =
            words[(slot_index*BLOCK_SLOTS+R_WORD)*GRANULE_W+:GRANULE_W];
      end

      assign app_rd_coef[row*GRANULE_W+:GRANULE_W] = rd_coef_reg;
    end
  endgenerate

  // Offer the K-best record rows of the offered slot
  // The search loads them while the slot is offered. They sit in the rows
  // of block R and do not change while the slot is READY.
  generate
    for (row = 0; row < KB_ROWS; row = row + 1) begin : g_kb_row
      assign app_kb_rows[row*KB_ROW_W+:KB_ROW_W] = r_blocks[candidate*BLOCK_BITS+row*ROW_W+:KB_ROW_W];
    end
  endgenerate

  // Shift storage
  // An uplink slot has a shift per layer and reads zero above them, a
  // downlink slot has a shift per antenna, written for antenna lane
  // bld_shift_row of every block of the slot's record, block b from bus
  // lane b. A Jacobi slot also has the shifts of its R rows from entry 16.
  wire read_dl;
  wire read_jacobi;

  assign read_dl = slot_dl[app_rd_slot];
  assign read_jacobi = slot_jacobi[app_rd_slot];

  generate
    for (row = 0; row < ENTRIES; row = row + 1) begin : g_entry
      localparam R_ENTRY = (row >= R_ROW) && (row < R_ROW + NUM_LAYERS);

      if (row < NUM_ANT || row < NUM_LAYERS || R_ENTRY) begin : g_stored
        localparam [ENTRY_W-1:0] ENTRY_ID = row;
        localparam [0:0] LAYER_ENTRY = (row < NUM_LAYERS) ? 1'b1 : 1'b0;
        localparam [0:0] ANTENNA_ENTRY = (row < NUM_ANT) ? 1'b1 : 1'b0;
        localparam [0:0] JACOBI_ENTRY = R_ENTRY ? 1'b1 : 1'b0;
        localparam integer ENTRY_BLOCK = (row / GRANULES) % NUM_BLOCKS;
        localparam integer LANE_INDEX = row % GRANULES;
        localparam [LAYER_W-1:0] ENTRY_LANE = LANE_INDEX[LAYER_W-1:0];

        wire [SLOTS*SHIFT_W-1:0] shifts;
        wire                     entry_hit;
        wire                     visible;

        if (row < NUM_ANT) begin : g_antenna
          assign entry_hit = write_dl ? (write_blocks[ENTRY_BLOCK] && (bld_shift_row[LAYER_W-1:0] == ENTRY_LANE))
              : (bld_shift_row == ENTRY_ID);
        end else begin : g_above
          assign entry_hit = !write_dl && (bld_shift_row == ENTRY_ID);
        end

        reg  [      SHIFT_W-1:0] rd_shift_reg;

        for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_slot
          reg [SHIFT_W-1:0] shift_reg;

          always @(posedge clk) begin
            if (bld_shift_we && is_building[slot_index] && (bld_slot == slot_index) && entry_hit) begin
              shift_reg <= bld_shift[ENTRY_BLOCK*SHIFT_W+:SHIFT_W];
            end
          end

          assign shifts[slot_index*SHIFT_W+:SHIFT_W] = shift_reg;
        end

        assign visible = (read_dl && ANTENNA_ENTRY) || LAYER_ENTRY || (read_jacobi && JACOBI_ENTRY);

        always @(posedge clk) begin
          rd_shift_reg <= visible ? shifts[app_rd_slot*SHIFT_W+:SHIFT_W] : {SHIFT_W{1'b0}};
        end

        assign app_shift_vec[row*SHIFT_W+:SHIFT_W] = rd_shift_reg;
      end else begin : g_absent
        assign app_shift_vec[row*SHIFT_W+:SHIFT_W] = {SHIFT_W{1'b0}};
      end
    end
  endgenerate

  // Per-layer storage
  // The demapper parameters and the Jacobi inverse diagonal of a layer are
  // written by their own ports but kept and read together, by slot.
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      if (row < NUM_LAYERS) begin : g_layer
        wire [SLOTS*PRM_W-1:0] params;
        wire [ SLOTS*JR_W-1:0] values;

        reg  [      PRM_W-1:0] rd_prm_reg;
        reg  [       JR_W-1:0] rd_jr_reg;

        for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_slot
          reg [PRM_W-1:0] prm_reg;
          reg [ JR_W-1:0] jr_reg;

          always @(posedge clk) begin
            if (prm_we && is_building[slot_index] && (prm_slot == slot_index) && (prm_layer == row)) begin
              prm_reg <= prm_data;
            end
            if (jr_we && is_building[slot_index] && (jr_slot == slot_index) && (jr_layer == row)) begin
              jr_reg <= jr_data;
            end
          end

          assign params[slot_index*PRM_W+:PRM_W] = prm_reg;
          assign values[slot_index*JR_W+:JR_W]   = jr_reg;
        end

        always @(posedge clk) begin
          rd_prm_reg <= params[app_rd_slot*PRM_W+:PRM_W];
          rd_jr_reg  <= values[app_rd_slot*JR_W+:JR_W];
        end

        assign app_prm_vec[row*PRM_W+:PRM_W] = rd_prm_reg;
        assign app_jr_vec[row*JR_W+:JR_W]    = rd_jr_reg;
      end else begin : g_unused
        assign app_prm_vec[row*PRM_W+:PRM_W] = {PRM_W{1'b0}};
        assign app_jr_vec[row*JR_W+:JR_W]    = {JR_W{1'b0}};
      end
    end
  endgenerate

endmodule
