// K-best search level

`include "hmd_defs.vh"

module hmd_kbest_level #(
    parameter LEVEL = 0,
    parameter TAG_W = 16
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Survivors in
    input  wire                          s_valid,
    input  wire [    `HMD_KB_LIST_W-1:0] s_count,
    input  wire [`HMD_KB_LIST_BUS_W-1:0] s_list,
    input  wire [                 255:0] s_y,
    input  wire                          s_entry,
    input  wire [             TAG_W-1:0] s_tag,
    // Constants of this level for both entries
    input  wire [     2*`HMD_KB_C_W-1:0] c_rows,
    input  wire [  2*`HMD_KB_LIST_W-1:0] c_layers,
    // Survivors out
    output wire                          m_valid,
    output wire [    `HMD_KB_LIST_W-1:0] m_count,
    output wire [`HMD_KB_LIST_BUS_W-1:0] m_list,
    output wire [                 255:0] m_y,
    output wire                          m_entry,
    output wire [             TAG_W-1:0] m_tag
);

  localparam LIST_W = `HMD_KB_LIST_W;
  localparam SV_W = `HMD_KB_SV_W;
  localparam PED_W = `HMD_KB_PED_W;
  localparam PAIR_W = `HMD_KB_SV_LEV_W;
  localparam LEVEL_W = `HMD_KB_LEVEL_W;
  localparam RS_W = `HMD_KB_RS_W;
  localparam GI_W = `HMD_KB_GI_W;
  localparam M_W = `HMD_KB_M_W;
  localparam X_W = `HMD_KB_X_W;
  localparam IQ_W = `HMD_IQ_W;
  localparam Y_W = 256;
  localparam KEEP_MAX = `HMD_KB_K;
  localparam SURVIVORS = (LEVEL == 0) ? 1 : (LEVEL == 1) ? 4 : KEEP_MAX;
  localparam CHILDREN = (LEVEL == 0) ? 4 : 2 * SURVIVORS + 2;
  localparam KEEP = (CHILDREN < KEEP_MAX) ? CHILDREN : KEEP_MAX;
  localparam PATH_W = LEVEL * PAIR_W;
  localparam WORD_W = PED_W + PATH_W + PAIR_W;
  localparam PEDS_W = (LEVEL > 0 ? SURVIVORS : 1) * PED_W;
  localparam RING_W = (LEVEL > 0 ? SURVIVORS * PATH_W : 0) + Y_W + TAG_W;
  localparam MULTIPLE_W = RS_W + 4;
  localparam MULTIPLES_W = (LEVEL > 0 ? LEVEL : 1) * 2 * 8 * MULTIPLE_W;
  localparam PAIRS_W = (LEVEL > 0 ? LEVEL : 1) * PAIR_W;
  localparam SQUARE_W = 34;
  localparam K_W = 5;
  localparam HALF_W = `HMD_KB_T_W + 11;

  localparam LANES = (LEVEL == 0) ? 1 : 3;
  localparam PHASES = (SURVIVORS + LANES - 1) / LANES;
  localparam UNITS = (LEVEL == 0) ? 4 : 2 * LANES + 2;
  localparam HELD = SURVIVORS - LANES;
  localparam MERGE = (PHASES > 1) ? 2 * ((HELD < LANES) ? HELD : LANES) : 0;
  localparam TREE = $clog2(2 * LEVEL + 1);
  localparam INTERVAL = `HMD_KB_INTERVAL;
  localparam PHASE_W = (PHASES > 1) ? $clog2(PHASES) : 1;

  // Read cycles of the steps
  localparam CYCLE_GAIN = TREE + 1;
  localparam CYCLE_ESTIMATE = TREE + 3;
  localparam CYCLE_PAIR = TREE + 5;
  localparam CYCLE_SQUARE = TREE + 6;
  localparam CYCLE_METRIC = TREE + 7;
  localparam CYCLE_PARENT = TREE + 8;
  localparam CYCLE_SHIFT = TREE + 9;
  localparam CYCLE_KEY = TREE + 10;
  localparam CYCLE_WORD = TREE + 11;
  localparam LATENCY = (PHASES == 1) ? CYCLE_KEY + 3 : CYCLE_KEY + PHASES + 3;

  // Ring slots
  localparam SLOTS = (CYCLE_KEY + PHASES + INTERVAL - 1) / INTERVAL;
  localparam SLOT_W = $clog2(SLOTS);
  localparam integer SLOT_LAST_VALUE = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_VALUE[SLOT_W-1:0];
  localparam PED_SLOTS = (CYCLE_PARENT + PHASES - 1 + INTERVAL - 1) / INTERVAL;
  localparam PED_SLOT_W = $clog2(PED_SLOTS);
  localparam integer PED_SLOT_LAST_VALUE = PED_SLOTS - 1;
  localparam [PED_SLOT_W-1:0] PED_SLOT_LAST = PED_SLOT_LAST_VALUE[PED_SLOT_W-1:0];

  localparam [1:0] KIND_MIDDLE = 2'd0;
  localparam [1:0] KIND_LAST = 2'd1;
  localparam [1:0] KIND_ROOT = 2'd2;
  localparam [1:0] KIND_BYPASS = 2'd3;
  localparam [LIST_W:0] LEVEL_VALUE = LEVEL[LIST_W:0];
  localparam [LIST_W:0] KEEP_VALUE = KEEP_MAX;
  localparam [LIST_W-1:0] ROOT_COUNT = 4;
  localparam [LIST_W:0] FIRST_CHILDREN = 2;
  localparam integer PHASE_LAST_VALUE = PHASES - 1;
  localparam [PHASE_W-1:0] PHASE_LAST = PHASE_LAST_VALUE[PHASE_W-1:0];

  localparam SIDE_ENTRY = 0;
  localparam SIDE_PHASE = 1;
  localparam SIDE_KIND = SIDE_PHASE + PHASE_W;
  localparam SIDE_COUNT = SIDE_KIND + 2;
  localparam SIDE_SLOT = SIDE_COUNT + LIST_W;
  localparam SIDE_PED_SLOT = SIDE_SLOT + SLOT_W;
  localparam SIDE_W = SIDE_PED_SLOT + PED_SLOT_W;

  genvar lane;
  genvar unit;
  genvar row;

  // Classify the element
  wire [  LIST_W-1:0] layers;
  reg  [2*LIST_W-1:0] layers_reg;
  reg  [         1:0] kind_in;

  always @(posedge clk) begin
    layers_reg <= c_layers;
  end

  assign layers = s_entry ? layers_reg[2*LIST_W-1:LIST_W] : layers_reg[LIST_W-1:0];

  always @(*) begin
    if ({1'b0, layers} <= LEVEL_VALUE) begin
      kind_in = KIND_BYPASS;
    end else if (LEVEL == 0) begin
      kind_in = KIND_ROOT;
    end else if ({1'b0, layers} == LEVEL_VALUE + 1'b1) begin
      kind_in = KIND_LAST;
    end else begin
      kind_in = KIND_MIDDLE;
    end
  end

  // Count the phases
  // Phase p runs survivors LANES * p onward, one phase a cycle from the cycle
  // after s_valid.
  reg                start_reg;
  reg  [PHASE_W-1:0] phase_reg;
  wire               launch_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg <= 1'b0;
      phase_reg <= {PHASE_W{1'b0}};
    end else begin
      start_reg <= s_valid;
      if (start_reg || phase_reg != {PHASE_W{1'b0}}) begin
        phase_reg <= (phase_reg == PHASE_LAST) ? {PHASE_W{1'b0}} : phase_reg + 1'b1;
      end
    end
  end

  assign launch_valid = start_reg || phase_reg != {PHASE_W{1'b0}};

  // Hold the side fields
  reg  [    SLOT_W-1:0] write_slot_reg;
  reg  [PED_SLOT_W-1:0] ped_slot_reg;
  reg                   entry_hold_reg;
  reg  [           1:0] kind_hold_reg;
  reg  [    LIST_W-1:0] count_hold_reg;
  reg  [    SLOT_W-1:0] slot_hold_reg;
  reg  [PED_SLOT_W-1:0] ped_slot_hold_reg;
  wire [    SIDE_W-1:0] side_in;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_slot_reg <= {SLOT_W{1'b0}};
      ped_slot_reg   <= {PED_SLOT_W{1'b0}};
    end else if (s_valid) begin
      write_slot_reg <= (write_slot_reg == SLOT_LAST) ? {SLOT_W{1'b0}} : write_slot_reg + 1'b1;
      ped_slot_reg   <= (ped_slot_reg == PED_SLOT_LAST) ? {PED_SLOT_W{1'b0}} : ped_slot_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_hold_reg    <= 1'b0;
      kind_hold_reg     <= KIND_MIDDLE;
      count_hold_reg    <= {LIST_W{1'b0}};
      slot_hold_reg     <= {SLOT_W{1'b0}};
      ped_slot_hold_reg <= {PED_SLOT_W{1'b0}};
    end else if (s_valid) begin
      entry_hold_reg    <= s_entry;
      kind_hold_reg     <= kind_in;
      count_hold_reg    <= s_count;
      slot_hold_reg     <= write_slot_reg;
      ped_slot_hold_reg <= ped_slot_reg;
    end
  end

  assign side_in = {
    ped_slot_hold_reg, slot_hold_reg, count_hold_reg, kind_hold_reg, phase_reg, entry_hold_reg
  };

  // Carry the phases along
  // Tap k of the side and launch buses is the phase that started k cycles ago.
  reg  [           LATENCY-1:0] valid_pipe_reg;
  reg  [           LATENCY-2:0] launch_pipe_reg;
  reg  [(LATENCY-1)*SIDE_W-1:0] side_pipe_reg;
  wire [           LATENCY-1:0] launch_taps;
  wire [    LATENCY*SIDE_W-1:0] side_taps;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg  <= {LATENCY{1'b0}};
      launch_pipe_reg <= {(LATENCY - 1) {1'b0}};
    end else begin
      valid_pipe_reg  <= {valid_pipe_reg[LATENCY-2:0], s_valid};
      launch_pipe_reg <= launch_taps[LATENCY-2:0];
    end
  end

  always @(posedge clk) begin
    side_pipe_reg <= side_taps[(LATENCY-1)*SIDE_W-1:0];
  end

  assign launch_taps = {launch_pipe_reg, launch_valid};
  assign side_taps   = {side_pipe_reg, side_in};

  // Side fields of the steps
  wire                  entry_gain;
  wire                  entry_estimate;
  wire                  entry_square;
  wire                  entry_metric;
  wire                  entry_shift;
  wire                  bypass_square;
  wire                  bypass_metric;
  wire [   PHASE_W-1:0] phase_pair;
  wire [   PHASE_W-1:0] phase_square;
  wire [   PHASE_W-1:0] phase_parent;
  wire                  launch_parent;
  wire [PED_SLOT_W-1:0] slot_parent;
  wire                  launch_key;
  wire [   PHASE_W-1:0] phase_key;
  wire [           1:0] kind_key;
  wire [    LIST_W-1:0] count_key;
  wire [    SLOT_W-1:0] slot_key;
  wire                  launch_word;
  wire [   PHASE_W-1:0] phase_word;
  wire [           1:0] kind_word;
  wire                  entry_out;
  wire [           1:0] kind_out;
  wire [    LIST_W-1:0] count_out;

  assign entry_gain     = side_taps[(CYCLE_GAIN-1)*SIDE_W+SIDE_ENTRY];
  assign entry_estimate = side_taps[(CYCLE_ESTIMATE-1)*SIDE_W+SIDE_ENTRY];
  assign entry_square   = side_taps[(CYCLE_SQUARE-1)*SIDE_W+SIDE_ENTRY];
  assign entry_metric   = side_taps[(CYCLE_METRIC-1)*SIDE_W+SIDE_ENTRY];
  assign entry_shift    = side_taps[(CYCLE_SHIFT-1)*SIDE_W+SIDE_ENTRY];
  assign bypass_square  = side_taps[(CYCLE_SQUARE-1)*SIDE_W+SIDE_KIND+:2] == KIND_BYPASS;
  assign bypass_metric  = side_taps[(CYCLE_METRIC-1)*SIDE_W+SIDE_KIND+:2] == KIND_BYPASS;
  assign phase_pair     = side_taps[CYCLE_PAIR*SIDE_W+SIDE_PHASE+:PHASE_W];
  assign phase_square   = side_taps[CYCLE_SQUARE*SIDE_W+SIDE_PHASE+:PHASE_W];
  assign launch_parent  = launch_taps[CYCLE_PARENT-1];
  assign slot_parent    = side_taps[(CYCLE_PARENT-1)*SIDE_W+SIDE_PED_SLOT+:PED_SLOT_W];
  assign phase_parent   = side_taps[CYCLE_PARENT*SIDE_W+SIDE_PHASE+:PHASE_W];
  assign launch_key     = launch_taps[CYCLE_KEY];
  assign phase_key      = side_taps[CYCLE_KEY*SIDE_W+SIDE_PHASE+:PHASE_W];
  assign kind_key       = side_taps[CYCLE_KEY*SIDE_W+SIDE_KIND+:2];
  assign count_key      = side_taps[CYCLE_KEY*SIDE_W+SIDE_COUNT+:LIST_W];
  assign slot_key       = side_taps[CYCLE_KEY*SIDE_W+SIDE_SLOT+:SLOT_W];
  assign launch_word    = launch_taps[CYCLE_WORD];
  assign phase_word     = side_taps[CYCLE_WORD*SIDE_W+SIDE_PHASE+:PHASE_W];
  assign kind_word      = side_taps[CYCLE_WORD*SIDE_W+SIDE_KIND+:2];
  assign entry_out      = side_taps[(LATENCY-2)*SIDE_W+SIDE_ENTRY];
  assign kind_out       = side_taps[(LATENCY-2)*SIDE_W+SIDE_KIND+:2];
  assign count_out      = side_taps[(LATENCY-2)*SIDE_W+SIDE_COUNT+:LIST_W];

  // Lane and child operands
  wire [LANES*PAIRS_W-1:0] lane_pairs;
  wire [       2*IQ_W-1:0] y_level;
  wire [  MULTIPLES_W-1:0] multiples;
  wire [         GI_W-1:0] gain;
  wire [       HALF_W-1:0] half;
  wire [          K_W-1:0] gain_shift;
  wire [              1:0] mod;
  wire [          M_W-1:0] noise_gain;
  wire [          M_W-1:0] metric_gain;
  wire [          X_W-1:0] noise_shift;
  wire [          X_W-1:0] metric_shift;

  hmd_kbest_operands #(
      .LEVEL    (LEVEL),
      .SURVIVORS(SURVIVORS),
      .LANES    (LANES)
  ) u_operands (
      .clk           (clk),
      .s_valid       (s_valid),
      .s_entry       (s_entry),
      .s_list        (s_list),
      .s_y           (s_y),
      .c_rows        (c_rows),
      .launch_valid  (launch_valid),
      .entry_gain    (entry_gain),
      .entry_estimate(entry_estimate),
      .entry_square  (entry_square),
      .entry_metric  (entry_metric),
      .entry_shift   (entry_shift),
      .bypass_square (bypass_square),
      .bypass_metric (bypass_metric),
      .lane_pairs    (lane_pairs),
      .y             (y_level),
      .multiples     (multiples),
      .gain          (gain),
      .half          (half),
      .gain_shift    (gain_shift),
      .mod           (mod),
      .noise_gain    (noise_gain),
      .metric_gain   (metric_gain),
      .noise_shift   (noise_shift),
      .metric_shift  (metric_shift)
  );

  // Lane targets
  wire [ LANES*LEVEL_W-1:0] near_i_bus;
  wire [ LANES*LEVEL_W-1:0] near_q_bus;
  wire [ LANES*LEVEL_W-1:0] neighbour_i_bus;
  wire [ LANES*LEVEL_W-1:0] neighbour_q_bus;
  wire [         LANES-1:0] pick_bus;
  wire [         LANES-1:0] pick_late_bus;
  wire [LANES*SQUARE_W-1:0] near_square_i_bus;
  wire [LANES*SQUARE_W-1:0] near_square_q_bus;
  wire [LANES*SQUARE_W-1:0] neighbour_square_i_bus;
  wire [LANES*SQUARE_W-1:0] neighbour_square_q_bus;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_target
      hmd_kbest_child_target #(
          .LEVEL(LEVEL)
      ) u_target (
          .clk               (clk),
          .pairs             (lane_pairs[lane*PAIRS_W+:PAIRS_W]),
          .y                 (y_level),
          .multiples         (multiples),
          .gain              (gain),
          .half              (half),
          .gain_shift        (gain_shift),
          .mod               (mod),
          .near_i            (near_i_bus[lane*LEVEL_W+:LEVEL_W]),
          .near_q            (near_q_bus[lane*LEVEL_W+:LEVEL_W]),
          .neighbour_i       (neighbour_i_bus[lane*LEVEL_W+:LEVEL_W]),
          .neighbour_q       (neighbour_q_bus[lane*LEVEL_W+:LEVEL_W]),
          .pick_i            (pick_bus[lane]),
          .pick_i_late       (pick_late_bus[lane]),
          .near_square_i     (near_square_i_bus[lane*SQUARE_W+:SQUARE_W]),
          .near_square_q     (near_square_q_bus[lane*SQUARE_W+:SQUARE_W]),
          .neighbour_square_i(neighbour_square_i_bus[lane*SQUARE_W+:SQUARE_W]),
          .neighbour_square_q(neighbour_square_q_bus[lane*SQUARE_W+:SQUARE_W])
      );
    end
  endgenerate

  // Store the elements in flight
  // The PED ring is last read at CYCLE_PARENT - 1 of the last phase and the
  // other ring at its CYCLE_KEY. A slot is written again only after that read.
  wire [RING_W-1:0] ring_wdata;
  wire [RING_W-1:0] ring_rdata;
  wire [PEDS_W-1:0] peds_rdata;

  generate
    if (LEVEL > 0) begin : g_store
      wire [PEDS_W-1:0] peds_wdata;

      for (row = 0; row < SURVIVORS; row = row + 1) begin : g_stored_row
        assign peds_wdata[row*PED_W+:PED_W]   = s_list[row*SV_W+:PED_W];
        assign ring_wdata[row*PATH_W+:PATH_W] = s_list[row*SV_W+`HMD_KB_SV_LEV_LSB+:PATH_W];
      end

      hmd_ram_1r1w #(
          .DEPTH(PED_SLOTS),
          .WIDTH(SURVIVORS * PED_W)
      ) u_peds (
          .clk  (clk),
          .we   (s_valid),
          .waddr(ped_slot_reg),
          .wdata(peds_wdata),
          .re   (launch_parent),
          .raddr(slot_parent),
          .rdata(peds_rdata)
      );
    end else begin : g_no_store
      assign peds_rdata = {PEDS_W{1'b0}};
    end
  endgenerate

  assign ring_wdata[RING_W-1-:Y_W+TAG_W] = {s_tag, s_y};

  hmd_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(RING_W)
  ) u_ring (
      .clk  (clk),
      .we   (s_valid),
      .waddr(write_slot_reg),
      .wdata(ring_wdata),
      .re   (launch_key),
      .raddr(slot_key),
      .rdata(ring_rdata)
  );

  // Parent PEDs
  wire [LANES*PED_W-1:0] parent_bus;

  generate
    if (LEVEL > 0) begin : g_parents
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        reg [PED_W-1:0] parent;
        integer phase;

        always @(*) begin
          parent = {PED_W{1'b0}};
          for (phase = 0; phase < PHASES; phase = phase + 1) begin
            if (phase_parent == phase[PHASE_W-1:0] && LANES * phase + lane < SURVIVORS) begin
              parent = peds_rdata[(LANES*phase+lane)*PED_W+:PED_W];
            end
          end
        end

        assign parent_bus[lane*PED_W+:PED_W] = parent;
      end
    end else begin : g_root_parent
      wire unused_parent;

      assign parent_bus = {(LANES * PED_W) {1'b0}};
      assign unused_parent = ^{launch_parent, slot_parent, phase_parent, peds_rdata};
    end
  endgenerate

  // Child units
  // In the first phase unit u is child u of survivor 0. In phase p, units
  // 2k + 2 and 2k + 3 of lane k > 0 (units 0 and 1 for lane 0) are children
  // 2s + 2 and 2s + 3 of survivor s = 3p + k, and units 2 and 3 are idle.
  wire [UNITS*PAIR_W-1:0] pair_bus;
  wire [ UNITS*PED_W-1:0] ped_bus;

  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_child
      localparam LANE = (unit < 4) ? 0 : (unit - 2) / 2;
      localparam SHAPE = (unit < 4) ? unit : (unit % 2 == 0) ? 0 : 4;
      localparam SPLIT = (LEVEL > 0) && (unit == 1);
      localparam FIXED_I = (SHAPE == 1) || (SHAPE == 3);
      localparam FIXED_Q = (SHAPE == 2) || (SHAPE == 3);

      wire                neighbour_i;
      wire                neighbour_q;
      wire                neighbour_i_late;
      wire                neighbour_q_late;
      wire [SQUARE_W-1:0] square_i;
      wire [SQUARE_W-1:0] square_q;

      // Pick the neighbours
      // Unit 1 is the I neighbour in the first phase and the nearer one after.
      if (SPLIT) begin : g_split
        assign neighbour_i = (phase_pair == {PHASE_W{1'b0}}) || pick_bus[LANE];
        assign neighbour_q = (phase_pair != {PHASE_W{1'b0}}) && !pick_bus[LANE];
        assign neighbour_i_late = (phase_square == {PHASE_W{1'b0}}) || pick_late_bus[LANE];
        assign neighbour_q_late = (phase_square != {PHASE_W{1'b0}}) && !pick_late_bus[LANE];
      end else begin : g_fixed
        assign neighbour_i = FIXED_I || (SHAPE == 4 && pick_bus[LANE]);
        assign neighbour_q = FIXED_Q || (SHAPE == 4 && !pick_bus[LANE]);
        assign neighbour_i_late = FIXED_I || (SHAPE == 4 && pick_late_bus[LANE]);
        assign neighbour_q_late = FIXED_Q || (SHAPE == 4 && !pick_late_bus[LANE]);
      end

      assign pair_bus[unit*PAIR_W+:LEVEL_W] = neighbour_i ? neighbour_i_bus[LANE*LEVEL_W+:LEVEL_W]
                                                          : near_i_bus[LANE*LEVEL_W+:LEVEL_W];
      assign pair_bus[unit*PAIR_W+LEVEL_W+:LEVEL_W] = neighbour_q
                                                    ? neighbour_q_bus[LANE*LEVEL_W+:LEVEL_W]
                                                    : near_q_bus[LANE*LEVEL_W+:LEVEL_W];
      assign square_i = neighbour_i_late ? neighbour_square_i_bus[LANE*SQUARE_W+:SQUARE_W]
                                         : near_square_i_bus[LANE*SQUARE_W+:SQUARE_W];
      assign square_q = neighbour_q_late ? neighbour_square_q_bus[LANE*SQUARE_W+:SQUARE_W]
                                         : near_square_q_bus[LANE*SQUARE_W+:SQUARE_W];

      hmd_kbest_child u_child (
          .clk         (clk),
          .rst_n       (rst_n),
          .sum_valid   (launch_taps[CYCLE_KEY-1]),
          .pair        (pair_bus[unit*PAIR_W+:PAIR_W]),
          .square_i    (square_i),
          .square_q    (square_q),
          .noise_gain  (noise_gain),
          .metric_gain (metric_gain),
          .noise_shift (noise_shift),
          .metric_shift(metric_shift),
          .parent_ped  (parent_bus[LANE*PED_W+:PED_W]),
          .ped         (ped_bus[unit*PED_W+:PED_W])
      );
    end
  endgenerate

  // Delay the level pairs
  localparam PAIR_DELAY = CYCLE_WORD - CYCLE_PAIR;

  reg  [PAIR_DELAY*UNITS*PAIR_W-1:0] pair_pipe_reg;
  wire [           UNITS*PAIR_W-1:0] pair_word;

  always @(posedge clk) begin
    pair_pipe_reg <= {pair_pipe_reg[(PAIR_DELAY-1)*UNITS*PAIR_W-1:0], pair_bus};
  end

  assign pair_word = pair_pipe_reg[(PAIR_DELAY-1)*UNITS*PAIR_W+:UNITS*PAIR_W];

  // Mark the valid children
  // A last or bypass level keeps its list order and only the first child of
  // each survivor.
  wire             ordered_key;
  wire [UNITS-1:0] key_valid;

  assign ordered_key = (kind_key == KIND_LAST) || (kind_key == KIND_BYPASS);

  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_key
      localparam LANE = (unit < 4) ? 0 : (unit - 2) / 2;
      localparam FIRST = (unit == 0) || (unit >= 4 && unit % 2 == 0);
      localparam ONLY_FIRST = (LEVEL > 0) && (unit == 2 || unit == 3);
      localparam [LIST_W:0] LANE_VALUE = LANE;
      localparam [LIST_W:0] LANES_VALUE = LANES;

      wire [LIST_W:0] survivor;
      wire            live;

      assign survivor = LANES_VALUE * {{(LIST_W + 1 - PHASE_W) {1'b0}}, phase_key} + LANE_VALUE;
      assign live = survivor < {1'b0, count_key};
      assign key_valid[unit] = (kind_key == KIND_ROOT) ? 1'b1
                             : ordered_key ? FIRST && live
                             : live && (!ONLY_FIRST || phase_key == {PHASE_W{1'b0}});
    end
  endgenerate

  // Form the words
  wire                    bypass_word;
  reg  [ UNITS*PED_W-1:0] ped_word_reg;
  wire [UNITS*WORD_W-1:0] word_bus;

  assign bypass_word = kind_word == KIND_BYPASS;

  always @(posedge clk) begin
    ped_word_reg <= ped_bus;
  end

  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_word
      localparam LANE = (unit < 4) ? 0 : (unit - 2) / 2;

      wire [PAIR_W-1:0] pair;

      assign pair = bypass_word ? {PAIR_W{1'b0}} : pair_word[unit*PAIR_W+:PAIR_W];

      if (LEVEL > 0) begin : g_path
        reg [PATH_W-1:0] path;
        integer phase;

        always @(*) begin
          path = {PATH_W{1'b0}};
          for (phase = 0; phase < PHASES; phase = phase + 1) begin
            if (phase_word == phase[PHASE_W-1:0] && LANES * phase + LANE < SURVIVORS) begin
              path = ring_rdata[(LANES*phase+LANE)*PATH_W+:PATH_W];
            end
          end
        end

        assign word_bus[unit*WORD_W+:WORD_W] = {pair, path, ped_word_reg[unit*PED_W+:PED_W]};
      end else begin : g_root
        assign word_bus[unit*WORD_W+:WORD_W] = {pair, ped_word_reg[unit*PED_W+:PED_W]};
      end
    end
  endgenerate

  // Select the children
  wire [KEEP*WORD_W-1:0] kept;

  hmd_kbest_sel #(
      .BATCH (UNITS),
      .KEEP  (KEEP),
      .MERGE (MERGE),
      .KEY_W (PED_W),
      .WORD_W(WORD_W)
  ) u_sel (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (launch_key),
      .s_first    (phase_key == {PHASE_W{1'b0}}),
      .s_ordered  (ordered_key),
      .s_key      (ped_bus),
      .s_key_valid(key_valid),
      .s_word     (word_bus),
      .m_word     (kept)
  );

  generate
    for (row = 0; row < KEEP_MAX; row = row + 1) begin : g_row
      if (row < KEEP) begin : g_kept
        assign m_list[row*SV_W+:SV_W] = {{(SV_W - WORD_W) {1'b0}}, kept[row*WORD_W+:WORD_W]};
      end else begin : g_empty
        assign m_list[row*SV_W+:SV_W] = {SV_W{1'b0}};
      end
    end
  endgenerate

  // Count the survivors
  wire [  LIST_W:0] children_word;
  reg  [LIST_W-1:0] count_next;
  reg  [LIST_W-1:0] count_reg;
  reg  [   Y_W-1:0] y_reg;
  reg  [ TAG_W-1:0] tag_reg;
  reg               entry_reg;

  assign children_word = {count_out, 1'b0} + FIRST_CHILDREN;

  always @(*) begin
    case (kind_out)
      KIND_ROOT: count_next = ROOT_COUNT;
      KIND_MIDDLE: begin
        if (children_word > KEEP_VALUE) begin
          count_next = KEEP_VALUE[LIST_W-1:0];
        end else begin
          count_next = children_word[LIST_W-1:0];
        end
      end
      default:   count_next = count_out;
    endcase
  end

  always @(posedge clk) begin
    count_reg <= count_next;
    entry_reg <= entry_out;
  end

  // Take ỹ and the tag
  always @(posedge clk) begin
    if (launch_word && phase_word == PHASE_LAST) begin
      y_reg   <= ring_rdata[RING_W-TAG_W-Y_W+:Y_W];
      tag_reg <= ring_rdata[RING_W-TAG_W+:TAG_W];
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];
  assign m_count = count_reg;
  assign m_y     = y_reg;
  assign m_entry = entry_reg;
  assign m_tag   = tag_reg;

  // Tie off unread taps
  wire unused_level;
  assign unused_level = ^{side_taps[LATENCY*SIDE_W-1:(LATENCY-1)*SIDE_W], launch_taps[LATENCY-1]};

  generate
    if (LEVEL == 0) begin : g_no_split
      wire unused_split;
      assign unused_split = ^{phase_pair, phase_square};
    end
  endgenerate

endmodule
