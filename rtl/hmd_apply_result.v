// Apply array steps and results

`include "hmd_defs.vh"

module hmd_apply_result #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    parameter CTL_STAGES = 5,
    parameter RESULT_DELAY = 7,
    // Derived, leave at default
    parameter SAT_W = $clog2(2 * `HMD_LANES + 1),
    parameter BLOCK_W = $clog2(`HMD_MAX_BLOCKS),
    parameter PASS_W = 3,
    parameter LEN_W = 4,
    parameter BYTES_W = 8
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         s_load,
    input  wire                                         s_load_entry,
    input  wire [                       `HMD_REC_W-1:0] s_load_rec,
    input  wire [                 NUM_LAYERS*LEN_W-1:0] s_load_len,
    input  wire [                          BYTES_W-1:0] s_load_bytes,
    input  wire [        `HMD_MAX_ANT*`HMD_SHIFT_W-1:0] s_shift_vec,
    input  wire [        `HMD_MAX_LAYERS*`HMD_JR_W-1:0] s_jr_vec,
    input  wire                                         step_valid,
    input  wire                                         step_first,
    input  wire                                         step_done,
    input  wire                                         step_tx,
    input  wire                                         step_pass,
    input  wire                                         step_filter,
    input  wire [                           PASS_W-1:0] step_count,
    input  wire [                          BLOCK_W-1:0] step_block,
    input  wire                                         step_elem_last,
    input  wire                                         step_entry,
    input  wire [                  `HMD_U_SYMBOL_W-1:0] step_symbol,
    input  wire                                         step_group_last,
    input  wire                                         step_job_last,
    input  wire                                         step_kbest,
    input  wire [                      `HMD_BEAT_W-1:0] step_data,
    input  wire                                         step_hold,
    input  wire [NUM_LAYERS*`HMD_LANES*2*`HMD_IQ_W-1:0] s_coef,
    output wire                                         m_ret_valid,
    output wire                                         m_ret_final,
    output wire [                           PASS_W-1:0] m_ret_pass,
    output wire                                         m_ret_entry,
    output wire [                   `HMD_APP_TAG_W-1:0] m_ret_tag,
    output wire [                      `HMD_BEAT_W-1:0] m_ret_data,
    output wire [                                  1:0] m_loop_done,
    output wire                                         m_grp_load,
    output wire                                         m_grp_entry,
    output wire [                       `HMD_REC_W-1:0] m_grp_rec,
    output wire [                 NUM_LAYERS*LEN_W-1:0] m_grp_len,
    output wire [                          BYTES_W-1:0] m_grp_bytes,
    output wire                                         m_xa_valid,
    output wire                                         m_xa_tx,
    output wire                                         m_xa_kbest,
    output wire [                      `HMD_BEAT_W-1:0] m_xa_data,
    output wire [                            SAT_W-1:0] m_xa_sat,
    output wire                                         m_xa_entry,
    output wire [                  `HMD_U_SYMBOL_W-1:0] m_xa_symbol,
    output wire                                         m_xa_elem_last,
    output wire                                         m_xa_group_last,
    output wire                                         m_xa_job_last
);

  localparam LANES = `HMD_LANES;
  localparam IQ_W = `HMD_IQ_W;
  localparam SHIFT_W = `HMD_SHIFT_W;
  localparam SYMBOL_W = `HMD_U_SYMBOL_W;
  localparam LAYERS_W = `HMD_D_LAYERS_W;
  localparam ITER_W = `HMD_R_ITER_W;
  localparam SLOTS = 2;

  // Control word of one array step
  localparam C_JOB_LAST = 0;
  localparam C_GROUP_LAST = 1;
  localparam C_SYMBOL = 2;
  localparam C_ENTRY = C_SYMBOL + SYMBOL_W;
  localparam C_BLOCK = C_ENTRY + 1;
  localparam C_ELEM_LAST = C_BLOCK + BLOCK_W;
  localparam C_TX = C_ELEM_LAST + 1;
  localparam C_DONE = C_TX + 1;
  localparam C_FIRST = C_DONE + 1;
  localparam C_PASS = C_FIRST + 1;
  localparam C_FILTER = C_PASS + 1;
  localparam C_STEP = C_FILTER + 1;
  localparam C_KBEST = C_STEP + PASS_W;
  localparam CTL_W = C_KBEST + 1;

  // Element fields that travel with a Jacobi element through its passes
  localparam T_JOB_LAST = 0;
  localparam T_GROUP_LAST = 1;
  localparam T_SYMBOL = 2;
  localparam T_ELEM_LAST = T_SYMBOL + SYMBOL_W;
  localparam T_TX = T_ELEM_LAST + 1;
  localparam TAG_W = `HMD_APP_TAG_W;

  // Register the beat
  // The coefficients of the step's block arrive one cycle after the read,
  // together with the beat or pass vector that the array rows register. The
  // rows load in every cycle but those of a downlink step after the first,
  // which reuse the beat, so that no issue decision reaches their enables.
  reg                         load_reg;
  reg                         load_entry_reg;
  reg  [      `HMD_REC_W-1:0] load_rec_reg;
  reg  [NUM_LAYERS*LEN_W-1:0] load_len_reg;
  reg  [         BYTES_W-1:0] load_bytes_reg;
  wire [           CTL_W-1:0] ctl_issue;
  reg  [CTL_STAGES*CTL_W-1:0] ctl_pipe_reg;
  reg  [      CTL_STAGES-1:0] valid_pipe_reg;

  assign ctl_issue[C_FIRST] = step_first;
  assign ctl_issue[C_DONE] = step_done;
  assign ctl_issue[C_TX] = step_tx;
  assign ctl_issue[C_PASS] = step_pass;
  assign ctl_issue[C_FILTER] = step_filter;
  assign ctl_issue[C_STEP+:PASS_W] = step_count;
  assign ctl_issue[C_BLOCK+:BLOCK_W] = step_block;
  assign ctl_issue[C_ELEM_LAST] = step_elem_last;
  assign ctl_issue[C_ENTRY] = step_entry;
  assign ctl_issue[C_SYMBOL+:SYMBOL_W] = step_symbol;
  assign ctl_issue[C_GROUP_LAST] = step_group_last;
  assign ctl_issue[C_JOB_LAST] = step_job_last;
  assign ctl_issue[C_KBEST] = step_kbest;

  always @(posedge clk) begin
    ctl_pipe_reg <= {ctl_pipe_reg[(CTL_STAGES-1)*CTL_W-1:0], ctl_issue};
    if (s_load) begin
      load_entry_reg <= s_load_entry;
      load_rec_reg   <= s_load_rec;
      load_len_reg   <= s_load_len;
      load_bytes_reg <= s_load_bytes;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      load_reg       <= 1'b0;
      valid_pipe_reg <= {CTL_STAGES{1'b0}};
    end else begin
      load_reg       <= s_load;
      valid_pipe_reg <= {valid_pipe_reg[CTL_STAGES-2:0], step_valid};
    end
  end

  // Keep the shifts of both slots
  // An uplink slot uses the first NUM_LAYERS entries and, in Jacobi mode,
  // the R rows from entry 16, a downlink slot one entry per antenna.
  localparam R_ROW = `HMD_JAC_R_SHIFT_ROW;
  localparam TABLE_ENTRIES = (NUM_ANT > R_ROW + NUM_LAYERS) ? NUM_ANT : R_ROW + NUM_LAYERS;
  localparam TABLE_W = TABLE_ENTRIES * SHIFT_W;

  reg [SLOTS*TABLE_W-1:0] shift_table_reg;

  always @(posedge clk) begin
    if (load_reg) begin
      shift_table_reg[load_entry_reg*TABLE_W+:TABLE_W] <= s_shift_vec[TABLE_W-1:0];
    end
  end

  assign m_grp_load  = load_reg;
  assign m_grp_entry = load_entry_reg;
  assign m_grp_rec   = load_rec_reg;
  assign m_grp_len   = load_len_reg;
  assign m_grp_bytes = load_bytes_reg;

  // Follow the step to the array's sums
  wire [  CTL_W-1:0] ctl_sum;
  wire               valid_sum;
  wire               tx_sum;
  wire               first_sum;
  wire               pass_sum;
  wire               entry_sum;
  wire [BLOCK_W-1:0] block_sum;

  assign ctl_sum   = ctl_pipe_reg[(CTL_STAGES-1)*CTL_W+:CTL_W];
  assign valid_sum = valid_pipe_reg[CTL_STAGES-1];
  assign tx_sum    = ctl_sum[C_TX];
  assign first_sum = ctl_sum[C_FIRST];
  assign pass_sum  = ctl_sum[C_PASS];
  assign entry_sum = ctl_sum[C_ENTRY];
  assign block_sum = ctl_sum[C_BLOCK+:BLOCK_W];

  // Select the shifts of the step
  wire [NUM_LAYERS*SHIFT_W-1:0] row_shifts;
  wire [     LANES*SHIFT_W-1:0] antenna_shifts;
  wire [           TABLE_W-1:0] sum_table;

  assign sum_table = shift_table_reg[entry_sum*TABLE_W+:TABLE_W];
  assign row_shifts     = pass_sum ? sum_table[R_ROW*SHIFT_W+:NUM_LAYERS*SHIFT_W]
                                   : sum_table[NUM_LAYERS*SHIFT_W-1:0];
  assign antenna_shifts = sum_table[block_sum*LANES*SHIFT_W+:LANES*SHIFT_W];

  // Multiply, sum and round
  wire [    2*LANES-1:0] saturated;
  wire [`HMD_BEAT_W-1:0] results;

  hmd_apply_array #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_array (
      .clk           (clk),
      .coef          (s_coef),
      .samples_next  (step_data),
      .samples_hold  (step_hold),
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
  reg             done_reg;
  reg             res_valid_reg;
  reg [CTL_W-1:0] ctl_done_reg;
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
  reg [SAT_W-1:0] saturated_count;

  always @(*) begin : b_saturated
    integer i;

    saturated_count = {SAT_W{1'b0}};
    for (i = 0; i < 2 * LANES; i = i + 1) begin
      saturated_count = saturated_count + {{(SAT_W - 1) {1'b0}}, saturated[i]};
    end
  end

  // Update Jacobi elements
  // Exact and downlink results go straight to the demapper. The pacing
  // above keeps them apart from the Jacobi results, which leave the update
  // four cycles later.
  wire [      TAG_W-1:0] res_tag;
  wire [      TAG_W-1:0] jacobi_tag;
  wire [`HMD_BEAT_W-1:0] jacobi_data;
  wire                   jacobi_entry;
  wire                   jacobi_valid;
  wire                   res_jacobi;

  assign res_jacobi = ctl_res_reg[C_PASS] || ctl_res_reg[C_FILTER];
  assign res_tag = {
    ctl_res_reg[C_TX],
    ctl_res_reg[C_ELEM_LAST],
    ctl_res_reg[C_SYMBOL+:SYMBOL_W],
    ctl_res_reg[C_GROUP_LAST],
    ctl_res_reg[C_JOB_LAST]
  };

  hmd_jacobi #(
      .NUM_LAYERS  (NUM_LAYERS),
      .TAG_W       (TAG_W),
      .RESULT_DELAY(RESULT_DELAY),
      .PASS_W      (PASS_W)
  ) u_jacobi (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_load       (load_reg),
      .s_load_entry (load_entry_reg),
      .s_load_iter  (load_rec_reg[`HMD_R_ITER_LSB+:ITER_W]),
      .s_load_weight(load_rec_reg[`HMD_R_JW_LSB+:`HMD_R_JW_W]),
      .s_load_layers(load_rec_reg[`HMD_R_LAYERS_LSB+:LAYERS_W]),
      .s_load_jr    (s_jr_vec[NUM_LAYERS*`HMD_JR_W-1:0]),
      .s_res_valid  (res_valid_reg && res_jacobi),
      .s_res_filter (ctl_res_reg[C_FILTER]),
      .s_res_pass   (ctl_res_reg[C_STEP+:PASS_W]),
      .s_res_entry  (ctl_res_reg[C_ENTRY]),
      .s_res_tag    (res_tag),
      .s_res_data   (results[NUM_LAYERS*2*IQ_W-1:0]),
      .m_ret_valid  (m_ret_valid),
      .m_ret_final  (m_ret_final),
      .m_ret_pass   (m_ret_pass),
      .m_ret_entry  (m_ret_entry),
      .m_ret_tag    (m_ret_tag),
      .m_ret_data   (m_ret_data),
      .m_xa_valid   (jacobi_valid),
      .m_xa_entry   (jacobi_entry),
      .m_xa_tag     (jacobi_tag),
      .m_xa_data    (jacobi_data)
  );

  // Merge the results and register them for the demapper
  // The Jacobi output flag selects all 512 result bits, and its buffer tree
  // leaves too little of the cycle for the route to the demapper, so the
  // merged results are registered here.
  wire                   xa_valid;
  reg                    xa_valid_reg;
  reg                    xa_entry_reg;
  reg  [      TAG_W-1:0] xa_tag_reg;
  reg  [`HMD_BEAT_W-1:0] xa_data_reg;
  reg  [      SAT_W-1:0] xa_sat_reg;
  reg                    xa_kbest_reg;

  assign xa_valid    = jacobi_valid || (res_valid_reg && !res_jacobi);
  assign m_loop_done = {jacobi_valid && jacobi_entry, jacobi_valid && !jacobi_entry};

  always @(posedge clk) begin
    if (!rst_n) begin
      xa_valid_reg <= 1'b0;
    end else begin
      xa_valid_reg <= xa_valid;
    end
  end

  always @(posedge clk) begin
    xa_entry_reg <= jacobi_valid ? jacobi_entry : ctl_res_reg[C_ENTRY];
    xa_tag_reg   <= jacobi_valid ? jacobi_tag : res_tag;
    xa_data_reg  <= jacobi_valid ? jacobi_data : results;
    xa_sat_reg   <= (!jacobi_valid && ctl_res_reg[C_TX]) ? saturated_count : {SAT_W{1'b0}};
    xa_kbest_reg <= !jacobi_valid && ctl_res_reg[C_KBEST];
  end

  assign m_xa_valid      = xa_valid_reg;
  assign m_xa_data       = xa_data_reg;
  assign m_xa_sat        = xa_sat_reg;
  assign m_xa_tx         = xa_tag_reg[T_TX];
  assign m_xa_kbest      = xa_kbest_reg;
  assign m_xa_entry      = xa_entry_reg;
  assign m_xa_symbol     = xa_tag_reg[T_SYMBOL+:SYMBOL_W];
  assign m_xa_elem_last  = xa_tag_reg[T_ELEM_LAST];
  assign m_xa_group_last = xa_tag_reg[T_GROUP_LAST];
  assign m_xa_job_last   = xa_tag_reg[T_JOB_LAST];

  wire unused_inputs;
  assign unused_inputs = ^{s_shift_vec, s_jr_vec, ctl_res_reg, load_rec_reg};

endmodule
