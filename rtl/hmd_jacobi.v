// Jacobi element updates

`include "hmd_defs.vh"

module hmd_jacobi #(
    parameter NUM_LAYERS = 16,
    parameter TAG_W = 8,
    parameter RESULT_DELAY = 9,
    // Derived, leave at default
    parameter PASS_W = 3
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              s_load,
    input  wire                              s_load_entry,
    input  wire [         `HMD_R_ITER_W-1:0] s_load_iter,
    input  wire [           `HMD_R_JW_W-1:0] s_load_weight,
    input  wire [       `HMD_D_LAYERS_W-1:0] s_load_layers,
    input  wire [  NUM_LAYERS*`HMD_JR_W-1:0] s_load_jr,
    input  wire                              s_res_valid,
    input  wire                              s_res_filter,
    input  wire [                PASS_W-1:0] s_res_pass,
    input  wire                              s_res_entry,
    input  wire [                 TAG_W-1:0] s_res_tag,
    input  wire [NUM_LAYERS*2*`HMD_IQ_W-1:0] s_res_data,
    output wire                              m_ret_valid,
    output wire                              m_ret_final,
    output wire [                PASS_W-1:0] m_ret_pass,
    output wire                              m_ret_entry,
    output wire [                 TAG_W-1:0] m_ret_tag,
    output wire [           `HMD_BEAT_W-1:0] m_ret_data,
    output wire                              m_xa_valid,
    output wire                              m_xa_entry,
    output wire [                 TAG_W-1:0] m_xa_tag,
    output wire [           `HMD_BEAT_W-1:0] m_xa_data
);

  localparam LANES = `HMD_LANES;
  localparam IQ_W = `HMD_IQ_W;
  localparam JR_W = `HMD_JR_W;
  localparam JW_W = `HMD_R_JW_W;
  localparam ITER_W = `HMD_R_ITER_W;
  localparam A_W = IQ_W + 2;
  localparam B_W = JR_W;
  localparam P_W = A_W + B_W;
  localparam B_LOW_W = B_W / 2;
  localparam B_HIGH_W = B_W - B_LOW_W;
  localparam PART_W = A_W + B_HIGH_W + 1;
  localparam VEC_W = NUM_LAYERS * 2 * IQ_W;
  localparam GAP_W = IQ_W + 1;
  localparam GAP_VEC_W = NUM_LAYERS * 2 * GAP_W;
  localparam LAYERS_W = `HMD_D_LAYERS_W;
  localparam RING_DEPTH = 16;
  localparam TIME_W = $clog2(RING_DEPTH);
  localparam [PASS_W-1:0] PASS_ONE = 1;

  // Read the ring one cycle ahead of the array result
  localparam integer RING_LAG_VALUE = RESULT_DELAY - 1;
  localparam [TIME_W-1:0] RING_LAG = RING_LAG_VALUE[TIME_W-1:0];

  localparam signed [P_W:0] FILTER_HALF = 1 <<< 21;
  localparam signed [P_W:0] STEP_HALF = 1 <<< 14;
  localparam signed [P_W:0] CLAMP_HIGH = 32767;
  localparam signed [P_W:0] CLAMP_LOW = -32768;

  genvar lane;
  genvar part;

  function automatic [IQ_W-1:0] clamp16;
    input signed [P_W:0] value;
    begin
      if (value > CLAMP_HIGH) begin
        clamp16 = 16'h7FFF;
      end else if (value < CLAMP_LOW) begin
        clamp16 = 16'h8000;
      end else begin
        clamp16 = value[IQ_W-1:0];
      end
    end
  endfunction

  // Keep the constants of both slots
  reg [2*NUM_LAYERS*JR_W-1:0] mr_table_reg;
  reg [         2*ITER_W-1:0] iter_table_reg;
  reg [           2*JW_W-1:0] weight_table_reg;
  reg [       2*LAYERS_W-1:0] layers_table_reg;

  always @(posedge clk) begin
    if (s_load) begin
      mr_table_reg[s_load_entry*NUM_LAYERS*JR_W+:NUM_LAYERS*JR_W] <= s_load_jr;
      iter_table_reg[s_load_entry*ITER_W+:ITER_W] <= s_load_iter;
      weight_table_reg[s_load_entry*JW_W+:JW_W] <= s_load_weight;
      layers_table_reg[s_load_entry*LAYERS_W+:LAYERS_W] <= s_load_layers;
    end
  end

  // Hold T and the gap to the pass vector for the pass's return
  // Each issued pass writes the ring at its issue time, and its array
  // result finds the pair RESULT_DELAY cycles later at the same address.
  // The ring keeps T - s, or T before the first pass, so that only one
  // subtraction follows the array result.
  reg  [         TIME_W-1:0] time_reg;
  wire [VEC_W+GAP_VEC_W-1:0] ring_rdata;
  wire [          VEC_W-1:0] ring_t;
  wire [      GAP_VEC_W-1:0] ring_gap;
  wire [      GAP_VEC_W-1:0] out_gap;
  wire [          VEC_W-1:0] out_t;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg <= {TIME_W{1'b0}};
    end else begin
      time_reg <= time_reg + 1'b1;
    end
  end

  hmd_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH(VEC_W + GAP_VEC_W)
  ) u_ring (
      .clk  (clk),
      .we   (m_ret_valid),
      .waddr(time_reg),
      .wdata({out_t, out_gap}),
      .re   (1'b1),
      .raddr(time_reg - RING_LAG),
      .rdata(ring_rdata)
  );

  assign ring_t   = ring_rdata[GAP_VEC_W+:VEC_W];
  assign ring_gap = ring_rdata[GAP_VEC_W-1:0];

  // Decode the result
  wire [ITER_W-1:0] res_iter;
  wire [  JW_W-1:0] res_weight;
  wire              res_final;
  wire              res_first_pass;

  assign res_iter = iter_table_reg[s_res_entry*ITER_W+:ITER_W];
  assign res_weight = weight_table_reg[s_res_entry*JW_W+:JW_W];
  assign res_final      = !s_res_filter && (s_res_pass == {{(PASS_W - ITER_W) {1'b0}}, res_iter} + PASS_ONE);
  assign res_first_pass = s_res_pass == {PASS_W{1'b0}};

  // Control through the four update stages
  reg              valid1_reg;
  reg              valid2_reg;
  reg              valid3_reg;
  reg              filter1_reg;
  reg              filter2_reg;
  reg              filter3_reg;
  reg              filter4_reg;
  reg [PASS_W-1:0] pass1_reg;
  reg [PASS_W-1:0] pass2_reg;
  reg [PASS_W-1:0] pass3_reg;
  reg [PASS_W-1:0] pass4_reg;
  reg              final1_reg;
  reg              final2_reg;
  reg              final3_reg;
  reg              entry1_reg;
  reg              entry2_reg;
  reg              entry3_reg;
  reg              entry4_reg;
  reg [ TAG_W-1:0] tag1_reg;
  reg [ TAG_W-1:0] tag2_reg;
  reg [ TAG_W-1:0] tag3_reg;
  reg [ TAG_W-1:0] tag4_reg;
  reg              ret4_reg;
  reg              xa4_reg;
  reg              first1_reg;
  reg              first2_reg;
  reg              first3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
      valid3_reg <= 1'b0;
    end else begin
      valid1_reg <= s_res_valid;
      valid2_reg <= valid1_reg;
      valid3_reg <= valid2_reg;
    end
  end

  // Decide the result's way one stage early
  // A final result leaves for the demapper and every other one returns.
  always @(posedge clk) begin
    if (!rst_n) begin
      ret4_reg <= 1'b0;
      xa4_reg  <= 1'b0;
    end else begin
      ret4_reg <= valid3_reg && (filter3_reg || !final3_reg);
      xa4_reg  <= valid3_reg && !filter3_reg && final3_reg;
    end
  end

  always @(posedge clk) begin
    filter1_reg <= s_res_filter;
    pass1_reg <= s_res_pass;
    final1_reg <= res_final;
    entry1_reg <= s_res_entry;
    tag1_reg <= s_res_tag;
    first1_reg <= res_first_pass;

    filter2_reg <= filter1_reg;
    pass2_reg <= pass1_reg;
    final2_reg <= final1_reg;
    entry2_reg <= entry1_reg;
    tag2_reg <= tag1_reg;
    first2_reg <= first1_reg;

    filter3_reg <= filter2_reg;
    pass3_reg <= pass2_reg;
    final3_reg <= final2_reg;
    entry3_reg <= entry2_reg;
    tag3_reg <= tag2_reg;
    first3_reg <= first2_reg;

    filter4_reg <= filter3_reg;
    pass4_reg <= filter3_reg ? {PASS_W{1'b0}} : pass3_reg + PASS_ONE;
    entry4_reg <= entry3_reg;
    tag4_reg <= tag3_reg;
  end

  // Update the layers
  // Each part of layer l goes through the operands (T - u - s, or b and
  // mr[l]), two partial products, their sum with the rounding half, then
  // the shift with the add and the clamp.
  wire [2*LANES*IQ_W-1:0] layer_out;
  wire [       VEC_W-1:0] layer_t;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      if (lane < NUM_LAYERS) begin : g_layer
        wire [B_W-1:0] mr;
        wire           layer_on3;

        reg  [B_W-1:0] b1_reg;

        assign mr = mr_table_reg[(s_res_entry*NUM_LAYERS+lane)*JR_W+:JR_W];
        assign layer_on3 = lane < layers_table_reg[entry3_reg*LAYERS_W+:LAYERS_W];

        always @(posedge clk) begin
          b1_reg <= s_res_filter ? mr : {{(B_W - JW_W) {1'b0}}, res_weight};
        end

        for (part = 0; part < 2; part = part + 1) begin : g_part
          localparam LSB = (2 * lane + part) * IQ_W;
          localparam GAP_LSB = (2 * lane + part) * GAP_W;

          wire signed [  IQ_W-1:0] result;
          wire signed [  IQ_W-1:0] t_old;
          wire signed [  IQ_W-1:0] v_old;
          wire signed [ GAP_W-1:0] gap_old;
          wire signed [   A_W-1:0] error;
          wire signed [   A_W-1:0] a_next;
          wire signed [ GAP_W-1:0] gap_next;
          wire signed [PART_W-1:0] low_next;
          wire signed [PART_W-1:0] high_next;
          wire signed [     P_W:0] low_wide;
          wire signed [     P_W:0] high_wide;
          wire signed [     P_W:0] half;
          wire signed [     P_W:0] filter_round;
          wire signed [     P_W:0] step_round;
          wire signed [     P_W:0] step_sum;
          wire signed [     P_W:0] keep;

          reg signed  [   A_W-1:0] a1_reg;
          reg signed  [  IQ_W-1:0] t1_reg;
          reg signed  [  IQ_W-1:0] v1_reg;
          reg signed  [PART_W-1:0] low2_reg;
          reg signed  [PART_W-1:0] high2_reg;
          reg signed  [   A_W-1:0] a2_reg;
          reg signed  [  IQ_W-1:0] t2_reg;
          reg signed  [  IQ_W-1:0] v2_reg;
          reg signed  [     P_W:0] p3_reg;
          reg signed  [   A_W-1:0] a3_reg;
          reg signed  [  IQ_W-1:0] t3_reg;
          reg signed  [  IQ_W-1:0] v3_reg;
          reg         [  IQ_W-1:0] out4_reg;
          reg         [  IQ_W-1:0] t4_reg;
          reg         [  IQ_W-1:0] out_next;
          reg         [  IQ_W-1:0] t_next;

          assign result  = s_res_data[LSB+:IQ_W];
          assign t_old   = ring_t[LSB+:IQ_W];
          assign gap_old = ring_gap[GAP_LSB+:GAP_W];
          assign v_old   = t_old - gap_old[IQ_W-1:0];

          // Form the operand
          assign error   = {gap_old[GAP_W-1], gap_old} - {{2{result[IQ_W-1]}}, result};
          assign a_next  = s_res_filter ? {{2{result[IQ_W-1]}}, result} : error;

          always @(posedge clk) begin
            a1_reg <= a_next;
            t1_reg <= t_old;
            v1_reg <= v_old;
          end

          // Multiply by the low and high halves of mr or the weight
          assign low_next  = a1_reg * $signed({1'b0, b1_reg[B_LOW_W-1:0]});
          assign high_next = a1_reg * $signed({1'b0, b1_reg[B_W-1:B_LOW_W]});

          always @(posedge clk) begin
            low2_reg  <= low_next;
            high2_reg <= high_next;
            a2_reg    <= a1_reg;
            t2_reg    <= t1_reg;
            v2_reg    <= v1_reg;
          end

          // Add the halves and the rounding half
          assign low_wide  = {{(P_W + 1 - PART_W) {low2_reg[PART_W-1]}}, low2_reg};
          assign high_wide = {{(P_W + 1 - PART_W) {high2_reg[PART_W-1]}}, high2_reg};
          assign half      = filter2_reg ? FILTER_HALF : STEP_HALF;

          always @(posedge clk) begin
            p3_reg <= low_wide + (high_wide <<< B_LOW_W) + half;
            a3_reg <= a2_reg;
            t3_reg <= t2_reg;
            v3_reg <= v2_reg;
          end

          // Shift, add and clamp
          assign filter_round = p3_reg >>> 22;
          assign step_round = p3_reg >>> 15;
          assign step_sum = step_round + {{(P_W + 1 - IQ_W) {v3_reg[IQ_W-1]}}, v3_reg};
          assign keep = {{(P_W + 1 - A_W) {a3_reg[A_W-1]}}, a3_reg};

          always @(*) begin
            if (filter3_reg) begin
              out_next = clamp16(filter_round);
              t_next   = out_next;
            end else begin
              out_next = first3_reg ? clamp16(keep) : clamp16(step_sum);
              t_next   = t3_reg;
            end
          end

          // Clear layers at or above L
          always @(posedge clk) begin
            out4_reg <= layer_on3 ? out_next : {IQ_W{1'b0}};
            t4_reg   <= layer_on3 ? t_next : {IQ_W{1'b0}};
          end

          assign layer_out[LSB+:IQ_W] = out4_reg;
          assign layer_t[LSB+:IQ_W] = t4_reg;

          // Keep T alone for the first pass, T - s after it
          assign gap_next = {layer_t[LSB+IQ_W-1], layer_t[LSB+:IQ_W]}
              - (filter4_reg ? {GAP_W{1'b0}} : {layer_out[LSB+IQ_W-1], layer_out[LSB+:IQ_W]});
          assign out_gap[GAP_LSB+:GAP_W] = gap_next;
        end
      end else begin : g_unused
        assign layer_out[2*lane*IQ_W+:2*IQ_W] = {(2 * IQ_W) {1'b0}};
      end
    end
  endgenerate

  assign out_t = layer_t;

  // Send the result back to the array or out to the demapper
  wire [ITER_W-1:0] out_iter;

  assign out_iter    = iter_table_reg[entry4_reg*ITER_W+:ITER_W];

  assign m_ret_valid = ret4_reg;
  assign m_ret_pass  = pass4_reg;
  assign m_ret_final = pass4_reg == {{(PASS_W - ITER_W) {1'b0}}, out_iter} + PASS_ONE;
  assign m_ret_entry = entry4_reg;
  assign m_ret_tag   = tag4_reg;
  assign m_ret_data  = layer_out;

  assign m_xa_valid  = xa4_reg;
  assign m_xa_entry  = entry4_reg;
  assign m_xa_tag    = tag4_reg;
  assign m_xa_data   = layer_out;

endmodule
