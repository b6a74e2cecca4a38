// Weight apply

`include "hmd_defs.vh"

module hmd_apply #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    parameter OUT_DEPTH = 32
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire [                     `HMD_NUM_CTX-1:0] kill,
    input  wire                                         app_valid,
    input  wire                                         app_slot,
    input  wire [                       `HMD_REC_W-1:0] app_rec,
    output wire                                         app_take,
    output wire                                         app_rd_slot,
    output wire [                                  1:0] app_rd_block,
    input  wire [NUM_LAYERS*`HMD_LANES*2*`HMD_IQ_W-1:0] app_rd_coef,
    input  wire [     `HMD_MAX_LAYERS*`HMD_SHIFT_W-1:0] app_shift_vec,
    input  wire [       `HMD_MAX_LAYERS*`HMD_PRM_W-1:0] app_prm_vec,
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
    output wire [           NUM_LAYERS*2*`HMD_IQ_W-1:0] m_xa_data,
    output wire                                         m_xa_entry,
    output wire [                  `HMD_U_SYMBOL_W-1:0] m_xa_symbol,
    output wire                                         m_xa_group_last,
    output wire                                         m_xa_job_last,
    output wire                                         m_grp_load,
    output wire                                         m_grp_entry,
    output wire [                       `HMD_REC_W-1:0] m_grp_rec,
    output wire [       `HMD_MAX_LAYERS*`HMD_PRM_W-1:0] m_grp_prm,
    output wire [                     NUM_LAYERS*4-1:0] m_grp_len,
    output wire [                                  7:0] m_grp_bytes
);

  localparam NUM_BLOCKS = NUM_ANT / `HMD_LANES;
  localparam LANES = `HMD_LANES;
  localparam IQ_W = `HMD_IQ_W;
  localparam SHIFT_W = `HMD_SHIFT_W;
  localparam CTX_W = `HMD_CTX_W;
  localparam NUM_CTX = `HMD_NUM_CTX;
  localparam PRODUCT_W = 2 * IQ_W + 1;
  localparam TREE_W = PRODUCT_W + 4;
  localparam ACC_W = `HMD_ACC_W;
  localparam COUNT_W = $clog2(OUT_DEPTH + 1) + 1;
  localparam CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam TREE_STAGES = 4;
  localparam MUL_STAGES = 2;
  localparam CTL_STAGES = 1 + MUL_STAGES + TREE_STAGES;
  localparam CTL_W = 1 + 1 + `HMD_U_SYMBOL_W + 3;
  localparam REMAINING_W = 12;

  localparam [3:0] BLOCK_MASK = 4'hF >> (4 - NUM_BLOCKS);
  localparam [CREDIT_W-1:0] CREDITS = OUT_DEPTH;

  genvar layer;
  genvar lane;

  // Decode the oldest ready record
  // The take decision uses these values one cycle after the record appears.
  reg  [             7:0] rec_bytes;
  reg  [NUM_LAYERS*4-1:0] rec_len;
  reg  [             2:0] rec_blocks;
  wire [             4:0] rec_layers;
  wire [             3:0] rec_block_bits;
  wire [             1:0] rec_gsize;

  assign rec_layers     = app_rec[`HMD_R_LAYERS_LSB+:5];
  assign rec_block_bits = app_rec[`HMD_R_BLOCKS_LSB+:4] & BLOCK_MASK;
  assign rec_gsize      = app_rec[`HMD_R_GSIZE_LSB+:2];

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
    rec_blocks = 3'd0;
    for (b = 0; b < 4; b = b + 1) begin
      rec_blocks = rec_blocks + {2'd0, rec_block_bits[b]};
    end
  end

  reg                     info_valid_reg;
  reg                     info_slot_reg;
  reg  [             7:0] info_bytes_reg;
  reg  [NUM_LAYERS*4-1:0] info_len_reg;
  reg                     info_two_reg;
  reg                     info_single_reg;
  reg  [ REMAINING_W-1:0] info_beats_reg;
  wire [ REMAINING_W-1:0] rec_beats;

  // Count 14 x S elements of nb beats each
  assign rec_beats = ({9'd0, rec_blocks} * 12'd168) << rec_gsize;

  always @(posedge clk) begin
    if (!rst_n) begin
      info_valid_reg <= 1'b0;
    end else begin
      info_valid_reg <= app_valid;
    end
  end

  always @(posedge clk) begin
    info_slot_reg   <= app_slot;
    info_bytes_reg  <= rec_bytes;
    info_len_reg    <= rec_len;
    info_two_reg    <= rec_bytes > 8'd64;
    info_single_reg <= rec_blocks == 3'd1;
    info_beats_reg  <= rec_beats;
  end

  // Track the group in use
  reg                        active_reg;
  reg                        cur_slot_reg;
  reg  [          CTX_W-1:0] cur_ctx_reg;
  reg  [ `HMD_U_GROUP_W-1:0] cur_group_reg;
  reg                        cur_two_reg;
  reg                        cur_single_reg;
  reg  [    REMAINING_W-1:0] remaining_reg;
  reg                        boundary_reg;
  reg                        release_reg;
  reg                        release_slot_reg;
  reg  [          CTX_W-1:0] release_ctx_reg;
  reg                        two_last_reg;
  reg  [       CREDIT_W-1:0] credit_reg;
  reg  [NUM_CTX*COUNT_W-1:0] ctx_count_reg;
  reg  [      2*COUNT_W-1:0] entry_count_reg;

  wire [          CTX_W-1:0] rec_ctx;
  wire [ `HMD_U_GROUP_W-1:0] rec_group;
  wire                       rec_match;
  wire                       cur_match;
  wire                       entry_free;
  wire                       take_credit;
  wire                       cur_credit;
  wire                       take;
  wire                       stop;
  wire                       cancel;
  wire                       accept;
  wire                       drop;
  wire                       beat;
  wire                       start;
  wire                       group_end;
  wire                       beat_slot;
  wire [          CTX_W-1:0] beat_ctx;
  wire                       beat_two;

  assign rec_ctx = app_rec[`HMD_R_CTX_LSB+:CTX_W];
  assign rec_group = app_rec[`HMD_R_GROUP_LSB+:`HMD_U_GROUP_W];
  assign rec_match = (s_samp_ctx == rec_ctx) && (s_samp_group == rec_group);
  assign cur_match = (s_samp_ctx == cur_ctx_reg) && (s_samp_group == cur_group_reg);
  assign entry_free = entry_count_reg[app_slot*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}};
  assign take_credit = credit_reg >= {{(CREDIT_W - 2) {1'b0}}, info_two_reg, !info_two_reg};
  assign cur_credit = credit_reg >= {{(CREDIT_W - 2) {1'b0}}, cur_two_reg, !cur_two_reg};

  // Take the oldest ready slot when its group's first beat is at the head
  // A one-beat element that follows a two-beat element waits a cycle, so
  // that the demapper has sent the second beat first.
  assign take = !active_reg && app_valid && info_valid_reg && (info_slot_reg == app_slot)
             && entry_free && s_samp_valid && rec_match && !kill[rec_ctx] && take_credit
             && !(two_last_reg && info_single_reg);

  // Issue beats of the group in use
  // A kill stops the group at once. An element that has started is
  // cancelled, because its remaining beats may never be presented.
  assign stop = active_reg && kill[cur_ctx_reg];
  assign cancel = stop && !boundary_reg;
  assign accept = active_reg && !stop && s_samp_valid && cur_match
               && (!boundary_reg || (cur_credit && !(two_last_reg && cur_single_reg)));

  // Beats of a killed context are taken and dropped
  assign drop = s_samp_valid && kill[s_samp_ctx] && !accept;

  assign beat = take || accept;
  assign start = take || (accept && boundary_reg);
  assign group_end = beat && s_samp_group_last && s_samp_re_last;
  assign beat_slot = take ? app_slot : cur_slot_reg;
  assign beat_ctx = take ? rec_ctx : cur_ctx_reg;
  assign beat_two = take ? info_two_reg : cur_two_reg;

  assign app_take = take;
  assign s_samp_ready = beat || drop;
  assign app_rd_slot = active_reg ? cur_slot_reg : app_slot;
  assign app_rd_block = s_samp_block;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg    <= 1'b0;
      boundary_reg  <= 1'b1;
      release_reg   <= 1'b0;
      two_last_reg  <= 1'b0;
      remaining_reg <= {REMAINING_W{1'b0}};
    end else begin
      active_reg   <= (take || active_reg) && !group_end && !stop;
      release_reg  <= group_end || stop;
      two_last_reg <= beat && s_samp_re_last && beat_two;
      if (beat) begin
        boundary_reg <= s_samp_re_last;
      end else if (stop) begin
        boundary_reg <= 1'b1;
      end
      if (group_end || stop) begin
        remaining_reg <= {REMAINING_W{1'b0}};
      end else if (take) begin
        remaining_reg <= info_beats_reg - {{(REMAINING_W - 1) {1'b0}}, 1'b1};
      end else if (accept) begin
        remaining_reg <= remaining_reg - {{(REMAINING_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      cur_slot_reg   <= app_slot;
      cur_ctx_reg    <= rec_ctx;
      cur_group_reg  <= rec_group;
      cur_two_reg    <= info_two_reg;
      cur_single_reg <= info_single_reg;
    end
    if (group_end || stop) begin
      release_slot_reg <= beat_slot;
      release_ctx_reg  <= beat_ctx;
    end
  end

  // Count output buffer credits in beats
  wire [CREDIT_W-1:0] start_beats;
  wire [CREDIT_W-1:0] cancel_beats;

  assign start_beats = start ? {{(CREDIT_W - 2) {1'b0}}, beat_two, !beat_two} : {CREDIT_W{1'b0}};
  assign cancel_beats = cancel ? {{(CREDIT_W - 2) {1'b0}}, cur_two_reg, !cur_two_reg}
                               : {CREDIT_W{1'b0}};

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
             || (release_reg && (release_ctx_reg == c[CTX_W-1:0]));
    end
  end

  assign out_busy_ctx     = busy;
  assign app_release      = release_reg;
  assign app_release_slot = release_slot_reg;
  assign app_group_done   = release_reg;
  assign app_group_ctx    = release_ctx_reg;
  assign app_remaining    = {{(16 - REMAINING_W) {1'b0}}, remaining_reg};

  // Register the beat
  // The coefficients of the beat's block arrive one cycle after the read,
  // together with the beat held here.
  reg [     `HMD_BEAT_W-1:0] samp_data_reg;
  reg                        load_reg;
  reg                        load_entry_reg;
  reg [      `HMD_REC_W-1:0] load_rec_reg;
  reg [    NUM_LAYERS*4-1:0] load_len_reg;
  reg [                 7:0] load_bytes_reg;
  reg [           CTL_W-1:0] ctl_issue;
  reg [CTL_STAGES*CTL_W-1:0] ctl_pipe_reg;
  reg [      CTL_STAGES-1:0] valid_pipe_reg;

  always @(*) begin
    ctl_issue = {
      start, s_samp_re_last, beat_slot, s_samp_symbol, s_samp_group_last, s_samp_job_last
    };
  end

  always @(posedge clk) begin
    samp_data_reg <= s_samp_data;
    ctl_pipe_reg  <= {ctl_pipe_reg[(CTL_STAGES-1)*CTL_W-1:0], ctl_issue};
    if (take) begin
      load_entry_reg <= app_slot;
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
      valid_pipe_reg <= {valid_pipe_reg[CTL_STAGES-2:0], beat};
    end
  end

  // Keep the shifts of both slots
  reg [2*NUM_LAYERS*SHIFT_W-1:0] shift_table_reg;

  always @(posedge clk) begin
    if (load_reg) begin
      shift_table_reg[load_entry_reg*NUM_LAYERS*SHIFT_W+:NUM_LAYERS*SHIFT_W] <=
          app_shift_vec[NUM_LAYERS*SHIFT_W-1:0];
    end
  end

  assign m_grp_load  = load_reg;
  assign m_grp_entry = load_entry_reg;
  assign m_grp_rec   = load_rec_reg;
  assign m_grp_prm   = app_prm_vec;
  assign m_grp_len   = load_len_reg;
  assign m_grp_bytes = load_bytes_reg;

  // Multiply and sum each row
  wire [NUM_LAYERS*TREE_W-1:0] sum_re;
  wire [NUM_LAYERS*TREE_W-1:0] sum_im;

  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_row
      wire [LANES*PRODUCT_W-1:0] products_re;
      wire [LANES*PRODUCT_W-1:0] products_im;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam COEF_LSB = (layer * LANES + lane) * 2 * IQ_W;

        hmd_cmul #(
            .A_WIDTH(IQ_W),
            .B_WIDTH(IQ_W)
        ) u_cmul (
            .clk   (clk),
            .en    (1'b1),
            .conj_a(1'b0),
            .a_re  (app_rd_coef[COEF_LSB+:IQ_W]),
            .a_im  (app_rd_coef[COEF_LSB+IQ_W+:IQ_W]),
            .b_re  (samp_data_reg[2*lane*IQ_W+:IQ_W]),
            .b_im  (samp_data_reg[(2*lane+1)*IQ_W+:IQ_W]),
            .p_re  (products_re[lane*PRODUCT_W+:PRODUCT_W]),
            .p_im  (products_im[lane*PRODUCT_W+:PRODUCT_W])
        );
      end

      hmd_add_tree #(
          .N    (LANES),
          .WIDTH(PRODUCT_W)
      ) u_tree_re (
          .clk  (clk),
          .en   (1'b1),
          .terms(products_re),
          .sum  (sum_re[layer*TREE_W+:TREE_W])
      );

      hmd_add_tree #(
          .N    (LANES),
          .WIDTH(PRODUCT_W)
      ) u_tree_im (
          .clk  (clk),
          .en   (1'b1),
          .terms(products_im),
          .sum  (sum_im[layer*TREE_W+:TREE_W])
      );
    end
  endgenerate

  // Accumulate over the active blocks
  wire [             CTL_W-1:0] ctl_sum;
  wire                          valid_sum;
  wire                          first_sum;
  wire                          last_sum;
  reg  [2*NUM_LAYERS*ACC_W-1:0] acc_reg;
  reg                           done_reg;
  reg  [             CTL_W-1:0] ctl_done_reg;

  assign ctl_sum   = ctl_pipe_reg[(CTL_STAGES-1)*CTL_W+:CTL_W];
  assign valid_sum = valid_pipe_reg[CTL_STAGES-1];
  assign first_sum = ctl_sum[CTL_W-1];
  assign last_sum  = ctl_sum[CTL_W-2];

  always @(posedge clk) begin : b_accumulate
    integer l;

    if (valid_sum) begin
      for (l = 0; l < NUM_LAYERS; l = l + 1) begin
        if (first_sum) begin
          acc_reg[2*l*ACC_W+:ACC_W] <= {
            {(ACC_W - TREE_W) {sum_re[(l+1)*TREE_W-1]}}, sum_re[l*TREE_W+:TREE_W]
          };
          acc_reg[(2*l+1)*ACC_W+:ACC_W] <= {
            {(ACC_W - TREE_W) {sum_im[(l+1)*TREE_W-1]}}, sum_im[l*TREE_W+:TREE_W]
          };
        end else begin
          acc_reg[2*l*ACC_W+:ACC_W] <= acc_reg[2*l*ACC_W+:ACC_W]
              + {{(ACC_W - TREE_W) {sum_re[(l+1)*TREE_W-1]}}, sum_re[l*TREE_W+:TREE_W]};
          acc_reg[(2*l+1)*ACC_W+:ACC_W] <= acc_reg[(2*l+1)*ACC_W+:ACC_W]
              + {{(ACC_W - TREE_W) {sum_im[(l+1)*TREE_W-1]}}, sum_im[l*TREE_W+:TREE_W]};
        end
      end
    end
    ctl_done_reg <= ctl_sum;
  end

  // Round each row to xa = sat16(rnd(acc, sh))
  wire                          entry_done;
  wire [NUM_LAYERS*SHIFT_W-1:0] shifts_done;
  reg                           xa_valid_reg;
  reg  [             CTL_W-1:0] ctl_xa_reg;

  assign entry_done  = ctl_done_reg[`HMD_U_SYMBOL_W+2];
  assign shifts_done = shift_table_reg[entry_done*NUM_LAYERS*SHIFT_W+:NUM_LAYERS*SHIFT_W];

  // Saturation of xa is not counted, only that of z and of the LLRs
  wire [2*NUM_LAYERS-1:0] xa_saturated;

  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_round
      hmd_round_sat #(
          .IN_WIDTH   (ACC_W),
          .SHIFT_WIDTH(SHIFT_W),
          .MAX_LEFT   (6),
          .OUT_WIDTH  (IQ_W),
          .OUT_SIGNED (1),
          .SYMMETRIC  (0)
      ) u_round_re (
          .clk      (clk),
          .value    (acc_reg[2*layer*ACC_W+:ACC_W]),
          .shift    (shifts_done[layer*SHIFT_W+:SHIFT_W]),
          .result   (m_xa_data[2*layer*IQ_W+:IQ_W]),
          .saturated(xa_saturated[2*layer])
      );

      hmd_round_sat #(
          .IN_WIDTH   (ACC_W),
          .SHIFT_WIDTH(SHIFT_W),
          .MAX_LEFT   (6),
          .OUT_WIDTH  (IQ_W),
          .OUT_SIGNED (1),
          .SYMMETRIC  (0)
      ) u_round_im (
          .clk      (clk),
          .value    (acc_reg[(2*layer+1)*ACC_W+:ACC_W]),
          .shift    (shifts_done[layer*SHIFT_W+:SHIFT_W]),
          .result   (m_xa_data[(2*layer+1)*IQ_W+:IQ_W]),
          .saturated(xa_saturated[2*layer+1])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg     <= 1'b0;
      xa_valid_reg <= 1'b0;
    end else begin
      done_reg     <= valid_sum && last_sum;
      xa_valid_reg <= done_reg;
    end
  end

  always @(posedge clk) begin
    ctl_xa_reg <= ctl_done_reg;
  end

  assign m_xa_valid      = xa_valid_reg;
  assign m_xa_entry      = ctl_xa_reg[`HMD_U_SYMBOL_W+2];
  assign m_xa_symbol     = ctl_xa_reg[2+:`HMD_U_SYMBOL_W];
  assign m_xa_group_last = ctl_xa_reg[1];
  assign m_xa_job_last   = ctl_xa_reg[0];

  wire unused_inputs;
  assign unused_inputs = ^{app_rec, app_shift_vec, ctl_xa_reg, xa_saturated};

endmodule
