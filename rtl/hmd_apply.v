// Weight apply

`include "hmd_defs.vh"

module hmd_apply #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    parameter OUT_DEPTH = 64
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire [                     `HMD_NUM_CTX-1:0] kill,
    input  wire                                         app_valid,
    input  wire                                         app_slot,
    input  wire [                       `HMD_REC_W-1:0] app_rec,
    output wire                                         app_take,
    output wire                                         app_rd_slot,
    output wire [                          `HMD_WBLK_W-1:0] app_rd_block,
    input  wire [NUM_LAYERS*`HMD_LANES*2*`HMD_IQ_W-1:0] app_rd_coef,
    input  wire [        `HMD_MAX_ANT*`HMD_SHIFT_W-1:0] app_shift_vec,
    input  wire [        `HMD_MAX_LAYERS*`HMD_JR_W-1:0] app_jr_vec,
    output wire                                         app_release,
    output wire                                         app_release_slot,
    output wire [                                 15:0] app_remaining,
    input  wire                                         s_samp_valid,
    output wire                                         s_samp_ready,
    input  wire [                      `HMD_BEAT_W-1:0] s_samp_data,
    input  wire [                       `HMD_CTX_W-1:0] s_samp_ctx,
    input  wire [                   `HMD_U_GROUP_W-1:0] s_samp_group,
    input  wire [                  `HMD_U_SYMBOL_W-1:0] s_samp_symbol,
    input  wire [                                  1:0] s_samp_block,
    input  wire                                         s_samp_re_last,
    input  wire                                         s_samp_group_last,
    input  wire                                         s_samp_job_last,
    output wire                                         app_group_done,
    output wire [                       `HMD_CTX_W-1:0] app_group_ctx,
    output wire [                     `HMD_NUM_CTX-1:0] out_busy_ctx,
    input  wire                                         out_credit,
    input  wire                                         out_elem_done,
    input  wire [                       `HMD_CTX_W-1:0] out_elem_ctx,
    input  wire                                         out_elem_entry,
    output wire                                         m_xa_valid,
    output wire                                         m_xa_tx,
    output wire [                      `HMD_BEAT_W-1:0] m_xa_data,
    output wire [                                  5:0] m_xa_sat,
    output wire                                         m_xa_entry,
    output wire [                  `HMD_U_SYMBOL_W-1:0] m_xa_symbol,
    output wire                                         m_xa_elem_last,
    output wire                                         m_xa_group_last,
    output wire                                         m_xa_job_last,
    output wire                                         m_grp_load,
    output wire                                         m_grp_entry,
    output wire [                       `HMD_REC_W-1:0] m_grp_rec,
    output wire [                     NUM_LAYERS*4-1:0] m_grp_len,
    output wire [                                  7:0] m_grp_bytes
);

  localparam NUM_BLOCKS = NUM_ANT / `HMD_LANES;
  localparam LANES = `HMD_LANES;
  localparam IQ_W = `HMD_IQ_W;
  localparam SHIFT_W = `HMD_SHIFT_W;
  localparam CTX_W = `HMD_CTX_W;
  localparam NUM_CTX = `HMD_NUM_CTX;
  localparam COUNT_W = $clog2(OUT_DEPTH + 1) + 1;
  localparam CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam REMAINING_W = 13;
  localparam ITER_W = `HMD_R_ITER_W;
  localparam LOOP_W = 7;
  localparam SAT_COUNT_W = $clog2(2 * LANES + 1);

  // Steps reach the array's sums after the beat register, the multipliers
  // and one adder level per lane doubling
  localparam CTL_STAGES = 1 + 2 + $clog2(LANES);

  // A Jacobi result is back at the array input LOOP_DELAY cycles after the
  // issue that produced it
  localparam RESULT_DELAY = CTL_STAGES + 2;
  localparam integer UPDATE_DEPTH = 4;
  localparam LOOP_DELAY = RESULT_DELAY + UPDATE_DEPTH;
  localparam [2:0] UPDATE_STAGES = UPDATE_DEPTH[2:0];
  localparam DRAIN_W = 7;
  localparam [DRAIN_W-1:0] DRAIN_STEP = LOOP_DELAY[DRAIN_W-1:0];

  // The demapper takes up to four layers a cycle
  localparam DEMAP_WAYS = (NUM_LAYERS < 4) ? NUM_LAYERS : 4;
  localparam WAYS_LOG2 = $clog2(DEMAP_WAYS);
  localparam integer WAYS_LESS_ONE = DEMAP_WAYS - 1;
  localparam [5:0] WAYS_ROUND = WAYS_LESS_ONE[5:0];

  // Control word of one array step
  localparam C_JOB_LAST = 0;
  localparam C_GROUP_LAST = 1;
  localparam C_SYMBOL = 2;
  localparam C_ENTRY = C_SYMBOL + `HMD_U_SYMBOL_W;
  localparam C_BLOCK = C_ENTRY + 1;
  localparam C_ELEM_LAST = C_BLOCK + 2;
  localparam C_TX = C_ELEM_LAST + 1;
  localparam C_DONE = C_TX + 1;
  localparam C_FIRST = C_DONE + 1;
  localparam C_PASS = C_FIRST + 1;
  localparam C_FILTER = C_PASS + 1;
  localparam C_STEP = C_FILTER + 1;
  localparam CTL_W = C_STEP + 3;

  // Element fields that travel with a Jacobi element through its passes
  localparam TAG_W = 3 + `HMD_U_SYMBOL_W + 1;

  localparam [3:0] BLOCK_MASK = 4'hF >> (4 - NUM_BLOCKS);
  localparam [CREDIT_W-1:0] CREDITS = OUT_DEPTH;

  // Take the sample beats into a skid buffer
  // The take decision compares the head beat with the slot record, so the
  // beat comes from a register and TREADY is registered, to keep the
  // decision off the ports.
  localparam SAMP_W = `HMD_BEAT_W + CTX_W + `HMD_U_GROUP_W + `HMD_U_SYMBOL_W + 2 + 3;

  wire                       samp_valid;
  wire                       samp_ready;
  wire [    `HMD_BEAT_W-1:0] samp_data;
  wire [          CTX_W-1:0] samp_ctx;
  wire [ `HMD_U_GROUP_W-1:0] samp_group;
  wire [`HMD_U_SYMBOL_W-1:0] samp_symbol;
  wire [                1:0] samp_block;
  wire                       samp_re_last;
  wire                       samp_group_last;
  wire                       samp_job_last;

  hmd_skid #(
      .WIDTH(SAMP_W)
  ) u_samp_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_samp_valid),
      .s_ready(s_samp_ready),
      .s_data ({
        s_samp_data,
        s_samp_ctx,
        s_samp_group,
        s_samp_symbol,
        s_samp_block,
        s_samp_re_last,
        s_samp_group_last,
        s_samp_job_last
      }),
      .m_valid(samp_valid),
      .m_ready(samp_ready),
      .m_data ({
        samp_data,
        samp_ctx,
        samp_group,
        samp_symbol,
        samp_block,
        samp_re_last,
        samp_group_last,
        samp_job_last
      })
  );

  // Decode the oldest ready record
  // The take decision uses these values one cycle after the record appears.
  // A near-singular group of a Jacobi job was built as an exact group, and
  // it is applied as one.
  reg  [             7:0] rec_bytes;
  reg  [NUM_LAYERS*4-1:0] rec_len;
  reg  [             2:0] rec_blocks;
  reg  [             7:0] rec_order;
  wire [             4:0] rec_layers;
  wire [             3:0] rec_block_bits;
  wire [             1:0] rec_gsize;
  wire                    rec_tx;
  wire                    rec_jacobi;
  wire [      ITER_W-1:0] rec_iter;
  wire [             5:0] rec_passes_wide;
  wire [             2:0] rec_passes;
  wire [             3:0] rec_loop_cost;
  wire [             3:0] rec_cost;
  wire [             2:0] rec_need;

  assign rec_layers     = app_rec[`HMD_R_LAYERS_LSB+:5];
  assign rec_block_bits = app_rec[`HMD_R_BLOCKS_LSB+:4] & BLOCK_MASK;
  assign rec_gsize      = app_rec[`HMD_R_GSIZE_LSB+:2];
  assign rec_tx         = app_rec[`HMD_R_DIR_BIT];
  assign rec_jacobi     = app_rec[`HMD_R_MODE_BIT] && !rec_tx && !app_rec[`HMD_R_NS_BIT];
  assign rec_iter       = app_rec[`HMD_R_ITER_LSB+:ITER_W];

  always @(*) begin : b_record
    integer l;
    integer b;

    rec_len   = {(NUM_LAYERS * 4) {1'b0}};
    rec_bytes = 8'd0;
    for (l = 0; l < NUM_LAYERS; l = l + 1) begin
      if (l < rec_layers) begin
        if (app_rec[`HMD_R_OUTSEL_BIT]) begin
          rec_len[l*4+:4] = 4'd4;
        end else begin
          rec_len[l*4+:4] = {1'b0, app_rec[`HMD_R_MOD_LSB+2*l+:2], 1'b0} + 4'd2;
        end
      end
      rec_bytes = rec_bytes + {4'd0, rec_len[l*4+:4]};
    end

    // List the active blocks in ascending order
    rec_blocks = 3'd0;
    rec_order  = 8'd0;
    for (b = 0; b < 4; b = b + 1) begin
      if (rec_block_bits[b]) begin
        rec_order[rec_blocks[1:0]*2+:2] = b[1:0];
      end
      rec_blocks = rec_blocks + {2'd0, rec_block_bits[b]};
    end
  end

  // Work out the cost of one element
  // The demapper spends one cycle per group of layers on an uplink element
  // and one per block of a downlink element. An element holds the array for
  // the larger of its array issues and its demapper cycles. A Jacobi element
  // issues its blocks, the initial estimate and K iterations.
  assign rec_passes_wide = ({1'b0, rec_layers} + WAYS_ROUND) >> WAYS_LOG2;
  assign rec_passes = rec_passes_wide[2:0];
  assign rec_loop_cost = rec_jacobi ? {1'b0, rec_blocks} + {2'd0, rec_iter} + 4'd2 : {1'b0, rec_blocks};
  assign rec_cost = rec_tx ? {1'b0, rec_blocks}
                  : ({1'b0, rec_passes} > rec_loop_cost) ? {1'b0, rec_passes} : rec_loop_cost;
  assign rec_need = rec_tx ? rec_blocks : (rec_bytes > 8'd64) ? 3'd2 : 3'd1;

  wire                    take;
  reg                     info_valid_reg;
  reg                     info_slot_reg;
  reg  [             7:0] info_bytes_reg;
  reg  [NUM_LAYERS*4-1:0] info_len_reg;
  reg  [             2:0] info_need_reg;
  reg  [             3:0] info_cost_reg;
  reg                     info_jacobi_reg;
  reg  [      ITER_W-1:0] info_iter_reg;
  reg  [             2:0] info_passes_reg;
  reg  [             7:0] info_order_reg;
  reg  [             1:0] info_steps_reg;
  reg  [ REMAINING_W-1:0] info_cycles_reg;
  reg  [       CTX_W-1:0] info_ctx_reg;
  reg  [`HMD_U_GROUP_W-1:0] info_group_reg;
  reg                     info_tx_reg;
  reg  [             4:0] info_layers_reg;
  wire [ REMAINING_W-1:0] rec_cycles;

  // Count 14 x S elements at their cost
  assign rec_cycles = ({{(REMAINING_W - 4) {1'b0}}, rec_cost} * 13'd168) << rec_gsize;

  always @(posedge clk) begin
    if (!rst_n) begin
      info_valid_reg <= 1'b0;
    end else begin
      info_valid_reg <= app_valid && !kill[app_rec[`HMD_R_CTX_LSB+:CTX_W]] && !take;
    end
  end

  always @(posedge clk) begin
    info_slot_reg   <= app_slot;
    info_bytes_reg  <= rec_bytes;
    info_len_reg    <= rec_len;
    info_need_reg   <= rec_need;
    info_cost_reg   <= rec_cost;
    info_jacobi_reg <= rec_jacobi;
    info_iter_reg   <= rec_iter;
    info_passes_reg <= rec_tx ? 3'd1 : rec_passes;
    info_order_reg  <= rec_order;
    info_steps_reg  <= rec_blocks[1:0] - 2'd1;
    info_cycles_reg <= rec_cycles;
    info_ctx_reg    <= app_rec[`HMD_R_CTX_LSB+:CTX_W];
    info_group_reg  <= app_rec[`HMD_R_GROUP_LSB+:`HMD_U_GROUP_W];
    info_tx_reg     <= rec_tx;
    info_layers_reg <= rec_layers;
  end

  // Track the group in use
  reg                        active_reg;
  reg                        cur_slot_reg;
  reg  [          CTX_W-1:0] cur_ctx_reg;
  reg  [ `HMD_U_GROUP_W-1:0] cur_group_reg;
  reg                        cur_tx_reg;
  reg                        cur_jacobi_reg;
  reg  [                4:0] cur_layers_reg;
  reg  [                2:0] cur_need_reg;
  reg  [                3:0] cur_cost_reg;
  reg  [                2:0] cur_passes_reg;
  reg  [                7:0] cur_order_reg;
  reg  [                1:0] cur_steps_reg;
  reg  [    REMAINING_W-1:0] remaining_reg;
  reg                        boundary_reg;
  reg                        release_reg;
  reg                        release_slot_reg;
  reg  [          CTX_W-1:0] release_ctx_reg;
  reg  [       CREDIT_W-1:0] credit_reg;
  reg  [NUM_CTX*COUNT_W-1:0] ctx_count_reg;
  reg  [      2*COUNT_W-1:0] entry_count_reg;
  reg  [                1:0] demap_wait_reg;
  reg  [                2:0] final_wait_reg;

  // Class of the last group taken, for the drain on a change
  reg                        last_jacobi_reg;
  reg  [         ITER_W-1:0] last_iter_reg;

  // Cycles until the final pass of an ended Jacobi group
  reg  [        DRAIN_W-1:0] drain_reg;
  reg  [        DRAIN_W-1:0] drain_start;

  // Jacobi loop: return reservations, elements in flight per slot and
  // releases that wait for them
  reg  [     LOOP_DELAY-1:0] reserve_reg;
  reg  [       2*LOOP_W-1:0] loop_count_reg;
  reg  [                1:0] pend_reg;
  reg  [        2*CTX_W-1:0] pend_ctx_reg;
  reg  [                3:0] slot_passes_reg;

  // Downlink element in progress
  reg                        stepping_reg;
  reg  [                1:0] step_reg;
  reg  [`HMD_U_SYMBOL_W-1:0] step_symbol_reg;
  reg                        step_group_last_reg;
  reg                        step_job_last_reg;

  wire                       rec_match;
  wire                       cur_match;
  wire                       entry_free;
  wire                       take_credit;
  wire                       cur_credit;
  wire                       demap_free;
  wire                       final_free;
  wire                       last_free;
  wire                       loop_idle;
  wire                       class_free;
  wire                       stop;
  wire                       cancel;
  wire                       accept;
  wire                       drop;
  wire                       beat;
  wire                       start;
  wire                       sample_issue;
  wire                       array_issue;
  wire                       issue_tx;
  wire                       issue_done;
  wire                       issue_last_step;
  wire                       elem_end;
  wire                       group_end;
  wire                       loop_start;
  wire                       will_return;
  wire                       beat_slot;
  wire                       beat_jacobi;
  wire [          CTX_W-1:0] beat_ctx;
  wire [                2:0] beat_need;
  wire [                2:0] beat_passes;
  wire [                1:0] beat_steps;
  wire [                1:0] issue_block;
  wire [`HMD_U_SYMBOL_W-1:0] issue_symbol;
  wire                       issue_group_last;
  wire                       issue_job_last;

  // Returns from the Jacobi update
  wire                       ret_valid;
  wire                       ret_issue;
  wire [                LANES-1:0] ret_select;
  wire                       ret_final;
  wire [                2:0] ret_pass;
  wire                       ret_entry;
  wire [          TAG_W-1:0] ret_tag;
  wire [    `HMD_BEAT_W-1:0] ret_data;

  assign rec_match = (samp_ctx == info_ctx_reg) && (samp_group == info_group_reg);
  assign cur_match = (samp_ctx == cur_ctx_reg) && (samp_group == cur_group_reg);
  assign entry_free = entry_count_reg[info_slot_reg*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}};
  assign take_credit = credit_reg >= {{(CREDIT_W - 3) {1'b0}}, info_need_reg};
  assign cur_credit = credit_reg >= {{(CREDIT_W - 3) {1'b0}}, cur_need_reg};

  // Pace the demapper
  // An element leaves the array in its last step and reaches the demapper
  // a fixed time later. The next element's last step waits until the
  // demapper has finished with this one. A Jacobi element reaches the
  // demapper a constant time after its last sample beat, so it is paced
  // there. Its result comes out of the update four cycles after those of
  // exact and downlink steps, so the last step of an exact or downlink
  // group after a Jacobi group also waits those four cycles from the final
  // pass. That keeps the results in issue order on the xa bus.
  assign demap_free = demap_wait_reg == 2'd0;
  assign final_free = final_wait_reg == 3'd0;
  assign last_free = demap_free && (beat_jacobi || final_free);

  // Drain the loop on a change of mode or iteration count
  assign loop_idle = reserve_reg == {LOOP_DELAY{1'b0}};
  assign class_free = loop_idle || (info_jacobi_reg && last_jacobi_reg && (info_iter_reg == last_iter_reg));

  // Count the passes still due after a Jacobi group ends
  // The last element issues its final pass (K + 1) loop delays after its
  // last beat. Those cycles are reported as remaining apply work, because a
  // group of another class cannot start before then.
  wire [ITER_W-1:0] drain_iter;
  wire [ DRAIN_W-1:0] drain_passes;

  assign drain_iter   = active_reg ? last_iter_reg : info_iter_reg;
  assign drain_passes = {{(DRAIN_W - ITER_W) {1'b0}}, drain_iter} + 7'd2;

  always @(*) begin
    drain_start = drain_passes * DRAIN_STEP;
  end

  // Take the oldest ready slot when its group's first beat is at the head
  // Returning Jacobi passes own the array in their cycle. A slot offered,
  // not killed and not taken in the last cycle is still offered, so the
  // record comes from the registers above, and a return is known from its
  // reservation. Only the kill of this cycle reaches the take from a port.
  assign ret_issue = reserve_reg[0];
  assign take = !active_reg && info_valid_reg && entry_free && samp_valid && rec_match && !kill[info_ctx_reg] && take_credit
             && (last_free || !samp_re_last) && class_free && !ret_issue;

  // Issue beats of the group in use
  // A kill stops an uplink group at once, and an element that has started is
  // cancelled, because its remaining beats may never be presented. A
  // downlink element holds its only beat, so it runs to its end first.
  // Jacobi elements past their last beat are in the loop and finish.
  assign stop = active_reg && kill[cur_ctx_reg] && !stepping_reg;
  assign cancel = stop && !boundary_reg;
  assign accept = active_reg && !stop && !stepping_reg && !ret_issue && samp_valid && cur_match
               && (!boundary_reg || cur_credit) && (last_free || !samp_re_last);

  // Beats of a killed context are taken and dropped
  assign drop = samp_valid && kill[samp_ctx] && !accept;

  // Values of the beat's group, from the record before the take
  assign beat = take || accept;
  assign start = take || (accept && boundary_reg);
  assign beat_slot = active_reg ? cur_slot_reg : info_slot_reg;
  assign beat_ctx = active_reg ? cur_ctx_reg : info_ctx_reg;
  assign beat_need = active_reg ? cur_need_reg : info_need_reg;
  assign beat_passes = active_reg ? cur_passes_reg : info_passes_reg;
  assign beat_steps = active_reg ? cur_steps_reg : info_steps_reg;
  assign beat_jacobi = active_reg ? cur_jacobi_reg : info_jacobi_reg;

  // Steps of the array
  // A downlink beat is applied once per active block, the first block in
  // the cycle the beat is taken and the others in the cycles after it.
  assign sample_issue = beat || stepping_reg;
  assign array_issue = sample_issue || ret_issue;
  assign issue_tx = active_reg ? cur_tx_reg : info_tx_reg;
  assign issue_block = !issue_tx ? samp_block
                     : stepping_reg ? cur_order_reg[step_reg*2+:2]
                     : active_reg ? cur_order_reg[1:0] : info_order_reg[1:0];
  assign issue_last_step = stepping_reg ? (step_reg == cur_steps_reg) : (beat_steps == 2'd0);
  assign issue_done = issue_tx ? sample_issue : beat && samp_re_last;
  assign elem_end = issue_tx ? sample_issue && issue_last_step : beat && samp_re_last;
  assign issue_symbol = stepping_reg ? step_symbol_reg : samp_symbol;
  assign issue_group_last = stepping_reg ? step_group_last_reg : samp_group_last;
  assign issue_job_last = stepping_reg ? step_job_last_reg : samp_job_last;
  assign group_end = elem_end && issue_group_last;

  // An element enters the loop with its last beat, and every pass but the
  // final one returns
  assign loop_start = beat && samp_re_last && beat_jacobi;
  assign will_return = loop_start || (ret_issue && !ret_final);

  assign app_take = take;
  assign samp_ready = beat || drop;
  assign app_rd_slot = ret_issue ? ret_entry : active_reg ? cur_slot_reg : info_slot_reg;
  assign app_rd_block = ret_issue ? `HMD_WBLK_R : {1'b0, issue_block};

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      boundary_reg    <= 1'b1;
      stepping_reg    <= 1'b0;
      step_reg        <= 2'd0;
      demap_wait_reg  <= 2'd0;
      final_wait_reg  <= 3'd0;
      remaining_reg   <= {REMAINING_W{1'b0}};
      reserve_reg     <= {LOOP_DELAY{1'b0}};
      last_jacobi_reg <= 1'b0;
      last_iter_reg   <= {ITER_W{1'b0}};
      drain_reg       <= {DRAIN_W{1'b0}};
    end else begin
      active_reg  <= (take || active_reg) && !group_end && !stop;
      reserve_reg <= {will_return, reserve_reg[LOOP_DELAY-1:1]};
      if (take) begin
        last_jacobi_reg <= info_jacobi_reg;
        last_iter_reg   <= info_iter_reg;
      end
      if (beat) begin
        boundary_reg <= samp_re_last;
      end else if (stop) begin
        boundary_reg <= 1'b1;
      end

      if (sample_issue && issue_tx && !issue_last_step) begin
        stepping_reg <= 1'b1;
        step_reg     <= stepping_reg ? step_reg + 2'd1 : 2'd1;
      end else if (sample_issue) begin
        stepping_reg <= 1'b0;
        step_reg     <= 2'd0;
      end

      if (issue_done) begin
        demap_wait_reg <= beat_passes[1:0] - 2'd1;
      end else if (!demap_free) begin
        demap_wait_reg <= demap_wait_reg - 2'd1;
      end

      if (ret_issue && ret_final) begin
        final_wait_reg <= {1'b0, slot_passes_reg[ret_entry*2+:2] - 2'd1} + UPDATE_STAGES;
      end else if (!final_free) begin
        final_wait_reg <= final_wait_reg - 3'd1;
      end

      if ((group_end || stop) && beat_jacobi) begin
        drain_reg <= drain_start;
      end else if (drain_reg != {DRAIN_W{1'b0}}) begin
        drain_reg <= drain_reg - 1'b1;
      end

      if (group_end || stop) begin
        remaining_reg <= {REMAINING_W{1'b0}};
      end else if (take) begin
        remaining_reg <= info_cycles_reg
            - (elem_end ? {{(REMAINING_W - 4) {1'b0}}, info_cost_reg} : {REMAINING_W{1'b0}});
      end else if (elem_end) begin
        remaining_reg <= remaining_reg - {{(REMAINING_W - 4) {1'b0}}, cur_cost_reg};
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      cur_slot_reg   <= info_slot_reg;
      cur_ctx_reg    <= info_ctx_reg;
      cur_group_reg  <= info_group_reg;
      cur_tx_reg     <= info_tx_reg;
      cur_jacobi_reg <= info_jacobi_reg;
      cur_layers_reg <= info_layers_reg;
      cur_need_reg   <= info_need_reg;
      cur_cost_reg   <= info_cost_reg;
      cur_passes_reg <= info_passes_reg;
      cur_order_reg  <= info_order_reg;
      cur_steps_reg  <= info_steps_reg;
      slot_passes_reg[info_slot_reg*2+:2] <= info_passes_reg[1:0];
    end
    if (beat) begin
      step_symbol_reg     <= samp_symbol;
      step_group_last_reg <= samp_group_last;
      step_job_last_reg   <= samp_job_last;
    end
  end

  // Release the slots
  // A slot is released when its group has ended and no element of it is
  // left in the loop, so that its R rows, shifts and inverse diagonal stay
  // in place for the last pass. Exact and downlink slots have nothing in the
  // loop and go at once. Two slots ready together go one after the other.
  wire                   end_any;
  wire                   end_slot;
  wire [            1:0] xa_done_slot;
  reg  [            1:0] pend_now;
  reg  [    2*CTX_W-1:0] pend_ctx_now;
  reg  [            1:0] free_now;
  reg                    release_pick;

  assign end_any = group_end || stop;
  assign end_slot = active_reg ? cur_slot_reg : info_slot_reg;

  always @(*) begin : b_release
    integer slot;

    pend_now     = pend_reg;
    pend_ctx_now = pend_ctx_reg;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (end_any && (end_slot == slot[0])) begin
        pend_now[slot]                    = 1'b1;
        pend_ctx_now[slot*CTX_W+:CTX_W] = beat_ctx;
      end
      free_now[slot] = pend_now[slot] && (loop_count_reg[slot*LOOP_W+:LOOP_W] == {LOOP_W{1'b0}})
                    && !(loop_start && (beat_slot == slot[0]));
    end
    release_pick = !free_now[0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      release_reg <= 1'b0;
      pend_reg    <= 2'b00;
    end else begin
      release_reg <= |free_now;
      pend_reg    <= pend_now & ~((|free_now) ? (2'b01 << release_pick) : 2'b00);
    end
  end

  always @(posedge clk) begin
    pend_ctx_reg <= pend_ctx_now;
    if (|free_now) begin
      release_slot_reg <= release_pick;
      release_ctx_reg  <= pend_ctx_now[release_pick*CTX_W+:CTX_W];
    end
  end

  // Count elements in the loop per slot
  always @(posedge clk) begin : b_loop
    integer slot;

    if (!rst_n) begin
      loop_count_reg <= {(2 * LOOP_W) {1'b0}};
    end else begin
      for (slot = 0; slot < 2; slot = slot + 1) begin
        loop_count_reg[slot*LOOP_W+:LOOP_W] <= loop_count_reg[slot*LOOP_W+:LOOP_W]
            + {{(LOOP_W - 1) {1'b0}}, loop_start && (beat_slot == slot[0])}
            - {{(LOOP_W - 1) {1'b0}}, xa_done_slot[slot]};
      end
    end
  end

  // Count output buffer credits in beats
  wire [CREDIT_W-1:0] start_beats;
  wire [CREDIT_W-1:0] cancel_beats;

  assign start_beats = start ? {{(CREDIT_W - 3) {1'b0}}, beat_need} : {CREDIT_W{1'b0}};
  assign cancel_beats = cancel ? {{(CREDIT_W - 3) {1'b0}}, cur_need_reg} : {CREDIT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= CREDITS;
    end else begin
      credit_reg <= credit_reg - start_beats + cancel_beats + {{(CREDIT_W - 1) {1'b0}}, out_credit};
    end
  end

  // Count elements in flight
  // An element counts from its first beat until its last beat leaves the
  // output buffer. A slot's demapper entry is reloaded only at zero.
  always @(posedge clk) begin : b_counts
    integer c;

    if (!rst_n) begin
      ctx_count_reg   <= {(NUM_CTX * COUNT_W) {1'b0}};
      entry_count_reg <= {(2 * COUNT_W) {1'b0}};
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        ctx_count_reg[c*COUNT_W+:COUNT_W] <= ctx_count_reg[c*COUNT_W+:COUNT_W]
            + {{(COUNT_W - 1) {1'b0}}, start && (beat_ctx == c[CTX_W-1:0])}
            - {{(COUNT_W - 1) {1'b0}}, cancel && (cur_ctx_reg == c[CTX_W-1:0])}
            - {{(COUNT_W - 1) {1'b0}}, out_elem_done && (out_elem_ctx == c[CTX_W-1:0])};
      end
      for (c = 0; c < 2; c = c + 1) begin
        entry_count_reg[c*COUNT_W+:COUNT_W] <= entry_count_reg[c*COUNT_W+:COUNT_W]
            + {{(COUNT_W - 1) {1'b0}}, start && (beat_slot == c[0])}
            - {{(COUNT_W - 1) {1'b0}}, cancel && (cur_slot_reg == c[0])}
            - {{(COUNT_W - 1) {1'b0}}, out_elem_done && (out_elem_entry == c[0])};
      end
    end
  end

  reg [NUM_CTX-1:0] busy;

  always @(*) begin : b_busy
    integer c;

    for (c = 0; c < NUM_CTX; c = c + 1) begin
      busy[c] = (ctx_count_reg[c*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}})
             || (active_reg && (cur_ctx_reg == c[CTX_W-1:0]))
             || (release_reg && (release_ctx_reg == c[CTX_W-1:0]))
             || (pend_reg[0] && (pend_ctx_reg[0+:CTX_W] == c[CTX_W-1:0]))
             || (pend_reg[1] && (pend_ctx_reg[CTX_W+:CTX_W] == c[CTX_W-1:0]));
    end
  end

  assign out_busy_ctx     = busy;
  assign app_release      = release_reg;
  assign app_release_slot = release_slot_reg;
  assign app_group_done   = release_reg;
  assign app_group_ctx    = release_ctx_reg;
  assign app_remaining    = {{(16 - REMAINING_W) {1'b0}},
                             (remaining_reg > {{(REMAINING_W - DRAIN_W) {1'b0}}, drain_reg})
                             ? remaining_reg : {{(REMAINING_W - DRAIN_W) {1'b0}}, drain_reg}};

  // Place the symbols on the lanes
  // A downlink row repeats the layer symbols once per antenna it holds, and
  // lanes at or above the layer count are cleared.
  wire [           4:0] beat_layers;
  reg  [`HMD_BEAT_W-1:0] symbols;

  assign beat_layers = active_reg ? cur_layers_reg : info_layers_reg;

  always @(*) begin : b_symbols
    integer c;

    for (c = 0; c < LANES; c = c + 1) begin
      if ((c % NUM_LAYERS) < beat_layers) begin
        symbols[c*2*IQ_W+:2*IQ_W] = samp_data[(c%NUM_LAYERS)*2*IQ_W+:2*IQ_W];
      end else begin
        symbols[c*2*IQ_W+:2*IQ_W] = {(2 * IQ_W) {1'b0}};
      end
    end
  end

  // Register the beat
  // The coefficients of the step's block arrive one cycle after the read,
  // together with the beat or pass vector that the array rows register. The
  // rows load in every cycle but those of a downlink step after the first,
  // which reuse the beat, so that no issue decision reaches their enables.
  wire [      `HMD_BEAT_W-1:0] samp_data_next;
  reg                          load_reg;
  reg                          load_entry_reg;
  reg  [       `HMD_REC_W-1:0] load_rec_reg;
  reg  [     NUM_LAYERS*4-1:0] load_len_reg;
  reg  [                  7:0] load_bytes_reg;
  wire [            CTL_W-1:0] ctl_issue;
  reg  [CTL_STAGES*CTL_W-1:0] ctl_pipe_reg;
  reg  [     CTL_STAGES-1:0] valid_pipe_reg;

  assign ctl_issue[C_FIRST] = !ret_issue && (issue_tx || start);
  assign ctl_issue[C_DONE] = issue_done || ret_issue;
  assign ctl_issue[C_TX] = !ret_issue && issue_tx;
  assign ctl_issue[C_PASS] = ret_issue;
  assign ctl_issue[C_FILTER] = !ret_issue && beat_jacobi;
  assign ctl_issue[C_STEP+:3] = ret_pass;
  assign ctl_issue[C_BLOCK+:2] = issue_block;
  assign ctl_issue[C_ELEM_LAST] = ret_issue ? ret_tag[TAG_W-2] : elem_end;
  assign ctl_issue[C_ENTRY] = ret_issue ? ret_entry : beat_slot;
  assign ctl_issue[C_SYMBOL+:`HMD_U_SYMBOL_W] = ret_issue ? ret_tag[2+:`HMD_U_SYMBOL_W] : issue_symbol;
  assign ctl_issue[C_GROUP_LAST] = ret_issue ? ret_tag[1] : elem_end && issue_group_last;
  assign ctl_issue[C_JOB_LAST] = ret_issue ? ret_tag[0] : elem_end && issue_job_last;

  // Select the pass vector lane by lane, each by its own copy of the return
  reg [`HMD_BEAT_W-1:0] samp_data_mux;

  always @(*) begin : b_samp_data
    integer c;

    for (c = 0; c < LANES; c = c + 1) begin
      samp_data_mux[c*2*IQ_W+:2*IQ_W] = ret_select[c] ? ret_data[c*2*IQ_W+:2*IQ_W]
                                      : issue_tx ? symbols[c*2*IQ_W+:2*IQ_W] : samp_data[c*2*IQ_W+:2*IQ_W];
    end
  end

  assign samp_data_next = samp_data_mux;

  always @(posedge clk) begin
    ctl_pipe_reg <= {ctl_pipe_reg[(CTL_STAGES-1)*CTL_W-1:0], ctl_issue};
    if (take) begin
      load_entry_reg <= info_slot_reg;
      load_rec_reg   <= app_rec;
      load_len_reg   <= info_len_reg;
      load_bytes_reg <= info_bytes_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      load_reg       <= 1'b0;
      valid_pipe_reg <= {CTL_STAGES{1'b0}};
    end else begin
      load_reg       <= take;
      valid_pipe_reg <= {valid_pipe_reg[CTL_STAGES-2:0], array_issue};
    end
  end

  // Keep the shifts of both slots
  // An uplink slot uses the first NUM_LAYERS entries and, in Jacobi mode,
  // the R rows from entry 16, a downlink slot one entry per antenna.
  localparam R_ROW = `HMD_JAC_R_SHIFT_ROW;
  localparam TABLE_ENTRIES = (NUM_ANT > R_ROW + NUM_LAYERS) ? NUM_ANT : R_ROW + NUM_LAYERS;
  localparam TABLE_W = TABLE_ENTRIES * SHIFT_W;

  reg [2*TABLE_W-1:0] shift_table_reg;

  always @(posedge clk) begin
    if (load_reg) begin
      shift_table_reg[load_entry_reg*TABLE_W+:TABLE_W] <= app_shift_vec[TABLE_W-1:0];
    end
  end

  assign m_grp_load  = load_reg;
  assign m_grp_entry = load_entry_reg;
  assign m_grp_rec   = load_rec_reg;
  assign m_grp_len   = load_len_reg;
  assign m_grp_bytes = load_bytes_reg;

  // Follow the step to the array's sums
  wire [             CTL_W-1:0] ctl_sum;
  wire                          valid_sum;
  wire                          tx_sum;
  wire                          first_sum;
  wire                          pass_sum;
  wire                          entry_sum;
  wire [                   1:0] block_sum;
  reg                           done_reg;
  reg  [             CTL_W-1:0] ctl_done_reg;

  assign ctl_sum   = ctl_pipe_reg[(CTL_STAGES-1)*CTL_W+:CTL_W];
  assign valid_sum = valid_pipe_reg[CTL_STAGES-1];
  assign tx_sum    = ctl_sum[C_TX];
  assign first_sum = ctl_sum[C_FIRST];
  assign pass_sum  = ctl_sum[C_PASS];
  assign entry_sum = ctl_sum[C_ENTRY];
  assign block_sum = ctl_sum[C_BLOCK+:2];

  // Select the shifts of the step
  wire [NUM_LAYERS*SHIFT_W-1:0] row_shifts;
  wire [  LANES*SHIFT_W-1:0] antenna_shifts;
  wire [        TABLE_W-1:0] sum_table;

  assign sum_table      = shift_table_reg[entry_sum*TABLE_W+:TABLE_W];
  assign row_shifts     = pass_sum ? sum_table[R_ROW*SHIFT_W+:NUM_LAYERS*SHIFT_W]
                                   : sum_table[NUM_LAYERS*SHIFT_W-1:0];
  assign antenna_shifts = sum_table[block_sum*LANES*SHIFT_W+:LANES*SHIFT_W];

  // Multiply, sum and round
  wire [   2*LANES-1:0] saturated;
  wire [`HMD_BEAT_W-1:0] results;

  hmd_apply_array #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_array (
      .clk           (clk),
      .coef          (app_rd_coef),
      .samples_next  (samp_data_next),
      .samples_hold  (stepping_reg),
      .sum_valid     (valid_sum),
      .sum_first     (first_sum),
      .sum_tx        (tx_sum),
      .sum_pass      (pass_sum),
      .row_shifts    (row_shifts),
      .antenna_shifts(antenna_shifts),
      .results       (results),
      .saturated     (saturated)
  );

  // Follow the step to the results
  reg             res_valid_reg;
  reg [CTL_W-1:0] ctl_res_reg;

  always @(posedge clk) begin
    ctl_done_reg <= ctl_sum;
    ctl_res_reg  <= ctl_done_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg      <= 1'b0;
      res_valid_reg <= 1'b0;
    end else begin
      done_reg      <= valid_sum && ctl_sum[C_DONE];
      res_valid_reg <= done_reg;
    end
  end

  // Count the saturated parts of a downlink block
  // Saturation of xa is not counted, only that of z and of the LLRs.
  reg [SAT_COUNT_W-1:0] saturated_count;

  always @(*) begin : b_saturated
    integer i;

    saturated_count = {SAT_COUNT_W{1'b0}};
    for (i = 0; i < 2 * LANES; i = i + 1) begin
      saturated_count = saturated_count + {{(SAT_COUNT_W - 1) {1'b0}}, saturated[i]};
    end
  end

  // Update Jacobi elements
  // Exact and downlink results go straight to the demapper. The pacing
  // above keeps them apart from the Jacobi results, which leave the update
  // four cycles later.
  wire [    TAG_W-1:0] res_tag;
  wire [    TAG_W-1:0] jacobi_tag;
  wire [`HMD_BEAT_W-1:0] jacobi_data;
  wire                 jacobi_entry;
  wire                 jacobi_valid;
  wire [    LANES-1:0] jacobi_select;
  wire                 res_jacobi;
  wire                 xa_valid;
  wire                 xa_entry;

  assign res_jacobi = ctl_res_reg[C_PASS] || ctl_res_reg[C_FILTER];
  assign res_tag    = {ctl_res_reg[C_TX], ctl_res_reg[C_ELEM_LAST], ctl_res_reg[C_SYMBOL+:`HMD_U_SYMBOL_W],
                       ctl_res_reg[C_GROUP_LAST], ctl_res_reg[C_JOB_LAST]};

  hmd_jacobi #(
      .NUM_LAYERS  (NUM_LAYERS),
      .TAG_W       (TAG_W),
      .RESULT_DELAY(RESULT_DELAY)
  ) u_jacobi (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_load       (load_reg),
      .s_load_entry (load_entry_reg),
      .s_load_iter  (load_rec_reg[`HMD_R_ITER_LSB+:ITER_W]),
      .s_load_weight(load_rec_reg[`HMD_R_JW_LSB+:`HMD_R_JW_W]),
      .s_load_layers(load_rec_reg[`HMD_R_LAYERS_LSB+:5]),
      .s_load_jr    (app_jr_vec[NUM_LAYERS*`HMD_JR_W-1:0]),
      .s_res_valid  (res_valid_reg && res_jacobi),
      .s_res_filter (ctl_res_reg[C_FILTER]),
      .s_res_pass   (ctl_res_reg[C_STEP+:3]),
      .s_res_entry  (ctl_res_reg[C_ENTRY]),
      .s_res_tag    (res_tag),
      .s_res_data   (results[NUM_LAYERS*2*IQ_W-1:0]),
      .m_ret_valid  (ret_valid),
      .m_ret_select (ret_select),
      .m_ret_final  (ret_final),
      .m_ret_pass   (ret_pass),
      .m_ret_entry  (ret_entry),
      .m_ret_tag    (ret_tag),
      .m_ret_data   (ret_data),
      .m_xa_valid   (jacobi_valid),
      .m_xa_select  (jacobi_select),
      .m_xa_entry   (jacobi_entry),
      .m_xa_tag     (jacobi_tag),
      .m_xa_data    (jacobi_data)
  );

  // Merge the results
  // Each lane takes the Jacobi result by its own copy of the select.
  wire [      TAG_W-1:0] xa_tag;
  reg  [`HMD_BEAT_W-1:0] xa_data;

  always @(*) begin : b_xa_data
    integer c;

    for (c = 0; c < LANES; c = c + 1) begin
      xa_data[c*2*IQ_W+:2*IQ_W] = jacobi_select[c] ? jacobi_data[c*2*IQ_W+:2*IQ_W] : results[c*2*IQ_W+:2*IQ_W];
    end
  end

  assign xa_valid        = jacobi_valid || (res_valid_reg && !res_jacobi);
  assign xa_entry        = jacobi_valid ? jacobi_entry : ctl_res_reg[C_ENTRY];
  assign xa_tag          = jacobi_valid ? jacobi_tag : res_tag;
  assign xa_done_slot    = {jacobi_valid && jacobi_entry, jacobi_valid && !jacobi_entry};

  // Register the results for the demapper
  // The Jacobi output flag selects all 512 result bits, and its buffer tree
  // leaves too little of the cycle for the route to the demapper, so the
  // merged results are registered here.
  reg                   xa_valid_reg;
  reg                   xa_entry_reg;
  reg [      TAG_W-1:0] xa_tag_reg;
  reg [`HMD_BEAT_W-1:0] xa_data_reg;
  reg [  SAT_COUNT_W-1:0] xa_sat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      xa_valid_reg <= 1'b0;
    end else begin
      xa_valid_reg <= xa_valid;
    end
  end

  always @(posedge clk) begin
    xa_entry_reg <= xa_entry;
    xa_tag_reg   <= xa_tag;
    xa_data_reg  <= xa_data;
    xa_sat_reg   <= (!jacobi_valid && ctl_res_reg[C_TX]) ? saturated_count : {SAT_COUNT_W{1'b0}};
  end

  assign m_xa_valid      = xa_valid_reg;
  assign m_xa_data       = xa_data_reg;
  assign m_xa_sat        = xa_sat_reg;
  assign m_xa_tx         = xa_tag_reg[TAG_W-1];
  assign m_xa_entry      = xa_entry_reg;
  assign m_xa_symbol     = xa_tag_reg[2+:`HMD_U_SYMBOL_W];
  assign m_xa_elem_last  = xa_tag_reg[TAG_W-2];
  assign m_xa_group_last = xa_tag_reg[1];
  assign m_xa_job_last   = xa_tag_reg[0];

  wire unused_inputs;
  assign unused_inputs = ^{app_rec, app_shift_vec, app_jr_vec, ctl_res_reg, load_rec_reg, rec_passes_wide,
                           beat_passes[2], ret_valid};

endmodule
