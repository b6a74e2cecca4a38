// K-best LLR lane of one level

`include "hmd_defs.vh"

module hmd_kbest_llr_lane #(
    parameter LANE = 0,
    // Derived, leave at default
    parameter LEVELS = `HMD_KB_MAX_LAYERS,
    parameter CANDIDATES = `HMD_KB_K,
    parameter PHASE_W = 2
) (
    input  wire                                   clk,
    input  wire                                   q0_entry,
    input  wire [                    PHASE_W-1:0] q0_phase,
    input  wire [    LEVELS*`HMD_KB_SV_LEV_W-1:0] q0_best_levels,
    input  wire [                           31:0] q0_y,
    input  wire [CANDIDATES*`HMD_KB_SV_LEV_W-1:0] q0_levels,
    input  wire [             `HMD_KB_LIST_W-1:0] q0_count,
    input  wire [      CANDIDATES*CANDIDATES-1:0] q1_rank,
    input  wire [   CANDIDATES*`HMD_KB_PED_W-1:0] q20_sorted,
    input  wire [       2*LEVELS*`HMD_KB_C_W-1:0] c_levels,
    input  wire [              2*`HMD_KB_G_W-1:0] c_groups,
    output wire [                           63:0] llr_bytes,
    output wire [                            7:0] llr_saturated
);

  localparam C_W = `HMD_KB_C_W;
  localparam G_W = `HMD_KB_G_W;
  localparam LEV_W = `HMD_KB_SV_LEV_W;
  localparam N_W = LEV_W / 2;
  localparam PED_W = `HMD_KB_PED_W;
  localparam E_W = `HMD_KB_E_W;
  localparam Q8_W = `HMD_KB_Q8_W;
  localparam M_W = `HMD_KB_M_W;
  localparam X_W = `HMD_KB_X_W;
  localparam CS_W = `HMD_KB_CS_W;
  localparam MOD_W = 2;
  localparam BITS = 8;
  localparam AXIS_BITS = 4;
  localparam INDEX_W = 4;
  localparam RANK_W = 4;
  localparam ENTRY_W = 1;
  localparam LEVEL_INDEX_W = 3;

  // Stages, numbered by the register that closes each one
  localparam S_B = 9;
  localparam S_PICK = 11;
  localparam S_Q8 = 14;
  localparam S_SELECT = 20;
  localparam S_D = 22;
  localparam STAGES = 26;

  // Carry the entry and phase along
  localparam CTL_W = ENTRY_W + PHASE_W;

  reg [STAGES*CTL_W-1:0] ctl_pipe_reg;

  always @(posedge clk) begin
    ctl_pipe_reg <= {ctl_pipe_reg[(STAGES-1)*CTL_W-1:0], q0_entry, q0_phase};
  end

  // Level and entry of a stage
  function automatic [ENTRY_W+LEVEL_INDEX_W-1:0] slot_of;
    input [CTL_W-1:0] ctl;
    begin
      slot_of = {ctl[CTL_W-1], ctl[PHASE_W-1:0], LANE[0]};
    end
  endfunction

  function automatic [CTL_W-1:0] ctl_at;
    input integer stage;
    begin
      ctl_at = ctl_pipe_reg[(stage-1)*CTL_W+:CTL_W];
    end
  endfunction

  // Gray labels c0 .. c(m-1) of the odd level n on one axis, from n >>> 1
  function automatic [AXIS_BITS-1:0] labels;
    input [MOD_W-1:0] mod_code;
    input [N_W-2:0] half_level;
    reg [INDEX_W-1:0] index;
    reg [INDEX_W-1:0] gray;
    integer ci;
    begin
      index  = half_level + ({{(INDEX_W - 1) {1'b0}}, 1'b1} << mod_code);
      gray   = index ^ (index >> 1);
      labels = {AXIS_BITS{1'b0}};
      for (ci = 0; ci < AXIS_BITS; ci = ci + 1) begin
        if (ci <= mod_code) begin
          labels[ci] = !gray[mod_code-ci[MOD_W-1:0]];
        end
      end
    end
  endfunction

  // Interleave the labels of both axes into the bits of the layer
  function automatic [BITS-1:0] layer_bits;
    input [AXIS_BITS-1:0] in_phase;
    input [AXIS_BITS-1:0] quadrature;
    integer ci;
    begin
      for (ci = 0; ci < AXIS_BITS; ci = ci + 1) begin
        layer_bits[2*ci]   = in_phase[ci];
        layer_bits[2*ci+1] = quadrature[ci];
      end
    end
  endfunction

  // Nearest levels below and above the run of level j whose label ci
  // differs from that of j, by sorted index, each with a found flag
  function automatic [2*INDEX_W+1:0] run_ends;
    input [MOD_W-1:0] mod_code;
    input integer ci;
    input [INDEX_W-1:0] j;
    integer count;
    integer other;
    integer low;
    integer high;
    reg [INDEX_W-1:0] gray_j;
    reg [INDEX_W-1:0] gray_o;
    begin
      count = 2 << mod_code;
      low = -1;
      high = count;
      gray_j = j ^ (j >> 1);
      for (other = 0; other < 16; other = other + 1) begin
        gray_o = other[INDEX_W-1:0] ^ (other[INDEX_W-1:0] >> 1);
        if ((other < count) && (ci <= mod_code)
            && (gray_o[mod_code-ci[MOD_W-1:0]] != gray_j[mod_code-ci[MOD_W-1:0]])) begin
          if (other < j) begin
            low = other;
          end else if ((other > j) && (high == count)) begin
            high = other;
          end
        end
      end
      run_ends = {low >= 0, low[INDEX_W-1:0], high < count, high[INDEX_W-1:0]};
    end
  endfunction

  // Select the level's constants
  wire [C_W-1:0] q0_const;

  assign q0_const = c_levels[slot_of({q0_entry, q0_phase})*C_W+:C_W];

  // Form the best candidate's estimate at this level
  localparam B_W = `HMD_KB_B_W;

  wire [      2:0] q0_level;
  wire [2*B_W-1:0] estimate;

  assign q0_level = {q0_phase, LANE[0]};

  hmd_kbest_llr_est #(
      .LANE(LANE)
  ) u_estimate (
      .clk           (clk),
      .q0_entry      (q0_entry),
      .q0_phase      (q0_phase),
      .q0_best_levels(q0_best_levels),
      .q0_y          (q0_y),
      .c_levels      (c_levels),
      .estimate      (estimate)
  );

  // Carry the best candidate's levels and bits of this level
  localparam BEST_W = LEV_W + BITS;
  localparam BEST_STAGES = S_D;

  wire [             LEV_W-1:0] q0_best_pair;
  wire [             MOD_W-1:0] q0_mod;
  wire [              BITS-1:0] q0_best_bits;
  reg  [BEST_STAGES*BEST_W-1:0] best_pipe_reg;

  assign q0_best_pair = q0_best_levels[q0_level*LEV_W+:LEV_W];
  assign q0_mod = q0_const[`HMD_KB_C_MOD_LSB+:MOD_W];
  assign q0_best_bits = layer_bits(
      labels(q0_mod, q0_best_pair[N_W-1:1]), labels(q0_mod, q0_best_pair[LEV_W-1:N_W+1])
  );

  always @(posedge clk) begin
    best_pipe_reg <= {best_pipe_reg[(BEST_STAGES-1)*BEST_W-1:0], q0_best_bits, q0_best_pair};
  end

  function automatic [BEST_W-1:0] best_at;
    input integer stage;
    begin
      best_at = best_pipe_reg[(stage-1)*BEST_W+:BEST_W];
    end
  endfunction

  // Mark the candidates whose bit differs from the best candidate's
  reg [CANDIDATES*BITS-1:0] mask_reg;

  always @(posedge clk) begin : b_mask
    integer c;
    reg [BITS-1:0] bits;

    for (c = 0; c < CANDIDATES; c = c + 1) begin
      bits = layer_bits(labels(q0_mod, q0_levels[c*LEV_W+1+:N_W-1]),
                        labels(q0_mod, q0_levels[c*LEV_W+N_W+1+:N_W-1]));
      mask_reg[c*BITS+:BITS] <= (c < q0_count) ? bits ^ q0_best_bits : {BITS{1'b0}};
    end
  end

  // Find the first such candidate in PED order
  localparam FIRST_W = RANK_W + 1;
  localparam FIRST_STAGES = S_SELECT - 2;

  reg [BITS*FIRST_W-1:0] first_next;
  reg [FIRST_STAGES*BITS*FIRST_W-1:0] first_pipe_reg;

  always @(*) begin : b_first
    integer i;
    integer r;
    integer c;
    reg [CANDIDATES-1:0] ordered;

    first_next = {(BITS * FIRST_W) {1'b0}};
    for (i = 0; i < BITS; i = i + 1) begin
      for (r = 0; r < CANDIDATES; r = r + 1) begin
        ordered[r] = 1'b0;
        for (c = 0; c < CANDIDATES; c = c + 1) begin
          ordered[r] = ordered[r] | (q1_rank[c*CANDIDATES+r] & mask_reg[c*BITS+i]);
        end
      end
      for (r = CANDIDATES - 1; r >= 0; r = r - 1) begin
        if (ordered[r]) begin
          first_next[i*FIRST_W+:FIRST_W] = {1'b1, r[RANK_W-1:0]};
        end
      end
    end
  end

  always @(posedge clk) begin
    first_pipe_reg <= {first_pipe_reg[(FIRST_STAGES-1)*BITS*FIRST_W-1:0], first_next};
  end

  // Slice the estimate and look up the runs of every bit
  // The slice rounds a tie between two levels to the one of smaller
  // magnitude, so that a counter level equal to the slice obeys the rule.
  localparam H_W = 8;
  localparam RUN_W = 2 * INDEX_W + 2;

  wire [              C_W-1:0] slice_const;
  wire [            MOD_W-1:0] slice_mod;
  wire [           BEST_W-1:0] slice_best;
  reg  [        2*INDEX_W-1:0] slice_index_reg;
  reg  [2*AXIS_BITS*RUN_W-1:0] run_reg;
  reg  [      2*AXIS_BITS-1:0] use_slice_reg;
  reg  [            2*B_W-1:0] slice_b_reg;
  reg  [            2*E_W-1:0] best_e_reg;

  assign slice_const = c_levels[slot_of(ctl_at(S_B))*C_W+:C_W];
  assign slice_mod   = slice_const[`HMD_KB_C_MOD_LSB+:MOD_W];
  assign slice_best  = best_at(S_B);

  always @(posedge clk) begin : b_slice
    integer part;
    integer ci;
    reg signed [B_W-1:0] b;
    reg signed [H_W-1:0] h;
    reg signed [H_W-1:0] h_max;
    reg signed [N_W-1:0] n;
    reg [INDEX_W-1:0] index;
    reg [AXIS_BITS-1:0] h_labels;
    reg [AXIS_BITS-1:0] best_labels;

    h_max = ({{(H_W - 1) {1'b0}}, 1'b1} << (slice_mod + 1)) - 1'b1;
    for (part = 0; part < 2; part = part + 1) begin
      b = estimate[part*B_W+:B_W];
      n = slice_best[part*N_W+:N_W];
      h = {b[B_W-1:11], 1'b1};
      if ((b[10:0] == 11'd0) && (b > 0)) begin
        h = h - 8'sd2;
      end
      if (h > h_max) begin
        h = h_max;
      end else if (h < -h_max) begin
        h = -h_max;
      end
      index = h[INDEX_W:1] + ({{(INDEX_W - 1) {1'b0}}, 1'b1} << slice_mod);
      h_labels = labels(slice_mod, h[N_W-1:1]);
      best_labels = labels(slice_mod, n[N_W-1:1]);
      slice_index_reg[part*INDEX_W+:INDEX_W] <= index;
      for (ci = 0; ci < AXIS_BITS; ci = ci + 1) begin
        run_reg[(part*AXIS_BITS+ci)*RUN_W+:RUN_W] <= run_ends(slice_mod, ci, index);
        use_slice_reg[part*AXIS_BITS+ci] <= h_labels[ci] != best_labels[ci];
      end
      slice_b_reg[part*B_W+:B_W] <= b;
      best_e_reg[part*E_W+:E_W]  <= b - {{(E_W - N_W - 10) {n[N_W-1]}}, n, 10'd0};
    end
  end

  // Pick the counter level n' of every bit and its error
  // Between the two run ends the midpoint decides, and on the midpoint the
  // end of smaller magnitude wins, which is the lower one for a positive
  // midpoint.
  wire [            C_W-1:0] pick_const;
  wire [          MOD_W-1:0] pick_mod;
  reg  [2*AXIS_BITS*E_W-1:0] counter_e_reg;
  reg  [2*AXIS_BITS*N_W-1:0] counter_n_reg;
  reg  [          2*E_W-1:0] pick_best_e_reg;

  assign pick_const = c_levels[slot_of(ctl_at(S_B+1))*C_W+:C_W];
  assign pick_mod   = pick_const[`HMD_KB_C_MOD_LSB+:MOD_W];

  function automatic [N_W-1:0] level_of;
    input [MOD_W-1:0] mod_code;
    input [INDEX_W-1:0] index;
    begin
      level_of = {index, 1'b0} - ({{(N_W - 1) {1'b0}}, 1'b1} << (mod_code + 1)) + 1'b1;
    end
  endfunction

  always @(posedge clk) begin : b_pick
    integer part;
    integer ci;
    reg signed [B_W-1:0] b;
    reg [RUN_W-1:0] run;
    reg signed [N_W-1:0] low;
    reg signed [N_W-1:0] high;
    reg signed [N_W-1:0] chosen;
    reg signed [N_W:0] mid_twice;
    reg signed [B_W:0] mid;
    reg pick_low;

    for (part = 0; part < 2; part = part + 1) begin
      b = slice_b_reg[part*B_W+:B_W];
      for (ci = 0; ci < AXIS_BITS; ci = ci + 1) begin
        run = run_reg[(part*AXIS_BITS+ci)*RUN_W+:RUN_W];
        low = level_of(pick_mod, run[RUN_W-2-:INDEX_W]);
        high = level_of(pick_mod, run[INDEX_W-1:0]);
        mid_twice = {low[N_W-1], low} + {high[N_W-1], high};
        mid = {{(B_W - N_W - 9) {mid_twice[N_W]}}, mid_twice, 9'd0};
        pick_low = ($signed({b[B_W-1], b}) < mid) || (($signed({b[B_W-1], b}) == mid) && (mid > 0));
        if (!run[RUN_W-1]) begin
          pick_low = 1'b0;
        end else if (!run[INDEX_W]) begin
          pick_low = 1'b1;
        end
        if (use_slice_reg[part*AXIS_BITS+ci]) begin
          chosen = level_of(pick_mod, slice_index_reg[part*INDEX_W+:INDEX_W]);
        end else if (pick_low) begin
          chosen = low;
        end else begin
          chosen = high;
        end
        counter_n_reg[(part*AXIS_BITS+ci)*N_W+:N_W] <= chosen;
        counter_e_reg[(part*AXIS_BITS+ci)*E_W+:E_W] <= b - {{(E_W - N_W - 10) {chosen[N_W-1]}}, chosen, 10'd0};
      end
    end
    pick_best_e_reg <= best_e_reg;
  end

  // Square the errors: the eight counter errors, then eI and eQ of the best
  localparam SQUARES = 2 * AXIS_BITS + 2;
  localparam SQUARE_W = 2 * E_W;

  wire [SQUARES*E_W-1:0] square_in;
  wire [SQUARES*SQUARE_W-1:0] squares;

  assign square_in = {pick_best_e_reg, counter_e_reg};

  genvar sq;

  generate
    for (sq = 0; sq < SQUARES; sq = sq + 1) begin : g_square
      hmd_demap_mul #(
          .A_WIDTH(E_W),
          .B_WIDTH(E_W),
          .CHUNKS (2)
      ) u_square (
          .clk(clk),
          .a  (square_in[sq*E_W+:E_W]),
          .b  (square_in[sq*E_W+:E_W]),
          .p  (squares[sq*SQUARE_W+:SQUARE_W])
      );
    end
  endgenerate

  // Sum the squared levels of each hypothesis, the best one last
  localparam HYPOTHESES = BITS + 1;
  localparam NSQ_W = 10;

  function automatic [NSQ_W-1:0] level_square;
    input [N_W-1:0] level;
    reg signed [NSQ_W-1:0] n;
    begin
      n = {{(NSQ_W - N_W) {level[N_W-1]}}, level};
      level_square = n * n;
    end
  endfunction

  wire [BEST_W-1:0] pick_best;
  reg [HYPOTHESES*NSQ_W-1:0] nsq_reg;
  reg [HYPOTHESES*NSQ_W-1:0] nsq_delay_reg;
  reg [HYPOTHESES*NSQ_W-1:0] nsq_align_reg;

  assign pick_best = best_at(S_PICK);

  always @(posedge clk) begin : b_nsq
    integer ci;
    reg [NSQ_W-1:0] best_i;
    reg [NSQ_W-1:0] best_q;

    best_i = level_square(pick_best[N_W-1:0]);
    best_q = level_square(pick_best[LEV_W-1:N_W]);
    for (ci = 0; ci < AXIS_BITS; ci = ci + 1) begin
      nsq_reg[(2*ci)*NSQ_W+:NSQ_W] <= level_square(counter_n_reg[ci*N_W+:N_W]) + best_q;
      nsq_reg[(2*ci+1)*NSQ_W+:NSQ_W] <= best_i + level_square(
          counter_n_reg[(AXIS_BITS+ci)*N_W+:N_W]
      );
    end
    nsq_reg[BITS*NSQ_W+:NSQ_W] <= best_i + best_q;
    nsq_delay_reg <= nsq_reg;
    nsq_align_reg <= nsq_delay_reg;
  end

  // Form q8 = rnd(eI^2 + eQ^2, 12) of each hypothesis
  localparam [SQUARE_W:0] Q8_HALF = 2048;

  reg  [HYPOTHESES*Q8_W-1:0] q8_reg;
  wire [       SQUARE_W-1:0] square_best_i;
  wire [       SQUARE_W-1:0] square_best_q;

  assign square_best_i = squares[(2*AXIS_BITS)*SQUARE_W+:SQUARE_W];
  assign square_best_q = squares[(2*AXIS_BITS+1)*SQUARE_W+:SQUARE_W];

  genvar q8;

  generate
    for (q8 = 0; q8 < HYPOTHESES; q8 = q8 + 1) begin : g_q8
      wire [SQUARE_W-1:0] square_i;
      wire [SQUARE_W-1:0] square_q;
      wire [  SQUARE_W:0] total;
      wire                unused_total;

      if (q8 == BITS) begin : g_best
        assign square_i = square_best_i;
        assign square_q = square_best_q;
      end else if (q8 % 2 == 0) begin : g_in_phase
        assign square_i = squares[(q8/2)*SQUARE_W+:SQUARE_W];
        assign square_q = square_best_q;
      end else begin : g_quadrature
        assign square_i = square_best_i;
        assign square_q = squares[(AXIS_BITS+q8/2)*SQUARE_W+:SQUARE_W];
      end

      assign total = {1'b0, square_i} + {1'b0, square_q} + Q8_HALF;
      assign unused_total = ^{total[SQUARE_W:12+Q8_W], total[11:0]};

      always @(posedge clk) begin
        q8_reg[q8*Q8_W+:Q8_W] <= total[12+:Q8_W];
      end
    end
  endgenerate

  // Weight both terms of the increment
  localparam MD_PRODUCT_W = M_W + 1 + Q8_W + 1;
  localparam MV_PRODUCT_W = M_W + 1 + NSQ_W + 1;

  wire [                    C_W-1:0] q8_const;
  wire [HYPOTHESES*MD_PRODUCT_W-1:0] md_products;
  wire [HYPOTHESES*MV_PRODUCT_W-1:0] mv_products;

  assign q8_const = c_levels[slot_of(ctl_at(S_Q8))*C_W+:C_W];

  genvar hyp;

  generate
    for (hyp = 0; hyp < HYPOTHESES; hyp = hyp + 1) begin : g_weight
      hmd_demap_mul #(
          .A_WIDTH(M_W + 1),
          .B_WIDTH(Q8_W + 1),
          .CHUNKS (2)
      ) u_md (
          .clk(clk),
          .a  ({1'b0, q8_const[`HMD_KB_C_MD_LSB+:M_W]}),
          .b  ({1'b0, q8_reg[hyp*Q8_W+:Q8_W]}),
          .p  (md_products[hyp*MD_PRODUCT_W+:MD_PRODUCT_W])
      );

      hmd_demap_mul #(
          .A_WIDTH(M_W + 1),
          .B_WIDTH(NSQ_W + 1),
          .CHUNKS (2)
      ) u_mv (
          .clk(clk),
          .a  ({1'b0, q8_const[`HMD_KB_C_MV_LSB+:M_W]}),
          .b  ({1'b0, nsq_align_reg[hyp*NSQ_W+:NSQ_W]}),
          .p  (mv_products[hyp*MV_PRODUCT_W+:MV_PRODUCT_W])
      );
    end
  endgenerate

  // Round both terms: rnd(md * q8, 40 - ed) and rnd(mv * n2, 32 - ev)
  // The mv shift is a left shift of up to 7 when ev exceeds 32.
  localparam WEIGHT_STAGE = S_Q8 + 2;
  localparam A_W = MD_PRODUCT_W;
  localparam BV_W = MV_PRODUCT_W + 9;
  localparam [X_W-1:0] MD_SHIFT = 39;
  localparam [X_W-1:0] MV_SHIFT = 31;

  wire [            C_W-1:0] weight_const;
  wire [            X_W-1:0] ed;
  wire [            X_W-1:0] ev;
  reg  [ HYPOTHESES*A_W-1:0] term_a_reg;
  reg  [HYPOTHESES*BV_W-1:0] term_b_reg;

  assign weight_const = c_levels[slot_of(ctl_at(WEIGHT_STAGE))*C_W+:C_W];
  assign ed = weight_const[`HMD_KB_C_ED_LSB+:X_W];
  assign ev = weight_const[`HMD_KB_C_EV_LSB+:X_W];

  always @(posedge clk) begin : b_terms
    integer h;
    reg [A_W-1:0] a_value;
    reg [BV_W-1:0] b_value;

    for (h = 0; h < HYPOTHESES; h = h + 1) begin
      a_value = md_products[h*MD_PRODUCT_W+:MD_PRODUCT_W];
      b_value = {{(BV_W - MV_PRODUCT_W) {1'b0}}, mv_products[h*MV_PRODUCT_W+:MV_PRODUCT_W]};
      term_a_reg[h*A_W+:A_W] <= (a_value >> (MD_SHIFT - ed)) + 1'b1;
      if (ev > MV_SHIFT) begin
        term_b_reg[h*BV_W+:BV_W] <= (b_value << (ev - MV_SHIFT)) + 1'b1;
      end else begin
        term_b_reg[h*BV_W+:BV_W] <= (b_value >> (MV_SHIFT - ev)) + 1'b1;
      end
    end
  end

  // Form the increments and their differences from the best's
  localparam INC_W = A_W + 1;
  localparam DELTA_W = INC_W + 1;

  reg [HYPOTHESES*INC_W-1:0] inc_reg;
  reg [    BITS*DELTA_W-1:0] delta_reg;

  always @(posedge clk) begin : b_inc
    integer h;
    reg [A_W-1:0] a_value;
    reg [BV_W-1:0] b_value;

    for (h = 0; h < HYPOTHESES; h = h + 1) begin
      a_value = term_a_reg[h*A_W+:A_W] >> 1;
      b_value = term_b_reg[h*BV_W+:BV_W] >> 1;
      inc_reg[h*INC_W+:INC_W] <= {1'b0, a_value} - {{(INC_W - BV_W) {1'b0}}, b_value};
    end
  end

  always @(posedge clk) begin : b_delta
    integer i;
    reg [INC_W-1:0] best_inc;
    reg [INC_W-1:0] other_inc;

    best_inc = inc_reg[BITS*INC_W+:INC_W];
    for (i = 0; i < BITS; i = i + 1) begin
      other_inc = inc_reg[i*INC_W+:INC_W];
      delta_reg[i*DELTA_W+:DELTA_W] <= {other_inc[INC_W-1], other_inc} - {best_inc[INC_W-1], best_inc};
    end
  end

  // Choose the metric of the other bit value
  // The list gives it where a candidate has that value, and the best
  // candidate's counter hypothesis gives it otherwise.
  localparam SUM_PED_W = DELTA_W + 1;
  localparam [PED_W-1:0] PED_MAX = {1'b0, {(PED_W - 1) {1'b1}}};
  localparam [PED_W-1:0] PED_MIN = {1'b1, {(PED_W - 1) {1'b0}}};

  wire [  FIRST_W*BITS-1:0] select_first;
  wire [         PED_W-1:0] best_ped;
  reg  [BITS*SUM_PED_W-1:0] counter_ped_reg;
  reg  [    BITS*PED_W-1:0] list_ped_reg;
  reg  [          BITS-1:0] has_reg;
  reg  [         PED_W-1:0] select_best_reg;

  assign select_first = first_pipe_reg[(FIRST_STAGES-1)*BITS*FIRST_W+:BITS*FIRST_W];
  assign best_ped = q20_sorted[PED_W-1:0];

  always @(posedge clk) begin : b_select
    integer i;
    reg [FIRST_W-1:0] first;
    reg [DELTA_W-1:0] delta;

    for (i = 0; i < BITS; i = i + 1) begin
      first = select_first[i*FIRST_W+:FIRST_W];
      delta = delta_reg[i*DELTA_W+:DELTA_W];
      counter_ped_reg[i*SUM_PED_W+:SUM_PED_W] <= {{(SUM_PED_W - PED_W) {best_ped[PED_W-1]}}, best_ped}
          + {delta[DELTA_W-1], delta};
      list_ped_reg[i*PED_W+:PED_W] <= q20_sorted[first[RANK_W-1:0]*PED_W+:PED_W];
      has_reg[i] <= first[FIRST_W-1];
    end
    select_best_reg <= best_ped;
  end

  reg [BITS*PED_W-1:0] other_ped_reg;
  reg [     PED_W-1:0] other_best_reg;

  always @(posedge clk) begin : b_other
    integer i;
    reg signed [SUM_PED_W-1:0] counter;

    for (i = 0; i < BITS; i = i + 1) begin
      counter = counter_ped_reg[i*SUM_PED_W+:SUM_PED_W];
      if (has_reg[i]) begin
        other_ped_reg[i*PED_W+:PED_W] <= list_ped_reg[i*PED_W+:PED_W];
      end else if (counter > $signed({{(SUM_PED_W - PED_W) {1'b0}}, PED_MAX})) begin
        other_ped_reg[i*PED_W+:PED_W] <= PED_MAX;
      end else if (counter < $signed({{(SUM_PED_W - PED_W) {1'b1}}, PED_MIN})) begin
        other_ped_reg[i*PED_W+:PED_W] <= PED_MIN;
      end else begin
        other_ped_reg[i*PED_W+:PED_W] <= counter[PED_W-1:0];
      end
    end
    other_best_reg <= select_best_reg;
  end

  // Form D = m(1) - m(0)
  localparam D_W = PED_W + 1;

  wire [  BEST_W-1:0] d_best;
  reg  [BITS*D_W-1:0] d_reg;

  assign d_best = best_at(S_D - 1);

  always @(posedge clk) begin : b_d
    integer i;
    reg [D_W-1:0] best_wide;
    reg [D_W-1:0] other_wide;

    best_wide = {other_best_reg[PED_W-1], other_best_reg};
    for (i = 0; i < BITS; i = i + 1) begin
      other_wide = {other_ped_reg[i*PED_W+PED_W-1], other_ped_reg[i*PED_W+:PED_W]};
      if (d_best[LEV_W+i]) begin
        d_reg[i*D_W+:D_W] <= best_wide - other_wide;
      end else begin
        d_reg[i*D_W+:D_W] <= other_wide - best_wide;
      end
    end
  end

  // Scale and round every LLR: sat8s(rnd(D * cm, cs))
  localparam SCALE_STAGE = S_D + 3;
  localparam SCALED_W = M_W + 1 + D_W;

  wire [CTL_W-1:0] scale_ctl;
  wire [CTL_W-1:0] round_ctl;
  wire [  G_W-1:0] scale_group;
  wire [  G_W-1:0] round_group;

  assign scale_ctl   = ctl_at(S_D);
  assign round_ctl   = ctl_at(SCALE_STAGE);
  assign scale_group = c_groups[scale_ctl[CTL_W-1]*G_W+:G_W];
  assign round_group = c_groups[round_ctl[CTL_W-1]*G_W+:G_W];

  genvar llr;

  generate
    for (llr = 0; llr < BITS; llr = llr + 1) begin : g_llr
      wire [SCALED_W-1:0] scaled;

      hmd_demap_mul #(
          .A_WIDTH(M_W + 1),
          .B_WIDTH(D_W),
          .CHUNKS (4)
      ) u_scale (
          .clk(clk),
          .a  ({1'b0, scale_group[`HMD_KB_G_CM_LSB+:M_W]}),
          .b  (d_reg[llr*D_W+:D_W]),
          .p  (scaled)
      );

      hmd_round_sat #(
          .IN_WIDTH   (SCALED_W),
          .SHIFT_WIDTH(CS_W + 1),
          .MAX_LEFT   (0),
          .OUT_WIDTH  (8),
          .OUT_SIGNED (1),
          .SYMMETRIC  (1)
      ) u_round (
          .clk      (clk),
          .value    (scaled),
          .shift    ({1'b0, round_group[`HMD_KB_G_CS_LSB+:CS_W]}),
          .result   (llr_bytes[8*llr+:8]),
          .saturated(llr_saturated[llr])
      );
    end
  endgenerate

  wire unused_inputs;
  assign unused_inputs = ^{
    q0_levels,
    scale_ctl,
    round_ctl,
    pick_best,
    q0_const,
    slice_const,
    pick_const,
    q8_const,
    weight_const,
    scale_group,
    round_group,
    best_pipe_reg,
    ctl_pipe_reg,
    squares,
    md_products,
    mv_products,
    term_a_reg,
    term_b_reg,
    c_groups
  };

endmodule
