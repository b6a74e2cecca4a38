// K-best list LLRs

`include "hmd_defs.vh"

module hmd_kbest_llr #(
    parameter TAG_W = 6,
    // Derived, leave at default
    parameter LEVELS = `HMD_KB_MAX_LAYERS,
    parameter OFFSET_W = 6,
    parameter BYTES_W = 7
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            s_valid,
    input  wire [      `HMD_KB_LIST_W-1:0] s_count,
    input  wire [  `HMD_KB_LIST_BUS_W-1:0] s_list,
    input  wire [                   255:0] s_y,
    input  wire                            s_entry,
    input  wire [               TAG_W-1:0] s_tag,
    input  wire [2*LEVELS*`HMD_KB_C_W-1:0] c_levels,
    input  wire [       2*`HMD_KB_G_W-1:0] c_groups,
    input  wire [   2*LEVELS*OFFSET_W-1:0] c_offsets,
    input  wire [           2*BYTES_W-1:0] c_bytes,
    output wire                            m_valid,
    output wire [         `HMD_BEAT_W-1:0] m_data,
    output wire [             BYTES_W-1:0] m_bytes,
    output wire                            m_entry,
    output wire [               TAG_W-1:0] m_tag,
    output wire [     `HMD_BEAT_SAT_W-1:0] m_sat
);

  localparam CANDIDATES = `HMD_KB_K;
  localparam SV_W = `HMD_KB_SV_W;
  localparam PED_W = `HMD_KB_PED_W;
  localparam LEV_W = `HMD_KB_SV_LEV_W;
  localparam LEV_LSB = `HMD_KB_SV_LEV_LSB;
  localparam LIST_W = `HMD_KB_LIST_W;
  localparam C_W = `HMD_KB_C_W;
  localparam G_W = `HMD_KB_G_W;
  localparam BEAT_W = `HMD_BEAT_W;
  localparam SAT_W = `HMD_BEAT_SAT_W;
  localparam LANES = 2;
  localparam PHASE_W = 2;
  localparam RANK_W = 4;
  localparam POINTER_W = 3;
  localparam STORE_DEPTH = 8;
  localparam BITS = 8;
  localparam LANE_SAT_W = 4;
  localparam LEVEL_INDEX_W = 3;
  localparam MOD_W = 2;
  localparam LAYER_COUNT_W = 4;
  localparam [PHASE_W-1:0] LAST_PHASE = 2'd3;

  // Stages of the lanes, numbered by the register that closes each one
  localparam READ_STAGE = 18;
  localparam OUT_STAGE = 26;

  genvar lane;

  // Order the candidates
  // Candidate i comes ahead of candidate j > i when its PED is not larger.
  // Candidates past the count come last.
  reg [CANDIDATES*CANDIDATES-1:0] ahead;
  reg [CANDIDATES-1:0] best_next;

  always @(*) begin : b_order
    integer i;
    integer j;
    reg signed [PED_W-1:0] ped_i;
    reg signed [PED_W-1:0] ped_j;
    reg valid_i;
    reg valid_j;

    ahead = {(CANDIDATES * CANDIDATES) {1'b0}};
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      for (j = i + 1; j < CANDIDATES; j = j + 1) begin
        ped_i = s_list[i*SV_W+`HMD_KB_SV_PED_LSB+:PED_W];
        ped_j = s_list[j*SV_W+`HMD_KB_SV_PED_LSB+:PED_W];
        valid_i = i < s_count;
        valid_j = j < s_count;
        ahead[i*CANDIDATES+j] = valid_i && (!valid_j || (ped_i <= ped_j));
        ahead[j*CANDIDATES+i] = !ahead[i*CANDIDATES+j];
      end
    end
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      best_next[i] = 1'b1;
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        if (j != i) begin
          best_next[i] = best_next[i] && ahead[i*CANDIDATES+j];
        end
      end
    end
  end

  // Hold the element for its four phases
  reg                             hold_valid_reg;
  reg [   `HMD_KB_LIST_BUS_W-1:0] hold_list_reg;
  reg [                    255:0] hold_y_reg;
  reg [               LIST_W-1:0] hold_count_reg;
  reg                             hold_entry_reg;
  reg [                TAG_W-1:0] hold_tag_reg;
  reg [CANDIDATES*CANDIDATES-1:0] hold_before_reg;
  reg [           CANDIDATES-1:0] hold_best_reg;
  reg [            POINTER_W-1:0] pointer_reg;
  reg [            POINTER_W-1:0] hold_pointer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      pointer_reg    <= {POINTER_W{1'b0}};
    end else begin
      hold_valid_reg <= s_valid;
      if (s_valid) begin
        pointer_reg <= pointer_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      hold_list_reg    <= s_list;
      hold_y_reg       <= s_y;
      hold_count_reg   <= s_count;
      hold_entry_reg   <= s_entry;
      hold_tag_reg     <= s_tag;
      hold_before_reg  <= ahead;
      hold_best_reg    <= best_next;
      hold_pointer_reg <= pointer_reg;
    end
  end

  // Rank the candidates and sort their PEDs
  reg [CANDIDATES*CANDIDATES-1:0] rank_next;
  reg [CANDIDATES*PED_W-1:0] sorted_next;
  reg [CANDIDATES*CANDIDATES-1:0] rank_reg;

  always @(*) begin : b_rank
    integer c;
    integer j;
    integer r;
    reg [RANK_W-1:0] rank;

    rank_next   = {(CANDIDATES * CANDIDATES) {1'b0}};
    sorted_next = {(CANDIDATES * PED_W) {1'b0}};
    for (c = 0; c < CANDIDATES; c = c + 1) begin
      rank = {RANK_W{1'b0}};
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        if (j != c) begin
          rank = rank + {{(RANK_W - 1) {1'b0}}, hold_before_reg[j*CANDIDATES+c]};
        end
      end
      for (r = 0; r < CANDIDATES; r = r + 1) begin
        rank_next[c*CANDIDATES+r] = rank == r[RANK_W-1:0];
        if (rank == r[RANK_W-1:0]) begin
          sorted_next[r*PED_W+:PED_W] = sorted_next[r*PED_W+:PED_W]
              | hold_list_reg[c*SV_W+`HMD_KB_SV_PED_LSB+:PED_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    rank_reg <= rank_next;
  end

  // Keep the sorted PEDs until the lanes choose their metrics
  wire                        sorted_read;
  wire [       POINTER_W-1:0] sorted_read_pointer;
  wire [CANDIDATES*PED_W-1:0] sorted_data;

  hmd_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(CANDIDATES * PED_W)
  ) u_sorted (
      .clk  (clk),
      .we   (hold_valid_reg),
      .waddr(hold_pointer_reg),
      .wdata(sorted_next),
      .re   (sorted_read),
      .raddr(sorted_read_pointer),
      .rdata(sorted_data)
  );

  // Issue the phases
  // Phase p takes levels 2p and 2p + 1, one on each lane, in the four
  // cycles after the element is held.
  reg                q0_run_reg;
  reg  [PHASE_W-1:0] q0_count_reg;
  wire               q0_valid;
  wire [PHASE_W-1:0] q0_phase;

  assign q0_valid = hold_valid_reg || q0_run_reg;
  assign q0_phase = hold_valid_reg ? {PHASE_W{1'b0}} : q0_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      q0_run_reg   <= 1'b0;
      q0_count_reg <= {PHASE_W{1'b0}};
    end else if (hold_valid_reg) begin
      q0_run_reg   <= 1'b1;
      q0_count_reg <= 2'd1;
    end else if (q0_run_reg) begin
      q0_count_reg <= q0_count_reg + 1'b1;
      if (q0_count_reg == LAST_PHASE) begin
        q0_run_reg <= 1'b0;
      end
    end
  end

  // Pick the best candidate's levels
  reg [LEVELS*LEV_W-1:0] best_levels;

  always @(*) begin : b_best
    integer c;

    best_levels = {(LEVELS * LEV_W) {1'b0}};
    for (c = 0; c < CANDIDATES; c = c + 1) begin
      if (hold_best_reg[c]) begin
        best_levels = best_levels | hold_list_reg[c*SV_W+LEV_LSB+:LEVELS*LEV_W];
      end
    end
  end

  // Carry the phases along the lanes
  localparam CTL_W = PHASE_W + 1 + POINTER_W + TAG_W;

  reg [OUT_STAGE-1:0] ctl_valid_reg;
  reg [OUT_STAGE*CTL_W-1:0] ctl_pipe_reg;
  wire [CTL_W-1:0] read_ctl;
  wire [CTL_W-1:0] out_ctl;
  wire out_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_valid_reg <= {OUT_STAGE{1'b0}};
    end else begin
      ctl_valid_reg <= {ctl_valid_reg[OUT_STAGE-2:0], q0_valid};
    end
  end

  always @(posedge clk) begin
    ctl_pipe_reg <= {
      ctl_pipe_reg[(OUT_STAGE-1)*CTL_W-1:0],
      hold_tag_reg,
      hold_pointer_reg,
      hold_entry_reg,
      q0_phase
    };
  end

  assign read_ctl = ctl_pipe_reg[(READ_STAGE-1)*CTL_W+:CTL_W];
  assign out_ctl = ctl_pipe_reg[(OUT_STAGE-1)*CTL_W+:CTL_W];
  assign out_valid = ctl_valid_reg[OUT_STAGE-1];
  assign sorted_read = ctl_valid_reg[READ_STAGE-1];
  assign sorted_read_pointer = read_ctl[PHASE_W+1+:POINTER_W];

  // Run the lanes
  wire [LANES*BITS*8-1:0] lane_bytes;
  wire [  LANES*BITS-1:0] lane_saturated;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [                 2:0] level;
      reg  [CANDIDATES*LEV_W-1:0] levels;

      assign level = {q0_phase, lane[0]};

      always @(*) begin : b_levels
        integer c;

        for (c = 0; c < CANDIDATES; c = c + 1) begin
          levels[c*LEV_W+:LEV_W] = hold_list_reg[c*SV_W+LEV_LSB+level*LEV_W+:LEV_W];
        end
      end

      hmd_kbest_llr_lane #(
          .LANE(lane)
      ) u_lane (
          .clk           (clk),
          .q0_entry      (hold_entry_reg),
          .q0_phase      (q0_phase),
          .q0_best_levels(best_levels),
          .q0_y          (hold_y_reg[level*32+:32]),
          .q0_levels     (levels),
          .q0_count      (hold_count_reg),
          .q1_rank       (rank_reg),
          .q20_sorted    (sorted_data),
          .c_levels      (c_levels),
          .c_groups      (c_groups),
          .llr_bytes     (lane_bytes[lane*BITS*8+:BITS*8]),
          .llr_saturated (lane_saturated[lane*BITS+:BITS])
      );
    end
  endgenerate

  // Place the LLRs of each level at its layer's bytes
  // Bytes past the modulation's bits and levels at or above L stay zero.
  wire [      PHASE_W-1:0] out_phase;
  wire                     out_entry;
  wire [          G_W-1:0] out_group;
  wire [LAYER_COUNT_W-1:0] out_layers;
  reg  [       BEAT_W-1:0] placed;
  reg  [ LANE_SAT_W+1-1:0] placed_sat;

  assign out_phase  = out_ctl[PHASE_W-1:0];
  assign out_entry  = out_ctl[PHASE_W];
  assign out_group  = c_groups[out_entry*G_W+:G_W];
  assign out_layers = out_group[`HMD_KB_G_L_LSB+:LAYER_COUNT_W];

  always @(*) begin : b_place
    integer l;
    integer i;
    reg [LEVEL_INDEX_W-1:0] level;
    reg [MOD_W-1:0] mod_code;
    reg [OFFSET_W-1:0] offset;
    reg [BITS*8-1:0] bytes;

    placed = {BEAT_W{1'b0}};
    placed_sat = {(LANE_SAT_W + 1) {1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      level = {out_phase, l[0]};
      mod_code = c_levels[{out_entry, level}*C_W+`HMD_KB_C_MOD_LSB+:MOD_W];
      offset = c_offsets[{out_entry, level}*OFFSET_W+:OFFSET_W];
      bytes = {(BITS * 8) {1'b0}};
      for (i = 0; i < BITS; i = i + 1) begin
        if (({1'b0, level} < out_layers) && (i < 2 * mod_code + 2)) begin
          bytes[8*i+:8] = lane_bytes[(l*BITS+i)*8+:8];
          placed_sat = placed_sat + {{LANE_SAT_W{1'b0}}, lane_saturated[l*BITS+i]};
        end
      end
      placed = placed | ({{(BEAT_W - BITS * 8) {1'b0}}, bytes} << {offset, 3'b000});
    end
  end

  // Collect the phases into the beat
  reg  [BEAT_W-1:0] beat_reg;
  reg  [ SAT_W-1:0] beat_sat_reg;
  wire [BEAT_W-1:0] beat_next;
  wire [ SAT_W-1:0] beat_sat_next;
  wire              first_phase;

  assign first_phase = out_phase == {PHASE_W{1'b0}};
  assign beat_next = (first_phase ? {BEAT_W{1'b0}} : beat_reg) | placed;
  assign beat_sat_next = (first_phase ? {SAT_W{1'b0}} : beat_sat_reg)
      + {{(SAT_W - LANE_SAT_W - 1) {1'b0}}, placed_sat};

  always @(posedge clk) begin
    if (out_valid) begin
      beat_reg     <= beat_next;
      beat_sat_reg <= beat_sat_next;
    end
  end

  // Send the finished beat
  reg                m_valid_reg;
  reg  [ BEAT_W-1:0] m_data_reg;
  reg  [  SAT_W-1:0] m_sat_reg;
  reg  [BYTES_W-1:0] m_bytes_reg;
  reg                m_entry_reg;
  reg  [  TAG_W-1:0] m_tag_reg;
  wire               out_last;

  assign out_last = out_valid && (out_phase == LAST_PHASE);

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= out_last;
    end
  end

  always @(posedge clk) begin
    if (out_last) begin
      m_data_reg  <= beat_next;
      m_sat_reg   <= beat_sat_next;
      m_bytes_reg <= c_bytes[out_entry*BYTES_W+:BYTES_W];
      m_entry_reg <= out_entry;
      m_tag_reg   <= out_ctl[CTL_W-1-:TAG_W];
    end
  end

  assign m_valid = m_valid_reg;
  assign m_data  = m_data_reg;
  assign m_sat   = m_sat_reg;
  assign m_bytes = m_bytes_reg;
  assign m_entry = m_entry_reg;
  assign m_tag   = m_tag_reg;

  wire unused_ctl;
  assign unused_ctl = ^{read_ctl, out_ctl, out_group, hold_list_reg};

endmodule
