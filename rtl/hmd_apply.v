// Weight apply

`include "hmd_defs.vh"

module hmd_apply #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    parameter OUT_DEPTH = `HMD_OUT_DEPTH,
    // Derived, leave at default
    parameter CYCLES_W = 16,
    parameter SAT_W = $clog2(2 * `HMD_LANES + 1),
    parameter BLOCK_W = $clog2(`HMD_MAX_BLOCKS),
    parameter LEN_W = 4,
    parameter BYTES_W = 8
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire [                     `HMD_NUM_CTX-1:0] kill,
    input  wire                                         app_valid,
    input  wire                                         app_slot,
    input  wire [                       `HMD_REC_W-1:0] app_rec,
    output wire                                         app_take,
    input  wire                                         kb_rec_ready,
    input  wire                                         kb_rec_ready_slot,
    output wire                                         app_rd_slot,
    output wire [                      `HMD_WBLK_W-1:0] app_rd_block,
    input  wire [NUM_LAYERS*`HMD_LANES*2*`HMD_IQ_W-1:0] app_rd_coef,
    input  wire [        `HMD_MAX_ANT*`HMD_SHIFT_W-1:0] app_shift_vec,
    input  wire [        `HMD_MAX_LAYERS*`HMD_JR_W-1:0] app_jr_vec,
    output wire                                         app_release,
    output wire                                         app_release_slot,
    output wire [                         CYCLES_W-1:0] app_remaining,
    output wire [                         CYCLES_W-1:0] out_backlog,
    input  wire                                         s_samp_valid,
    output wire                                         s_samp_ready,
    input  wire [                      `HMD_BEAT_W-1:0] s_samp_data,
    input  wire [                       `HMD_CTX_W-1:0] s_samp_ctx,
    input  wire [                   `HMD_U_GROUP_W-1:0] s_samp_group,
    input  wire [                  `HMD_U_SYMBOL_W-1:0] s_samp_symbol,
    input  wire [                          BLOCK_W-1:0] s_samp_block,
    input  wire                                         s_samp_re_last,
    input  wire                                         s_samp_group_last,
    input  wire                                         s_samp_job_last,
    output wire                                         app_group_done,
    output wire [                       `HMD_CTX_W-1:0] app_group_ctx,
    output wire [                     `HMD_NUM_CTX-1:0] out_busy_ctx,
    input  wire                                         out_credit,
    input  wire                                         kb_credit,
    input  wire                                         out_elem_done,
    input  wire [                       `HMD_CTX_W-1:0] out_elem_ctx,
    input  wire                                         out_elem_entry,
    output wire                                         m_xa_valid,
    output wire                                         m_xa_tx,
    output wire                                         m_xa_kbest,
    output wire [                      `HMD_BEAT_W-1:0] m_xa_data,
    output wire [                            SAT_W-1:0] m_xa_sat,
    output wire                                         m_xa_entry,
    output wire [                  `HMD_U_SYMBOL_W-1:0] m_xa_symbol,
    output wire                                         m_xa_elem_last,
    output wire                                         m_xa_group_last,
    output wire                                         m_xa_job_last,
    output wire                                         m_grp_load,
    output wire                                         m_grp_entry,
    output wire [                       `HMD_REC_W-1:0] m_grp_rec,
    output wire [                 NUM_LAYERS*LEN_W-1:0] m_grp_len,
    output wire [                          BYTES_W-1:0] m_grp_bytes
);

  localparam LANES = `HMD_LANES;
  localparam CTX_W = `HMD_CTX_W;
  localparam NUM_CTX = `HMD_NUM_CTX;
  localparam GROUP_W = `HMD_U_GROUP_W;
  localparam SYMBOL_W = `HMD_U_SYMBOL_W;
  localparam LAYERS_W = `HMD_D_LAYERS_W;
  localparam ITER_W = `HMD_R_ITER_W;
  localparam KB_DEPTH = `HMD_KB_STORE_DEPTH;
  localparam COUNT_W = $clog2(OUT_DEPTH + KB_DEPTH + 1) + 1;
  localparam CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam KB_CREDIT_W = $clog2(KB_DEPTH + 1);
  localparam REMAINING_W = 13;
  localparam LOOP_W = 7;
  localparam DRAIN_W = 7;
  localparam EXTRA_W = 8;
  localparam NEED_W = 3;
  localparam COST_W = 4;
  localparam PASSES_W = 3;
  localparam PASS_W = 3;
  localparam STEPS_W = BLOCK_W;
  localparam ORDER_W = `HMD_MAX_BLOCKS * BLOCK_W;
  localparam DEMAP_WAIT_W = 2;
  localparam SLOTS = 2;

  // A Jacobi element's loop passes are its iteration field plus two
  localparam [COST_W-1:0] FIELD_TO_PASSES = 2;

  // Steps reach the array's sums after the beat and operand registers, the
  // multipliers and one adder level per lane doubling but the first
  localparam CTL_STAGES = 2 + 2 + $clog2(LANES) - 1;

  // A Jacobi result is back at the array input LOOP_DELAY cycles after the
  // issue that produced it
  localparam RESULT_DELAY = CTL_STAGES + 2;
  localparam integer UPDATE_DEPTH = 4;
  localparam LOOP_DELAY = RESULT_DELAY + UPDATE_DEPTH;

  // Symbol, flags and TX bit that travel with a Jacobi element
  localparam TAG_W = `HMD_APP_TAG_W;

  // Take the sample beats into a skid buffer
  // The take decision compares the head beat with the slot record, so the
  // beat comes from a register and TREADY is registered, to keep the
  // decision off the ports.
  localparam SAMP_W = `HMD_BEAT_W + CTX_W + GROUP_W + SYMBOL_W + BLOCK_W + 3;

  wire                   samp_valid;
  wire                   samp_ready;
  wire [`HMD_BEAT_W-1:0] samp_data;
  wire [      CTX_W-1:0] samp_ctx;
  wire [    GROUP_W-1:0] samp_group;
  wire [   SYMBOL_W-1:0] samp_symbol;
  wire [    BLOCK_W-1:0] samp_block;
  wire                   samp_re_last;
  wire                   samp_group_last;
  wire                   samp_job_last;

  hmd_skid #(
      .WIDTH(SAMP_W)
  ) u_samp_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_samp_valid),
      .s_ready(s_samp_ready),
      .s_data({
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
      .m_data({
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
  wire                        take;
  wire                        info_valid;
  wire                        info_slot;
  wire [           CTX_W-1:0] info_ctx;
  wire [         GROUP_W-1:0] info_group;
  wire                        info_tx;
  wire                        info_jacobi;
  wire                        info_kbest;
  wire [          ITER_W-1:0] info_iter;
  wire [        LAYERS_W-1:0] info_layers;
  wire [NUM_LAYERS*LEN_W-1:0] info_len;
  wire [         BYTES_W-1:0] info_bytes;
  wire [          NEED_W-1:0] info_need;
  wire [          COST_W-1:0] info_cost;
  wire [        PASSES_W-1:0] info_passes;
  wire [         ORDER_W-1:0] info_order;
  wire [         STEPS_W-1:0] info_steps;
  wire [     REMAINING_W-1:0] info_cycles;

  hmd_apply_record #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS),
      .LEN_W     (LEN_W),
      .BYTES_W   (BYTES_W),
      .NEED_W    (NEED_W),
      .COST_W    (COST_W),
      .PASSES_W  (PASSES_W),
      .BLOCK_W   (BLOCK_W),
      .STEPS_W   (STEPS_W),
      .ORDER_W   (ORDER_W),
      .CYCLES_W  (REMAINING_W)
  ) u_record (
      .clk        (clk),
      .rst_n      (rst_n),
      .kill       (kill),
      .take       (take),
      .app_valid  (app_valid),
      .app_slot   (app_slot),
      .app_rec    (app_rec),
      .info_valid (info_valid),
      .info_slot  (info_slot),
      .info_ctx   (info_ctx),
      .info_group (info_group),
      .info_tx    (info_tx),
      .info_jacobi(info_jacobi),
      .info_kbest (info_kbest),
      .info_iter  (info_iter),
      .info_layers(info_layers),
      .info_len   (info_len),
      .info_bytes (info_bytes),
      .info_need  (info_need),
      .info_cost  (info_cost),
      .info_passes(info_passes),
      .info_order (info_order),
      .info_steps (info_steps),
      .info_cycles(info_cycles)
  );

  // Group in use
  reg                        active_reg;
  reg                        cur_slot_reg;
  reg  [          CTX_W-1:0] cur_ctx_reg;
  reg  [        GROUP_W-1:0] cur_group_reg;
  reg                        cur_tx_reg;
  reg                        cur_jacobi_reg;
  reg                        cur_kbest_reg;
  reg  [       LAYERS_W-1:0] cur_layers_reg;
  reg  [         NEED_W-1:0] cur_need_reg;
  reg  [       PASSES_W-1:0] cur_passes_reg;
  reg  [        ORDER_W-1:0] cur_order_reg;
  reg  [        STEPS_W-1:0] cur_steps_reg;
  reg  [         COST_W-1:0] cur_step_reg;
  reg  [    REMAINING_W-1:0] remaining_reg;
  reg                        boundary_reg;

  // Downlink element in progress
  reg                        stepping_reg;
  reg  [        STEPS_W-1:0] step_reg;
  reg  [       SYMBOL_W-1:0] step_symbol_reg;
  reg                        step_group_last_reg;
  reg                        step_job_last_reg;

  wire                       rec_match;
  wire                       cur_match;
  wire                       entry_free;
  wire                       take_credit;
  wire                       cur_credit;
  wire                       final_free;
  wire                       last_free;
  wire                       class_free;
  wire                       kb_loaded;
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
  wire                       group_stop;
  wire                       loop_start;
  wire                       beat_slot;
  wire                       beat_jacobi;
  wire                       beat_kbest;
  wire [          CTX_W-1:0] beat_ctx;
  wire [         NEED_W-1:0] beat_need;
  wire [       PASSES_W-1:0] beat_passes;
  wire [        STEPS_W-1:0] beat_steps;
  wire [       LAYERS_W-1:0] beat_layers;
  wire [        BLOCK_W-1:0] issue_block;
  wire [       SYMBOL_W-1:0] issue_symbol;
  wire                       issue_group_last;
  wire                       issue_job_last;

  // Returns from the Jacobi update
  wire                       ret_valid;
  wire                       ret_issue;
  wire                       ret_final;
  wire [         PASS_W-1:0] ret_pass;
  wire                       ret_entry;
  wire [          TAG_W-1:0] ret_tag;
  wire [    `HMD_BEAT_W-1:0] ret_data;

  assign rec_match = (samp_ctx == info_ctx) && (samp_group == info_group);
  assign cur_match = (samp_ctx == cur_ctx_reg) && (samp_group == cur_group_reg);

  // Pace the demapper and the search at the element's last step
  hmd_apply_pace #(
      .DEMAP_WAIT_W(DEMAP_WAIT_W)
  ) u_pace (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue_done (issue_done),
      .beat_kbest (beat_kbest),
      .beat_jacobi(beat_jacobi),
      .beat_passes(beat_passes[DEMAP_WAIT_W-1:0]),
      .final_free (final_free),
      .last_free  (last_free)
  );

  // Check that the search holds the record of the decoded offer
  // The search's ready is a register that names the slot whose record it
  // holds, and it stands for the offer of the cycle before, as the decode
  // does, so the two are compared here instead of in the search.
  assign kb_loaded = kb_rec_ready && (kb_rec_ready_slot == info_slot);

  // Take the oldest ready slot when its group's first beat is at the head
  // Returning Jacobi passes own the array in their cycle, and a return is
  // known from its reservation. The record comes from the registers of the
  // decode. The slot buffer frees a slot killed in the cycle of the take
  // instead of handing it over, so app_take leaves out the kill, which keeps
  // the kill level off the port. A K-best slot also waits until the search
  // has loaded its record, so that its first element never waits there.
  wire take_offer;

  assign take_offer = !active_reg && info_valid && entry_free && samp_valid && rec_match && take_credit
                   && (last_free || !samp_re_last) && class_free && !ret_issue && (!info_kbest || kb_loaded);
  assign take = take_offer && !kill[info_ctx];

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
  assign beat_slot = active_reg ? cur_slot_reg : info_slot;
  assign beat_ctx = active_reg ? cur_ctx_reg : info_ctx;
  assign beat_need = active_reg ? cur_need_reg : info_need;
  assign beat_passes = active_reg ? cur_passes_reg : info_passes;
  assign beat_steps = active_reg ? cur_steps_reg : info_steps;
  assign beat_jacobi = active_reg ? cur_jacobi_reg : info_jacobi;
  assign beat_kbest = active_reg ? cur_kbest_reg : info_kbest;
  assign beat_layers = active_reg ? cur_layers_reg : info_layers;

  // Steps of the array
  // A downlink beat is applied once per active block, the first block in
  // the cycle the beat is taken and the others in the cycles after it.
  assign sample_issue = beat || stepping_reg;
  assign array_issue = sample_issue || ret_issue;
  assign issue_tx = active_reg ? cur_tx_reg : info_tx;
  assign issue_block      = !issue_tx ? samp_block
                          : stepping_reg ? cur_order_reg[step_reg*BLOCK_W+:BLOCK_W]
                          : active_reg ? cur_order_reg[BLOCK_W-1:0] : info_order[BLOCK_W-1:0];
  assign issue_last_step  = stepping_reg ? (step_reg == cur_steps_reg) : (beat_steps == {STEPS_W{1'b0}});
  assign issue_done = issue_tx ? sample_issue : beat && samp_re_last;
  assign elem_end = issue_tx ? sample_issue && issue_last_step : beat && samp_re_last;
  assign issue_symbol = stepping_reg ? step_symbol_reg : samp_symbol;
  assign issue_group_last = stepping_reg ? step_group_last_reg : samp_group_last;
  assign issue_job_last = stepping_reg ? step_job_last_reg : samp_job_last;
  assign group_end = elem_end && issue_group_last;
  assign group_stop = group_end || stop;

  // An element enters the loop with its last beat
  assign loop_start = beat && samp_re_last && beat_jacobi;

  assign app_take = take_offer;
  assign samp_ready = beat || drop;

  // Count the group's apply work down
  // A Jacobi group's count also holds the returns in the loop and the drain
  // after its last element, from hmd_apply_reserve. Its elements keep their
  // K + 1 returns in the count when they end, and each return takes one off.
  wire [       EXTRA_W-1:0] take_extra;
  wire [        COST_W-1:0] info_step;
  wire [   REMAINING_W-1:0] take_cycles;
  wire [   REMAINING_W-1:0] take_end_cycles;
  wire [   REMAINING_W-1:0] end_cycles;

  assign info_step = info_jacobi
      ? info_cost - {{(COST_W - ITER_W) {1'b0}}, info_iter} - FIELD_TO_PASSES : info_cost;
  assign take_cycles = info_jacobi
      ? info_cycles + {{(REMAINING_W - EXTRA_W) {1'b0}}, take_extra} : info_cycles;
  assign take_end_cycles = take_cycles - {{(REMAINING_W - COST_W) {1'b0}}, info_step};
  assign end_cycles = remaining_reg - {{(REMAINING_W - COST_W) {1'b0}}, cur_step_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      boundary_reg   <= 1'b1;
      stepping_reg   <= 1'b0;
      step_reg       <= {STEPS_W{1'b0}};
      remaining_reg  <= {REMAINING_W{1'b0}};
    end else begin
      active_reg <= (take || active_reg) && !group_stop;

      if (beat) begin
        boundary_reg <= samp_re_last;
      end else if (stop) begin
        boundary_reg <= 1'b1;
      end

      if (sample_issue && issue_tx && !issue_last_step) begin
        stepping_reg <= 1'b1;
        step_reg     <= stepping_reg ? step_reg + 1'b1 : {{(STEPS_W - 1) {1'b0}}, 1'b1};
      end else if (sample_issue) begin
        stepping_reg <= 1'b0;
        step_reg     <= {STEPS_W{1'b0}};
      end

      if (group_stop) begin
        remaining_reg <= {REMAINING_W{1'b0}};
      end else if (take) begin
        remaining_reg <= elem_end ? take_end_cycles : take_cycles;
      end else if (elem_end) begin
        remaining_reg <= end_cycles;
      end else if (ret_issue && active_reg && cur_jacobi_reg) begin
        remaining_reg <= remaining_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      cur_slot_reg   <= info_slot;
      cur_ctx_reg    <= info_ctx;
      cur_group_reg  <= info_group;
      cur_tx_reg     <= info_tx;
      cur_jacobi_reg <= info_jacobi;
      cur_kbest_reg  <= info_kbest;
      cur_layers_reg <= info_layers;
      cur_need_reg   <= info_need;
      cur_step_reg   <= info_step;
      cur_passes_reg <= info_passes;
      cur_order_reg  <= info_order;
      cur_steps_reg  <= info_steps;
    end
    if (beat) begin
      step_symbol_reg     <= samp_symbol;
      step_group_last_reg <= samp_group_last;
      step_job_last_reg   <= samp_job_last;
    end
  end

  // Reserve the Jacobi returns and drain the loop
  wire [   DRAIN_W-1:0] drain;
  wire [LOOP_DELAY-1:0] reservations;

  hmd_apply_reserve #(
      .LOOP_DELAY  (LOOP_DELAY),
      .UPDATE_DEPTH(UPDATE_DEPTH),
      .PASSES_W    (PASSES_W),
      .DRAIN_W     (DRAIN_W),
      .EXTRA_W     (EXTRA_W)
  ) u_reserve (
      .clk         (clk),
      .rst_n       (rst_n),
      .take        (take),
      .active      (active_reg),
      .info_slot   (info_slot),
      .info_jacobi (info_jacobi),
      .info_iter   (info_iter),
      .info_passes (info_passes),
      .loop_start  (loop_start),
      .group_stop  (group_stop),
      .group_jacobi(beat_jacobi),
      .ret_final   (ret_final),
      .ret_entry   (ret_entry),
      .ret_issue   (ret_issue),
      .class_free  (class_free),
      .final_free  (final_free),
      .drain       (drain),
      .take_extra  (take_extra),
      .reservations(reservations)
  );

  // Release the slots once their elements have left the loop
  wire [       SLOTS-1:0] xa_done_slot;
  wire                    release_valid;
  wire                    release_slot;
  wire [       CTX_W-1:0] release_ctx;
  wire [       SLOTS-1:0] pending;
  wire [ SLOTS*CTX_W-1:0] pending_ctx;
  wire [SLOTS*LOOP_W-1:0] loop_count;

  hmd_apply_release #(
      .LOOP_W(LOOP_W),
      .SLOTS (SLOTS)
  ) u_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .group_stop   (group_stop),
      .group_slot   (beat_slot),
      .group_ctx    (beat_ctx),
      .loop_start   (loop_start),
      .loop_slot    (beat_slot),
      .loop_done    (xa_done_slot),
      .release_valid(release_valid),
      .release_slot (release_slot),
      .release_ctx  (release_ctx),
      .pending      (pending),
      .pending_ctx  (pending_ctx),
      .loop_count   (loop_count)
  );

  // Count store credits and elements in flight
  wire [NUM_CTX-1:0] ctx_counted;
  wire [CREDIT_W-1:0] backlog_beats;

  hmd_apply_credit #(
      .OUT_DEPTH  (OUT_DEPTH),
      .NEED_W     (NEED_W),
      .KB_DEPTH   (KB_DEPTH),
      .COUNT_W    (COUNT_W),
      .CREDIT_W   (CREDIT_W),
      .KB_CREDIT_W(KB_CREDIT_W)
  ) u_credit (
      .clk           (clk),
      .rst_n         (rst_n),
      .info_slot     (info_slot),
      .info_kbest    (info_kbest),
      .info_need     (info_need),
      .start         (start),
      .start_slot    (beat_slot),
      .start_ctx     (beat_ctx),
      .start_kbest   (beat_kbest),
      .start_need    (beat_need),
      .cancel        (cancel),
      .cur_slot      (cur_slot_reg),
      .cur_ctx       (cur_ctx_reg),
      .cur_kbest     (cur_kbest_reg),
      .cur_need      (cur_need_reg),
      .out_credit    (out_credit),
      .kb_credit     (kb_credit),
      .out_elem_done (out_elem_done),
      .out_elem_ctx  (out_elem_ctx),
      .out_elem_entry(out_elem_entry),
      .take_credit   (take_credit),
      .cur_credit    (cur_credit),
      .entry_free    (entry_free),
      .ctx_counted   (ctx_counted),
      .out_backlog   (backlog_beats)
  );

  assign out_backlog = {{(CYCLES_W - CREDIT_W) {1'b0}}, backlog_beats};

  // Report the contexts with work in apply
  // A beat waiting at the sample input, or in its skid buffer, keeps its
  // context busy, so that a killed job's last beats are dropped before the
  // context can be freed and handed to the next job.
  reg [NUM_CTX-1:0] busy;

  always @(*) begin : b_busy
    integer c;
    integer slot;

    for (c = 0; c < NUM_CTX; c = c + 1) begin
      busy[c] = ctx_counted[c]
             || (active_reg && (cur_ctx_reg == c[CTX_W-1:0]))
             || (release_valid && (release_ctx == c[CTX_W-1:0]))
             || (samp_valid && (samp_ctx == c[CTX_W-1:0]))
             || (s_samp_valid && (s_samp_ctx == c[CTX_W-1:0]));
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        busy[c] = busy[c] || (pending[slot] && (pending_ctx[slot*CTX_W+:CTX_W] == c[CTX_W-1:0]));
      end
    end
  end

  assign out_busy_ctx = busy;
  assign app_release = release_valid;
  assign app_release_slot = release_slot;
  assign app_group_done = release_valid;
  assign app_group_ctx = release_ctx;
  assign app_remaining = {
    {(CYCLES_W - REMAINING_W) {1'b0}},
    (remaining_reg > {{(REMAINING_W - DRAIN_W) {1'b0}}, drain})
                             ? remaining_reg : {{(REMAINING_W - DRAIN_W) {1'b0}}, drain}
  };

  // Issue a beat or a returning pass
  wire                   step_first;
  wire                   step_done;
  wire                   step_tx;
  wire                   step_pass;
  wire                   step_filter;
  wire [     PASS_W-1:0] step_count;
  wire [    BLOCK_W-1:0] step_block;
  wire                   step_elem_last;
  wire                   step_entry;
  wire [   SYMBOL_W-1:0] step_symbol;
  wire                   step_group_last;
  wire                   step_job_last;
  wire [`HMD_BEAT_W-1:0] samp_data_next;

  hmd_apply_issue #(
      .NUM_LAYERS(NUM_LAYERS),
      .TAG_W     (TAG_W),
      .PASS_W    (PASS_W),
      .BLOCK_W   (BLOCK_W)
  ) u_issue (
      .ret_issue      (ret_issue),
      .ret_valid      (ret_valid),
      .ret_entry      (ret_entry),
      .ret_pass       (ret_pass),
      .ret_tag        (ret_tag),
      .ret_data       (ret_data),
      .beat_tx        (issue_tx),
      .beat_start     (start),
      .beat_done      (issue_done),
      .beat_jacobi    (beat_jacobi),
      .beat_slot      (beat_slot),
      .beat_layers    (beat_layers),
      .beat_block     (issue_block),
      .beat_elem_end  (elem_end),
      .beat_symbol    (issue_symbol),
      .beat_group_last(issue_group_last),
      .beat_job_last  (issue_job_last),
      .beat_data      (samp_data),
      .step_first     (step_first),
      .step_done      (step_done),
      .step_tx        (step_tx),
      .step_pass      (step_pass),
      .step_filter    (step_filter),
      .step_count     (step_count),
      .step_block     (step_block),
      .step_elem_last (step_elem_last),
      .step_entry     (step_entry),
      .step_symbol    (step_symbol),
      .step_group_last(step_group_last),
      .step_job_last  (step_job_last),
      .step_data      (samp_data_next),
      .rd_slot        (app_rd_slot),
      .rd_block       (app_rd_block)
  );

  // Step the array and return its results
  hmd_apply_result #(
      .NUM_ANT     (NUM_ANT),
      .NUM_LAYERS  (NUM_LAYERS),
      .CTL_STAGES  (CTL_STAGES),
      .RESULT_DELAY(RESULT_DELAY),
      .SAT_W       (SAT_W),
      .BLOCK_W     (BLOCK_W),
      .PASS_W      (PASS_W),
      .LEN_W       (LEN_W),
      .BYTES_W     (BYTES_W)
  ) u_result (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_load         (take),
      .s_load_entry   (info_slot),
      .s_load_rec     (app_rec),
      .s_load_len     (info_len),
      .s_load_bytes   (info_bytes),
      .s_shift_vec    (app_shift_vec),
      .s_jr_vec       (app_jr_vec),
      .step_valid     (array_issue),
      .step_first     (step_first),
      .step_done      (step_done),
      .step_tx        (step_tx),
      .step_pass      (step_pass),
      .step_filter    (step_filter),
      .step_count     (step_count),
      .step_block     (step_block),
      .step_elem_last (step_elem_last),
      .step_entry     (step_entry),
      .step_symbol    (step_symbol),
      .step_group_last(step_group_last),
      .step_job_last  (step_job_last),
      .step_kbest     (!ret_issue && beat_kbest),
      .step_data      (samp_data_next),
      .step_hold      (stepping_reg),
      .s_coef         (app_rd_coef),
      .m_ret_valid    (ret_valid),
      .m_ret_final    (ret_final),
      .m_ret_pass     (ret_pass),
      .m_ret_entry    (ret_entry),
      .m_ret_tag      (ret_tag),
      .m_ret_data     (ret_data),
      .m_loop_done    (xa_done_slot),
      .m_grp_load     (m_grp_load),
      .m_grp_entry    (m_grp_entry),
      .m_grp_rec      (m_grp_rec),
      .m_grp_len      (m_grp_len),
      .m_grp_bytes    (m_grp_bytes),
      .m_xa_valid     (m_xa_valid),
      .m_xa_tx        (m_xa_tx),
      .m_xa_kbest     (m_xa_kbest),
      .m_xa_data      (m_xa_data),
      .m_xa_sat       (m_xa_sat),
      .m_xa_entry     (m_xa_entry),
      .m_xa_symbol    (m_xa_symbol),
      .m_xa_elem_last (m_xa_elem_last),
      .m_xa_group_last(m_xa_group_last),
      .m_xa_job_last  (m_xa_job_last)
  );

  wire unused_inputs;
  assign unused_inputs = ^{app_rec, beat_passes[PASSES_W-1]};

  // Watched by the bound checker only
  wire unused_checked;
  assign unused_checked = ^{reservations, loop_count};

endmodule
