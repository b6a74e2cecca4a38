// Cholesky factorization datapath

`include "hmd_defs.vh"

module hmd_chol_fact #(
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter SLOTS = NUM_LAYERS / 2,
    parameter UPPER = NUM_LAYERS * (NUM_LAYERS + 1) / 2,
    parameter A_WORD_W = 2 * `HMD_CHOL_W,
    parameter WORD_W = 2 * `HMD_WORK_W,
    parameter ARR_SLOTS = `HMD_MAX_LAYERS / 2,
    parameter ARR_SUM_W = ARR_SLOTS * 2 * WORD_W,
    parameter ROW_INDEX_W = 4,
    parameter GEN_W = 4,
    parameter KB_ROWS = (NUM_LAYERS < `HMD_KB_MAX_LAYERS) ? NUM_LAYERS : `HMD_KB_MAX_LAYERS
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  flush,
    // Group start
    input  wire                                  take,
    input  wire [            UPPER*A_WORD_W-1:0] take_a,
    input  wire                                  take_kbest,
    input  wire [                     GEN_W-1:0] gen,
    input  wire [           `HMD_D_LAYERS_W-1:0] layers,
    // Pivot requests
    output wire                                  chol_req_valid,
    input  wire                                  chol_req_ready,
    output wire [             `HMD_RCP_IN_W-1:0] chol_req_value,
    output wire [            `HMD_RCP_TAG_W-1:0] chol_req_tag,
    input  wire                                  chol_rsp_valid,
    input  wire [            `HMD_RCP_TAG_W-1:0] rsp_tag,
    input  wire [            `HMD_RCP_EXP_W-1:0] rsp_exp,
    input  wire [           `HMD_RCP_MANT_W-1:0] rsp_isqrt,
    // Partial-sum ops on the matrix array
    input  wire                                  read_clear,
    input  wire                                  kb_read_clear,
    output wire                                  reads_pending,
    output wire                                  fact_read,
    output wire [               ROW_INDEX_W-1:0] fact_col,
    output wire [               ROW_INDEX_W-1:0] fact_layer,
    output wire                                  fact_pass,
    input  wire [                 ARR_SUM_W-1:0] arr_res_sum,
    // Column writes to the L store
    output wire                                  lcol_we,
    output wire [               ROW_INDEX_W-1:0] lcol_col,
    output wire                                  lcol_pass,
    output wire [                     SLOTS-1:0] lcol_mask,
    output wire [            SLOTS*A_WORD_W-1:0] lcol_data,
    // Pivot results
    output wire [NUM_LAYERS*`HMD_RCP_MANT_W-1:0] ms_vec,
    output wire [ NUM_LAYERS*`HMD_RCP_EXP_W-1:0] k_vec,
    output wire [                NUM_LAYERS-1:0] ms_valid,
    output wire                                  near_singular,
    // Sorted order of a K-best group and its clamped pivots, by position
    output wire [       KB_ROWS*ROW_INDEX_W-1:0] perm_vec,
    output wire [     KB_ROWS*`HMD_RCP_IN_W-1:0] pivot_vec
);

  localparam C_W = `HMD_CHOL_W;
  localparam X_W = `HMD_WORK_W;
  localparam MANT_W = `HMD_RCP_MANT_W;
  localparam EXP_W = `HMD_RCP_EXP_W;
  localparam IN_W = `HMD_RCP_IN_W;
  localparam ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;
  localparam SUM_W = 48;
  localparam PART_W = 42;
  localparam SQUARE_W = 2 * C_W;
  localparam CM_W = C_W + X_W + 2;
  localparam X_SUM_W = CM_W + 1;
  localparam AR_SHIFT = 12;
  localparam READ_LAT = `HMD_ARR_LAT + 2;
  localparam LAYERS_W = `HMD_D_LAYERS_W;
  localparam [LAYERS_W-1:0] SLOTS_COUNT = SLOTS[LAYERS_W-1:0];
  localparam [LAYERS_W-1:0] ONE_LAYER = 1;
  localparam [LAYERS_W-1:0] FIRST_READ_COL = 1;
  localparam [ROW_INDEX_W-1:0] COL_STEP = 1;
  localparam [ROW_INDEX_W-1:0] PIVOT_ROW_OFFSET = 2;
  localparam TAKE_DELAY = 2;
  localparam FIRST_SHIFT = 4;
  localparam PIVOT_SHIFT = 16;
  localparam TAKE_PIVOT_ROW = 1;

  // Column events, counted in cycles from the accepted pivot result
  // The partial sums of the next column are in place eight cycles after a
  // pivot request, so the reciprocal unit must take at least that long to
  // answer. The bound checker asserts it.
  localparam EV_PASS1 = 1;
  localparam EV_PIVOT_L = 3;
  localparam EV_PIVOT_D = 4;
  localparam EV_OUT0 = 4;
  localparam EV_OUT1 = 5;
  localparam EV_SUM1 = 7;
  localparam EV_AR0 = 7;
  localparam EV_AR1 = 8;
  localparam EV_PIVOT_AR = 9;
  localparam EV_STAGES = 9;

  // A K-best column updates the open diagonals from its own L column and
  // compares them once the last pass is in
  localparam EV_KB_COMPARE = 8;

  localparam [AR_SHIFT-1:0] AR_BIAS = 'h800;

  localparam [PART_W-1:0] PIVOT_MAX = {{(PART_W - IN_W) {1'b0}}, {IN_W{1'b1}}};
  localparam TH_W = C_W + `HMD_PIVOT_REL_SHIFT;
  localparam PIVOT_MIN_W = 33;
  localparam [PIVOT_MIN_W-1:0] PIVOT_MIN_WIDE = `HMD_PIVOT_MIN;
  localparam [TH_W-1:0] PIVOT_MIN = PIVOT_MIN_WIDE[TH_W-1:0];

  genvar lane;
  genvar row;

  function integer diagonal_index;
    input integer i;
    begin
      diagonal_index = i * NUM_LAYERS - i * (i - 1) / 2;
    end
  endfunction

  // Pivot threshold max(2^21, A[j][j] * 2^6), F=32
  function [TH_W-1:0] threshold;
    input [C_W-1:0] diagonal;
    begin
      threshold = (diagonal[C_W-1] || ({diagonal, {`HMD_PIVOT_REL_SHIFT{1'b0}}} < PIVOT_MIN))
          ? PIVOT_MIN : {diagonal, {`HMD_PIVOT_REL_SHIFT{1'b0}}};
    end
  endfunction

  // Row 0 of A, conjugated and scaled to ar at F=20
  function [2*X_W-1:0] first_ar;
    input [A_WORD_W-1:0] entry;
    reg signed [X_W-1:0] first_re;
    reg signed [X_W-1:0] first_im;
    begin
      first_re = {{(X_W - C_W - FIRST_SHIFT) {entry[C_W-1]}}, entry[C_W-1:0], {FIRST_SHIFT{1'b0}}};
      first_im = {
        {(X_W - C_W - FIRST_SHIFT) {entry[2*C_W-1]}}, entry[2*C_W-1:C_W], {FIRST_SHIFT{1'b0}}
      };
      first_ar = {-first_im, first_re};
    end
  endfunction

  // Mode of the group, taken with it
  reg kb_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      kb_reg <= 1'b0;
    end else if (take) begin
      kb_reg <= take_kbest;
    end
  end

  // K-best pivot choice, column reads and ar loads
  reg kb_read_reg;
  reg kb_second_reg;
  reg kb_ar_load_reg;
  reg kb_ar_pass_reg;
  reg kb_ar_last_reg;
  reg kb_ar_ready_reg;

  wire [NUM_LAYERS-1:0] kb_open;
  wire kb_issue;
  wire kb_pick;
  wire signed [PART_W-1:0] kb_pick_pivot;
  wire [TH_W-1:0] kb_pick_th;

  // Pivot sequence
  reg [ROW_INDEX_W-1:0] col_reg;
  reg [ROW_INDEX_W-1:0] work_col_reg;
  reg wait_reg;
  reg request_reg;
  reg [EV_STAGES-1:0] event_reg;
  reg [TAKE_DELAY:1] take_delay_reg;
  reg [NUM_LAYERS-1:0] ms_valid_reg;
  reg near_singular_reg;
  reg signed [PART_W-1:0] pivot_reg;
  reg pivot_low_reg;
  reg [TH_W-1:0] th_reg;
  reg [MANT_W-1:0] lane_ms_reg;
  reg [EXP_W-1:0] lane_k_reg;
  reg [MANT_W-1:0] lane_ms_copy_reg;
  reg [EXP_W-1:0] lane_k_copy_reg;

  wire accept;
  wire run;
  wire last_col;
  wire pivot_low;
  wire pivot_high;
  wire [ROW_INDEX_W-1:0] next_col;
  wire [ROW_INDEX_W-1:0] pivot_row;

  // Hold the pivot result
  // A result is taken only when the two reads that follow it meet no
  // backward op of the older group, and is held in a register until then.
  reg held_reg;
  reg [MANT_W-1:0] held_isqrt_reg;
  reg [EXP_W-1:0] held_exp_reg;

  wire hit;
  wire grant;
  wire [MANT_W-1:0] pivot_isqrt;
  wire [EXP_W-1:0] pivot_exp;

  assign last_col    = ({1'b0, col_reg} == layers - ONE_LAYER);
  assign hit         = wait_reg && !held_reg && chol_rsp_valid && (rsp_tag == {gen, col_reg});
  assign accept      = (hit || held_reg) && ((kb_reg ? kb_ar_ready_reg : read_clear) || last_col);
  assign run         = accept && !last_col;
  assign grant       = request_reg && chol_req_ready;
  assign pivot_isqrt = held_reg ? held_isqrt_reg : rsp_isqrt;
  assign pivot_exp   = held_reg ? held_exp_reg : rsp_exp;

  always @(posedge clk) begin
    if (!rst_n || flush || take) begin
      held_reg <= 1'b0;
    end else if (accept) begin
      held_reg <= 1'b0;
    end else if (hit) begin
      held_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (hit) begin
      held_isqrt_reg <= rsp_isqrt;
      held_exp_reg   <= rsp_exp;
    end
  end
  assign next_col = work_col_reg + COL_STEP;
  assign pivot_row = work_col_reg + PIVOT_ROW_OFFSET;

  // Clamp the pivot
  // The compare with the threshold is formed next to the pivot itself, so the
  // request path sees only a select.
  assign pivot_low = pivot_low_reg;
  assign pivot_high = (pivot_reg > $signed(PIVOT_MAX));

  assign chol_req_valid = request_reg;
  assign chol_req_value = pivot_low ? {{(IN_W - TH_W) {1'b0}}, th_reg}
      : (pivot_high ? PIVOT_MAX[IN_W-1:0] : pivot_reg[IN_W-1:0]);
  assign chol_req_tag = {gen, col_reg};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      col_reg           <= {ROW_INDEX_W{1'b0}};
      wait_reg          <= 1'b0;
      request_reg       <= 1'b0;
      event_reg         <= {EV_STAGES{1'b0}};
      take_delay_reg    <= {TAKE_DELAY{1'b0}};
      ms_valid_reg      <= {NUM_LAYERS{1'b0}};
      near_singular_reg <= 1'b0;
    end else begin
      event_reg      <= {event_reg[EV_STAGES-2:0], run};
      take_delay_reg <= {take_delay_reg[1], take};

      // Keep the request until the reciprocal port takes it
      if (take) begin
        col_reg           <= {ROW_INDEX_W{1'b0}};
        request_reg       <= !take_kbest;
        ms_valid_reg      <= {NUM_LAYERS{1'b0}};
        near_singular_reg <= 1'b0;
      end else begin
        request_reg <= (event_reg[EV_PIVOT_D-1] && !kb_reg) || kb_pick || (request_reg && !chol_req_ready);
      end

      if (grant) begin
        wait_reg <= 1'b1;
        if (pivot_low) begin
          near_singular_reg <= 1'b1;
        end
      end else if (accept) begin
        wait_reg <= 1'b0;
      end

      if (accept) begin
        ms_valid_reg[col_reg[ROW_W-1:0]] <= 1'b1;
        col_reg <= col_reg + COL_STEP;
      end
    end
  end

  always @(posedge clk) begin
    if (run) begin
      lane_ms_reg  <= pivot_isqrt;
      lane_k_reg   <= pivot_exp;
      work_col_reg <= col_reg;
    end

    // The upper lanes take a copy of ms, loaded on every accept, which
    // halves the fan-out of the register into the multipliers. An identical
    // copy would be merged by synthesis.
    if (accept) begin
      lane_ms_copy_reg <= pivot_isqrt;
      lane_k_copy_reg  <= pivot_exp;
    end
  end

  // Partial-sum ops
  // FACT(1) is requested right after the take and FACT(j+2) as column j is
  // written, so that the read sees the new column. The array returns -P for
  // every row of the pass, ten cycles after the request.
  reg [READ_LAT-1:0] fact_valid_reg;
  reg [READ_LAT-1:0] fact_pass_reg;

  wire [LAYERS_W-1:0] read_col;
  wire read_pass0;
  wire read_pass1;
  wire result_valid;
  wire result_pass;

  assign read_col = (take_delay_reg[1] || take_delay_reg[2]) ? FIRST_READ_COL : {1'b0, pivot_row};
  assign read_pass0 = (take_delay_reg[1] || event_reg[EV_OUT0-1]) && (read_col < layers) && (read_col < SLOTS_COUNT)
      && !kb_reg;
  assign read_pass1 = ((take_delay_reg[2] || event_reg[EV_OUT1-1]) && (read_col < layers) && (layers > SLOTS_COUNT)
      && !kb_reg) || kb_second_reg;

  assign fact_read = read_pass0 || read_pass1 || kb_issue;

  // Reads already due in the next cycles
  // A K-best read waits for two cycles free of backward ops, and holds off
  // a backward start while it waits.
  assign reads_pending = kb_reg ? (kb_read_reg || kb_second_reg)
      : (take_delay_reg[1] || (event_reg[EV_OUT0-1:0] != {EV_OUT0{1'b0}}));
  assign fact_col = kb_reg ? col_reg : read_col[ROW_INDEX_W-1:0];
  assign fact_pass = read_pass1;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fact_valid_reg <= {READ_LAT{1'b0}};
    end else begin
      fact_valid_reg <= {fact_valid_reg[READ_LAT-2:0], fact_read};
    end
  end

  always @(posedge clk) begin
    fact_pass_reg <= {fact_pass_reg[READ_LAT-2:0], read_pass1};
  end

  assign result_valid = fact_valid_reg[READ_LAT-1];
  assign result_pass  = fact_pass_reg[READ_LAT-1];

  // Column scaling
  // The lanes start one cycle after the accept, from registers, rows 0 to
  // SLOTS-1 first and the other rows a cycle later. The pivot lane computes
  // L[j+1][j] straight from the result, so the next pivot is not delayed.
  wire pass1_in;
  wire pass1_out;
  wire ar_event;
  wire sum_pass1;
  wire last_valid;

  wire [NUM_LAYERS*PART_W-1:0] part_re;
  wire [NUM_LAYERS*PART_W-1:0] part_im;
  wire [NUM_LAYERS*X_W-1:0] ar_re;
  wire [NUM_LAYERS*X_W-1:0] ar_im;
  wire [SLOTS*X_SUM_W-1:0] x_re;
  wire [SLOTS*X_SUM_W-1:0] x_im;

  reg ar_pass1_reg;
  reg [2*C_W-1:0] pivot_l_reg;

  assign pass1_in   = event_reg[EV_PASS1-1];
  assign pass1_out  = event_reg[EV_OUT1-1];
  assign sum_pass1  = event_reg[EV_SUM1-1];
  assign ar_event   = (event_reg[EV_AR0-1] || event_reg[EV_AR1-1]) && !kb_reg;
  assign last_valid = event_reg[EV_OUT0-1] || event_reg[EV_OUT1-1];

  always @(posedge clk) begin
    ar_pass1_reg <= sum_pass1;
  end

  generate
    for (lane = 0; lane < SLOTS; lane = lane + 1) begin : g_lane
      localparam integer HIGH_ID = SLOTS + lane;
      localparam [ROW_INDEX_W-1:0] LOW_ROW = lane;
      localparam [ROW_INDEX_W-1:0] HIGH_ROW = HIGH_ID[ROW_INDEX_W-1:0];
      localparam [ROW_W-1:0] LOW_INDEX = lane;
      localparam [ROW_W-1:0] HIGH_INDEX = HIGH_ID[ROW_W-1:0];

      wire signed [C_W-1:0] l_re;
      wire signed [C_W-1:0] l_im;
      wire signed [CM_W-1:0] p_re;
      wire signed [CM_W-1:0] p_im;
      wire [ROW_INDEX_W-1:0] out_row;
      wire [ROW_W-1:0] sum_row;
      wire [PART_W-1:0] sum_part_re;
      wire [PART_W-1:0] sum_part_im;

      reg [X_W-1:0] lane_re_reg;
      reg [X_W-1:0] lane_im_reg;
      reg signed [X_SUM_W-1:0] x_re_reg;
      reg signed [X_SUM_W-1:0] x_im_reg;

      // Pick the row of the pass
      always @(posedge clk) begin
        lane_re_reg <= pass1_in ? ar_re[(SLOTS+lane)*X_W+:X_W] : ar_re[lane*X_W+:X_W];
        lane_im_reg <= pass1_in ? ar_im[(SLOTS+lane)*X_W+:X_W] : ar_im[lane*X_W+:X_W];
      end

      hmd_chol_lscale u_scale (
          .clk (clk),
          .x_re(lane_re_reg),
          .x_im(lane_im_reg),
          .ms  ((lane < SLOTS / 2) ? lane_ms_reg : lane_ms_copy_reg),
          .k   ((lane < SLOTS / 2) ? lane_k_reg : lane_k_copy_reg),
          .l_re(l_re),
          .l_im(l_im)
      );

      // Column below the diagonal
      assign out_row = pass1_out ? HIGH_ROW : LOW_ROW;
      assign lcol_mask[lane] = kb_reg ? kb_open[out_row[ROW_W-1:0]] : (out_row > work_col_reg) && ({1'b0, out_row} < layers);
      assign lcol_data[lane*A_WORD_W+:A_WORD_W] = {l_im, l_re};

      // Last term, 2^11 - conj(L[j+1][j]) * L[i][j]
      hmd_chol_cmul #(
          .BIAS_W(AR_SHIFT)
      ) u_last (
          .clk (clk),
          .c_re(pivot_l_reg[C_W-1:0]),
          .c_im(pivot_l_reg[2*C_W-1:C_W]),
          .x_re({{(X_W - C_W) {l_re[C_W-1]}}, l_re}),
          .x_im({{(X_W - C_W) {l_im[C_W-1]}}, l_im}),
          .bias(last_valid ? AR_BIAS : {AR_SHIFT{1'b0}}),
          .p_re(p_re),
          .p_im(p_im)
      );

      // a[i][j+1] + 2^11
      assign sum_row = sum_pass1 ? HIGH_INDEX : LOW_INDEX;
      assign sum_part_re = part_re[sum_row*PART_W+:PART_W];
      assign sum_part_im = part_im[sum_row*PART_W+:PART_W];

      always @(posedge clk) begin
        x_re_reg <= {p_re[CM_W-1], p_re} + {{(X_SUM_W - PART_W) {sum_part_re[PART_W-1]}}, sum_part_re};
        x_im_reg <= {p_im[CM_W-1], p_im} + {{(X_SUM_W - PART_W) {sum_part_im[PART_W-1]}}, sum_part_im};
      end

      assign x_re[lane*X_SUM_W+:X_SUM_W] = x_re_reg;
      assign x_im[lane*X_SUM_W+:X_SUM_W] = x_im_reg;
    end
  endgenerate

  // ar of every row at the take, from row 0 of A
  wire [NUM_LAYERS*2*X_W-1:0] take_ar;

  generate
    for (row = 0; row < NUM_LAYERS; row = row + 1) begin : g_take_ar
      assign take_ar[row*2*X_W+:2*X_W] = first_ar(take_a[row*A_WORD_W+:A_WORD_W]);
    end
  endgenerate

  // Per-row partial sums and ar values
  hmd_chol_rows #(
      .NUM_LAYERS (NUM_LAYERS),
      .SUM_W      (SUM_W),
      .PART_W     (PART_W),
      .AR_SHIFT   (AR_SHIFT),
      .ROW_INDEX_W(ROW_INDEX_W)
  ) u_rows (
      .clk         (clk),
      .take        (take),
      .take_ar     (take_ar),
      .result_valid(result_valid),
      .result_pass (result_pass),
      .result_sum  (arr_res_sum[SLOTS*2*WORD_W-1:0]),
      .ar_event    (ar_event),
      .ar_pass     (ar_pass1_reg),
      .next_col    (next_col),
      .x_re        (x_re),
      .x_im        (x_im),
      .kb_load     (kb_ar_load_reg),
      .kb_pass     (kb_ar_pass_reg),
      .part_re     (part_re),
      .part_im     (part_im),
      .ar_re       (ar_re),
      .ar_im       (ar_im)
  );

  // Pivot lane
  reg signed [X_W-1:0] pivot_ar_re_reg;
  reg signed [X_W-1:0] pivot_ar_im_reg;

  wire signed [C_W-1:0] pivot_l_re;
  wire signed [C_W-1:0] pivot_l_im;

  always @(posedge clk) begin
    if (take) begin
      pivot_ar_re_reg <= take_ar[TAKE_PIVOT_ROW*2*X_W+:X_W];
      pivot_ar_im_reg <= take_ar[TAKE_PIVOT_ROW*2*X_W+X_W+:X_W];
    end else if (event_reg[EV_PIVOT_AR-1]) begin
      pivot_ar_re_reg <= ar_re[pivot_row[ROW_W-1:0]*X_W+:X_W];
      pivot_ar_im_reg <= ar_im[pivot_row[ROW_W-1:0]*X_W+:X_W];
    end
  end

  hmd_chol_lscale u_pivot_scale (
      .clk (clk),
      .x_re(pivot_ar_re_reg),
      .x_im(pivot_ar_im_reg),
      .ms  (pivot_isqrt),
      .k   (pivot_exp),
      .l_re(pivot_l_re),
      .l_im(pivot_l_im)
  );

  // L[j+1][j] is held for both passes of the last-term lanes
  always @(posedge clk) begin
    if (event_reg[EV_PIVOT_L-1]) begin
      pivot_l_reg <= {pivot_l_im, pivot_l_re};
    end
  end

  // Thresholds of every column, taken from the diagonal of A
  wire [NUM_LAYERS*TH_W-1:0] th_vec;

  generate
    for (row = 0; row < NUM_LAYERS; row = row + 1) begin : g_threshold
      wire [TH_W-1:0] value;

      reg  [TH_W-1:0] value_reg;

      // Called from a continuous assignment only, because its arguments are
      // static and a clocked call would turn them into registers
      assign value = threshold(take_a[diagonal_index(row)*A_WORD_W+:C_W]);

      always @(posedge clk) begin
        if (take) begin
          value_reg <= value;
        end
      end

      assign th_vec[row*TH_W+:TH_W] = value_reg;
    end
  endgenerate

  // Next pivot d[j+1] = P[j+1] - |L[j+1][j]|^2 and its compare with th[j+1]
  reg signed [PART_W-1:0] pivot_part_reg;
  reg signed [SQUARE_W-1:0] square_re_reg;
  reg signed [SQUARE_W-1:0] square_im_reg;

  wire signed [PART_W-1:0] take_pivot;
  wire [TH_W-1:0] take_th;
  wire signed [PART_W:0] margin;

  assign take_pivot = {
    {(PART_W - C_W - PIVOT_SHIFT) {take_a[C_W-1]}}, take_a[C_W-1:0], {PIVOT_SHIFT{1'b0}}
  };
  assign take_th = threshold(take_a[C_W-1:0]);
  assign margin = {pivot_part_reg[PART_W-1], pivot_part_reg}
      - {{(PART_W - SQUARE_W + 1) {1'b0}}, square_re_reg}
      - {{(PART_W - SQUARE_W + 1) {1'b0}}, square_im_reg}
      - {{(PART_W - TH_W + 1) {1'b0}}, th_reg};

  always @(posedge clk) begin
    if (event_reg[EV_PIVOT_L-1]) begin
      pivot_part_reg <= part_re[next_col[ROW_W-1:0]*PART_W+:PART_W];
    end

    square_re_reg <= pivot_l_re * pivot_l_re;
    square_im_reg <= pivot_l_im * pivot_l_im;

    if (take) begin
      pivot_reg     <= take_pivot;
      pivot_low_reg <= (take_pivot < $signed({{(PART_W - TH_W) {1'b0}}, take_th}));
      th_reg        <= take_th;
    end else if (kb_pick) begin
      pivot_reg     <= kb_pick_pivot;
      pivot_low_reg <= (kb_pick_pivot < $signed({{(PART_W - TH_W) {1'b0}}, kb_pick_th}));
      th_reg        <= kb_pick_th;
    end else if (kb_reg) begin
      pivot_reg <= pivot_reg;
    end else if (event_reg[EV_PIVOT_D-1]) begin
      pivot_reg <= pivot_part_reg - {{(PART_W - SQUARE_W) {1'b0}}, square_re_reg}
          - {{(PART_W - SQUARE_W) {1'b0}}, square_im_reg};
      pivot_low_reg <= margin[PART_W];
    end else if (event_reg[EV_PIVOT_L-1]) begin
      th_reg <= th_vec[next_col[ROW_W-1:0]*TH_W+:TH_W];
    end
  end

  // K-best pivot choice
  wire kb_compare;

  assign kb_compare = kb_reg && (take_delay_reg[1] || event_reg[EV_KB_COMPARE-1]);

  hmd_chol_sort #(
      .NUM_LAYERS (NUM_LAYERS),
      .ROW_INDEX_W(ROW_INDEX_W),
      .PART_W     (PART_W),
      .TH_W       (TH_W)
  ) u_sort (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .take      (take),
      .take_a    (take_a),
      .kbest     (kb_reg),
      .layers    (layers),
      .th_vec    (th_vec[KB_ROWS*TH_W-1:0]),
      .lcol_we   (lcol_we),
      .lcol_pass (lcol_pass),
      .lcol_data (lcol_data),
      .compare   (kb_compare),
      .col       (col_reg),
      .open      (kb_open),
      .pick      (kb_pick),
      .pick_pivot(kb_pick_pivot),
      .pick_th   (kb_pick_th),
      .read_layer(fact_layer),
      .perm_vec  (perm_vec)
  );

  // Column reads of a K-best group, every term at once, after its pivot
  // layer is chosen
  assign kb_issue = kb_read_reg && kb_read_clear;

  always @(posedge clk) begin
    if (!rst_n || flush || take) begin
      kb_read_reg     <= 1'b0;
      kb_second_reg   <= 1'b0;
      kb_ar_load_reg  <= 1'b0;
      kb_ar_last_reg  <= 1'b0;
      kb_ar_ready_reg <= 1'b0;
    end else begin
      kb_second_reg  <= kb_issue && (layers > SLOTS_COUNT);
      kb_ar_load_reg <= result_valid && kb_reg;
      kb_ar_last_reg <= result_valid && kb_reg && (result_pass || (layers <= SLOTS_COUNT));

      if (kb_pick) begin
        kb_read_reg <= !last_col;
      end else if (kb_issue) begin
        kb_read_reg <= 1'b0;
      end

      if (accept) begin
        kb_ar_ready_reg <= 1'b0;
      end else if (kb_ar_last_reg) begin
        kb_ar_ready_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    kb_ar_pass_reg <= result_pass;
  end

  // Clamped pivot of each position
  generate
    for (row = 0; row < KB_ROWS; row = row + 1) begin : g_kb_position
      reg [IN_W-1:0] pivot_value_reg;

      always @(posedge clk) begin
        if (grant && kb_reg && (col_reg == row)) begin
          pivot_value_reg <= chol_req_value;
        end
      end

      assign pivot_vec[row*IN_W+:IN_W] = pivot_value_reg;
    end
  endgenerate

  assign lcol_we   = last_valid;
  assign lcol_col  = work_col_reg;
  assign lcol_pass = pass1_out;

  // Pivot results
  generate
    for (row = 0; row < NUM_LAYERS; row = row + 1) begin : g_result
      reg [MANT_W-1:0] ms_reg;
      reg [ EXP_W-1:0] k_reg;

      always @(posedge clk) begin
        if (accept && (col_reg == row)) begin
          ms_reg <= pivot_isqrt;
          k_reg  <= pivot_exp;
        end
      end

      assign ms_vec[row*MANT_W+:MANT_W] = ms_reg;
      assign k_vec[row*EXP_W+:EXP_W]    = k_reg;
    end
  endgenerate

  assign ms_valid      = ms_valid_reg;
  assign near_singular = near_singular_reg;

  // Array lanes beyond SLOTS
  generate
    if (SLOTS < 8) begin : g_narrow
      wire unused_lanes;

      assign unused_lanes = &{1'b0, arr_res_sum[ARR_SUM_W-1:SLOTS*2*WORD_W]};
    end
  endgenerate

endmodule
