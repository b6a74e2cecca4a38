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
  localparam C_W = `HMD_KB_C_W;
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
  localparam STORED = (LEVEL > 0) ? SURVIVORS : 0;
  localparam STORED_W = PED_W + PATH_W;
  localparam RING_W = STORED * STORED_W + Y_W + TAG_W;
  localparam MULTIPLE_W = RS_W + 4;
  localparam MULTIPLES_W = (LEVEL > 0 ? LEVEL : 1) * 2 * 8 * MULTIPLE_W;
  localparam PAIRS_W = (LEVEL > 0 ? LEVEL : 1) * PAIR_W;
  localparam SQUARE_W = 34;
  localparam K_W = 5;
  localparam SCALAR_W = C_W - `HMD_KB_C_GI_LSB;
  localparam SCALAR_GI_LSB = 0;
  localparam SCALAR_K_LSB = `HMD_KB_C_K_LSB - `HMD_KB_C_GI_LSB;
  localparam SCALAR_MD_LSB = `HMD_KB_C_MD_LSB - `HMD_KB_C_GI_LSB;
  localparam SCALAR_ED_LSB = `HMD_KB_C_ED_LSB - `HMD_KB_C_GI_LSB;
  localparam SCALAR_MV_LSB = `HMD_KB_C_MV_LSB - `HMD_KB_C_GI_LSB;
  localparam SCALAR_EV_LSB = `HMD_KB_C_EV_LSB - `HMD_KB_C_GI_LSB;
  localparam SCALAR_MOD_LSB = `HMD_KB_C_MOD_LSB - `HMD_KB_C_GI_LSB;
  localparam HALF_W = `HMD_KB_T_W + 11;
  localparam [X_W-1:0] SHIFT_TOP = 6'd39;

  // Cycles after s_valid at which the steps read their inputs
  localparam CYCLE_GAIN = 5;
  localparam CYCLE_ESTIMATE = 7;
  localparam CYCLE_PAIR = 9;
  localparam CYCLE_SQUARE = 10;
  localparam CYCLE_METRIC = 11;
  localparam CYCLE_PARENT = 12;
  localparam CYCLE_SHIFT = 13;
  localparam CYCLE_KEY = 14;
  localparam CYCLE_WORD = 15;
  localparam LATENCY = 16;

  // Elements in flight, one ring slot each
  localparam SLOTS = LATENCY / `HMD_KB_INTERVAL;
  localparam SLOT_W = $clog2(SLOTS);

  localparam [1:0] KIND_MIDDLE = 2'd0;
  localparam [1:0] KIND_LAST = 2'd1;
  localparam [1:0] KIND_ROOT = 2'd2;
  localparam [1:0] KIND_BYPASS = 2'd3;
  localparam [LIST_W:0] LEVEL_VALUE = LEVEL[LIST_W:0];
  localparam [LIST_W:0] KEEP_VALUE = KEEP_MAX;
  localparam [LIST_W-1:0] ROOT_COUNT = 4;
  localparam [LIST_W:0] FIRST_CHILDREN = 2;

  localparam SIDE_W = LIST_W + 2 + SLOT_W + 1;
  localparam SIDE_ENTRY = 0;
  localparam SIDE_SLOT = 1;
  localparam SIDE_KIND = 1 + SLOT_W;
  localparam SIDE_COUNT = 3 + SLOT_W;

  genvar entry;
  genvar level;
  genvar part;
  genvar survivor;
  genvar child;
  genvar row;

  // Classify the element by the layer count of its entry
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

  // Carry valid and side fields along the pipeline
  reg  [           LATENCY-1:0] valid_pipe_reg;
  reg  [(LATENCY-1)*SIDE_W-1:0] side_pipe_reg;
  reg  [            SLOT_W-1:0] write_slot_reg;
  wire [            SIDE_W-1:0] side_in;

  assign side_in = {s_count, kind_in, write_slot_reg, s_entry};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
      write_slot_reg <= {SLOT_W{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], s_valid};
      if (s_valid) begin
        write_slot_reg <= write_slot_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    side_pipe_reg <= {side_pipe_reg[(LATENCY-2)*SIDE_W-1:0], side_in};
  end

  // Pick the side fields of each step
  wire              entry_gain;
  wire              entry_estimate;
  wire              entry_square;
  wire              entry_metric;
  wire              entry_shift;
  wire              entry_word;
  wire [SLOT_W-1:0] slot_pair;
  wire [SLOT_W-1:0] slot_parent;
  wire [SLOT_W-1:0] slot_key;
  wire [       1:0] kind_key;
  wire [       1:0] kind_word;
  wire [LIST_W-1:0] count_key;
  wire [LIST_W-1:0] count_word;

  assign entry_gain     = side_pipe_reg[(CYCLE_GAIN-2)*SIDE_W+SIDE_ENTRY];
  assign entry_estimate = side_pipe_reg[(CYCLE_ESTIMATE-2)*SIDE_W+SIDE_ENTRY];
  assign entry_square   = side_pipe_reg[(CYCLE_SQUARE-2)*SIDE_W+SIDE_ENTRY];
  assign entry_metric   = side_pipe_reg[(CYCLE_METRIC-2)*SIDE_W+SIDE_ENTRY];
  assign entry_shift    = side_pipe_reg[(CYCLE_SHIFT-2)*SIDE_W+SIDE_ENTRY];
  assign entry_word     = side_pipe_reg[(CYCLE_WORD-1)*SIDE_W+SIDE_ENTRY];
  assign slot_pair      = side_pipe_reg[(CYCLE_PAIR-1)*SIDE_W+SIDE_SLOT+:SLOT_W];
  assign slot_parent    = side_pipe_reg[(CYCLE_PARENT-2)*SIDE_W+SIDE_SLOT+:SLOT_W];
  assign slot_key       = side_pipe_reg[(CYCLE_KEY-1)*SIDE_W+SIDE_SLOT+:SLOT_W];
  assign kind_key       = side_pipe_reg[(CYCLE_KEY-1)*SIDE_W+SIDE_KIND+:2];
  assign kind_word      = side_pipe_reg[(CYCLE_WORD-1)*SIDE_W+SIDE_KIND+:2];
  assign count_key      = side_pipe_reg[(CYCLE_KEY-1)*SIDE_W+SIDE_COUNT+:LIST_W];
  assign count_word     = side_pipe_reg[(CYCLE_WORD-1)*SIDE_W+SIDE_COUNT+:LIST_W];

  // Copy the scalar constants of both entries
  // An entry's constants hold still while any of its elements is in the
  // search, so copies one cycle behind c_rows serve every step, and no step
  // starts from an input port.
  reg [2*SCALAR_W-1:0] scalars_reg;

  always @(posedge clk) begin
    scalars_reg <= {c_rows[C_W+`HMD_KB_C_GI_LSB+:SCALAR_W], c_rows[`HMD_KB_C_GI_LSB+:SCALAR_W]};
  end

  // Read the constants of each step's entry a cycle ahead of the step
  // The entry bits above are those of the cycle before each step, so the
  // selected constants and the values formed from them are registered, and
  // every step starts from a register that all survivors share.
  wire [SCALAR_W-1:0] row_gain;
  wire [SCALAR_W-1:0] row_estimate;
  wire [SCALAR_W-1:0] row_square;
  wire [SCALAR_W-1:0] row_metric;
  wire [SCALAR_W-1:0] row_shift;

  assign row_gain     = scalars_reg[entry_gain*SCALAR_W+:SCALAR_W];
  assign row_estimate = scalars_reg[entry_estimate*SCALAR_W+:SCALAR_W];
  assign row_square   = scalars_reg[entry_square*SCALAR_W+:SCALAR_W];
  assign row_metric   = scalars_reg[entry_metric*SCALAR_W+:SCALAR_W];
  assign row_shift    = scalars_reg[entry_shift*SCALAR_W+:SCALAR_W];

  wire [   K_W-1:0] gain_round;
  reg  [  GI_W-1:0] gain_reg;
  reg  [HALF_W-1:0] half_reg;
  reg  [   K_W-1:0] gain_shift_reg;
  reg  [       1:0] mod_reg;
  reg  [   M_W-1:0] noise_gain_reg;
  reg  [   M_W-1:0] metric_gain_reg;
  reg  [   X_W-1:0] noise_shift_reg;
  reg  [   X_W-1:0] metric_shift_reg;

  assign gain_round = row_gain[SCALAR_K_LSB+:K_W];

  always @(posedge clk) begin
    gain_reg <= row_gain[SCALAR_GI_LSB+:GI_W];
    half_reg         <= (gain_round == {K_W{1'b0}}) ? {HALF_W{1'b0}}
                                                    : ({{(HALF_W - 1) {1'b0}}, 1'b1} << (gain_round - 1'b1));
    gain_shift_reg <= row_estimate[SCALAR_K_LSB+:K_W];
    mod_reg <= row_estimate[SCALAR_MOD_LSB+:2];
    noise_gain_reg <= row_square[SCALAR_MV_LSB+:M_W];
    metric_gain_reg <= row_metric[SCALAR_MD_LSB+:M_W];
    noise_shift_reg <= SHIFT_TOP - row_metric[SCALAR_EV_LSB+:X_W];
    metric_shift_reg <= SHIFT_TOP - row_shift[SCALAR_ED_LSB+:X_W];
  end

  // Form the odd multiples of Rs for both entries
  // The tables are registered from c_rows every cycle, so the first step
  // can start in the cycle of s_valid.
  wire [2*MULTIPLES_W-1:0] multiples_bus;
  wire [  MULTIPLES_W-1:0] multiples;

  generate
    if (LEVEL > 0) begin : g_tables
      for (entry = 0; entry < 2; entry = entry + 1) begin : g_entry
        for (level = 0; level < LEVEL; level = level + 1) begin : g_level
          for (part = 0; part < 2; part = part + 1) begin : g_part
            localparam RS_LSB = entry * C_W + `HMD_KB_C_RS_LSB + (2 * level + part) * RS_W;

            wire signed [  MULTIPLE_W-1:0] one;
            wire signed [  MULTIPLE_W-1:0] two;
            wire signed [  MULTIPLE_W-1:0] four;
            wire signed [  MULTIPLE_W-1:0] eight;
            wire signed [  MULTIPLE_W-1:0] sixteen;
            reg         [8*MULTIPLE_W-1:0] multiples_reg;

            assign one     = {{(MULTIPLE_W - RS_W) {c_rows[RS_LSB+RS_W-1]}}, c_rows[RS_LSB+:RS_W]};
            assign two     = one <<< 1;
            assign four    = one <<< 2;
            assign eight   = one <<< 3;
            assign sixteen = one <<< 4;

            always @(posedge clk) begin
              multiples_reg <= {
                sixteen - one,
                eight + four + one,
                eight + two + one,
                eight + one,
                eight - one,
                four + one,
                two + one,
                one
              };
            end

            assign multiples_bus[entry*MULTIPLES_W+(2*level+part)*8*MULTIPLE_W+:8*MULTIPLE_W] = multiples_reg;
          end
        end
      end
    end else begin : g_no_tables
      assign multiples_bus = {(2 * MULTIPLES_W) {1'b0}};
    end
  endgenerate

  assign multiples = s_entry ? multiples_bus[2*MULTIPLES_W-1:MULTIPLES_W] : multiples_bus[MULTIPLES_W-1:0];

  // Targets and estimates of the survivors
  wire [ SURVIVORS*LEVEL_W-1:0] near_i_bus;
  wire [ SURVIVORS*LEVEL_W-1:0] near_q_bus;
  wire [ SURVIVORS*LEVEL_W-1:0] neighbour_i_bus;
  wire [ SURVIVORS*LEVEL_W-1:0] neighbour_q_bus;
  wire [         SURVIVORS-1:0] pick_bus;
  wire [         SURVIVORS-1:0] pick_late_bus;
  wire [SURVIVORS*SQUARE_W-1:0] near_square_i_bus;
  wire [SURVIVORS*SQUARE_W-1:0] near_square_q_bus;
  wire [SURVIVORS*SQUARE_W-1:0] neighbour_square_i_bus;
  wire [SURVIVORS*SQUARE_W-1:0] neighbour_square_q_bus;

  generate
    for (survivor = 0; survivor < SURVIVORS; survivor = survivor + 1) begin : g_survivor
      wire [PAIRS_W-1:0] pairs;

      if (LEVEL > 0) begin : g_path
        assign pairs = s_list[survivor*SV_W+`HMD_KB_SV_LEV_LSB+:PATH_W];
      end else begin : g_root
        assign pairs = {PAIRS_W{1'b0}};
      end

      hmd_kbest_child_target #(
          .LEVEL(LEVEL)
      ) u_target (
          .clk               (clk),
          .pairs             (pairs),
          .y                 (s_y[LEVEL*2*IQ_W+:2*IQ_W]),
          .multiples         (multiples),
          .gain              (gain_reg),
          .half              (half_reg),
          .gain_shift        (gain_shift_reg),
          .mod               (mod_reg),
          .near_i            (near_i_bus[survivor*LEVEL_W+:LEVEL_W]),
          .near_q            (near_q_bus[survivor*LEVEL_W+:LEVEL_W]),
          .neighbour_i       (neighbour_i_bus[survivor*LEVEL_W+:LEVEL_W]),
          .neighbour_q       (neighbour_q_bus[survivor*LEVEL_W+:LEVEL_W]),
          .pick_i            (pick_bus[survivor]),
          .pick_i_late       (pick_late_bus[survivor]),
          .near_square_i     (near_square_i_bus[survivor*SQUARE_W+:SQUARE_W]),
          .near_square_q     (near_square_q_bus[survivor*SQUARE_W+:SQUARE_W]),
          .neighbour_square_i(neighbour_square_i_bus[survivor*SQUARE_W+:SQUARE_W]),
          .neighbour_square_q(neighbour_square_q_bus[survivor*SQUARE_W+:SQUARE_W])
      );
    end
  endgenerate

  // Store the survivors, ỹ and the tag of the elements in flight
  // The PEDs are read a cycle ahead of CYCLE_PARENT and the rest a cycle
  // ahead of CYCLE_WORD. Elements
  // are at least 4 cycles apart, so the two reads never meet in a cycle and
  // a slot is written again only after its element has left.
  wire [RING_W-1:0] ring_wdata;
  wire [RING_W-1:0] ring_rdata;
  wire              ring_re;
  wire [SLOT_W-1:0] ring_raddr;

  generate
    for (survivor = 0; survivor < STORED; survivor = survivor + 1) begin : g_store
      assign ring_wdata[survivor*STORED_W+:STORED_W] = {
        s_list[survivor*SV_W+`HMD_KB_SV_LEV_LSB+:PATH_W], s_list[survivor*SV_W+:PED_W]
      };
    end
  endgenerate

  assign ring_wdata[STORED*STORED_W+:Y_W+TAG_W] = {s_tag, s_y};
  assign ring_re = valid_pipe_reg[CYCLE_PARENT-2] || valid_pipe_reg[CYCLE_KEY-1];
  assign ring_raddr = valid_pipe_reg[CYCLE_PARENT-2] ? slot_parent : slot_key;

  hmd_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(RING_W)
  ) u_ring (
      .clk  (clk),
      .we   (s_valid),
      .waddr(write_slot_reg),
      .wdata(ring_wdata),
      .re   (ring_re),
      .raddr(ring_raddr),
      .rdata(ring_rdata)
  );

  // Children of the survivors
  // Slots 0 to 3 are the four children of survivor 0, and slots 2s + 2 and
  // 2s + 3 the two children of survivor s. Child numbers are slot numbers at
  // a middle level, and a last or bypass level uses slots 0 and 2s + 2.
  wire [CHILDREN*PAIR_W-1:0] pair_bus;
  wire [ CHILDREN*PED_W-1:0] ped_bus;
  wire [PAIR_W*CHILDREN-1:0] pair_read;

  generate
    for (child = 0; child < CHILDREN; child = child + 1) begin : g_child
      localparam PARENT = (child < 4) ? 0 : (child - 4) / 2 + 1;
      localparam SHAPE = (child < 4) ? child : (child % 2 == 0) ? 0 : 4;
      localparam FIXED_I = (SHAPE == 1) || (SHAPE == 3);
      localparam FIXED_Q = (SHAPE == 2) || (SHAPE == 3);

      wire                neighbour_i;
      wire                neighbour_q;
      wire                neighbour_i_late;
      wire                neighbour_q_late;
      wire [SQUARE_W-1:0] square_i;
      wire [SQUARE_W-1:0] square_q;
      wire [   PED_W-1:0] parent_ped;

      // Take the neighbour on each axis as the shape says
      assign neighbour_i = FIXED_I || (SHAPE == 4 && pick_bus[PARENT]);
      assign neighbour_q = FIXED_Q || (SHAPE == 4 && !pick_bus[PARENT]);
      assign neighbour_i_late = FIXED_I || (SHAPE == 4 && pick_late_bus[PARENT]);
      assign neighbour_q_late = FIXED_Q || (SHAPE == 4 && !pick_late_bus[PARENT]);

      assign pair_bus[child*PAIR_W+:LEVEL_W] = neighbour_i ? neighbour_i_bus[PARENT*LEVEL_W+:LEVEL_W]
                                                           : near_i_bus[PARENT*LEVEL_W+:LEVEL_W];
      assign pair_bus[child*PAIR_W+LEVEL_W+:LEVEL_W] = neighbour_q
                                                     ? neighbour_q_bus[PARENT*LEVEL_W+:LEVEL_W]
                                                     : near_q_bus[PARENT*LEVEL_W+:LEVEL_W];
      assign square_i = neighbour_i_late ? neighbour_square_i_bus[PARENT*SQUARE_W+:SQUARE_W]
                                         : near_square_i_bus[PARENT*SQUARE_W+:SQUARE_W];
      assign square_q = neighbour_q_late ? neighbour_square_q_bus[PARENT*SQUARE_W+:SQUARE_W]
                                         : near_square_q_bus[PARENT*SQUARE_W+:SQUARE_W];

      if (LEVEL > 0) begin : g_parent
        assign parent_ped = ring_rdata[PARENT*STORED_W+:PED_W];
      end else begin : g_root
        assign parent_ped = {PED_W{1'b0}};
      end

      hmd_kbest_child u_child (
          .clk         (clk),
          .pair        (pair_bus[child*PAIR_W+:PAIR_W]),
          .square_i    (square_i),
          .square_q    (square_q),
          .noise_gain  (noise_gain_reg),
          .metric_gain (metric_gain_reg),
          .noise_shift (noise_shift_reg),
          .metric_shift(metric_shift_reg),
          .parent_ped  (parent_ped),
          .ped         (ped_bus[child*PED_W+:PED_W])
      );
    end
  endgenerate

  // Hold the level pairs until the words are formed
  hmd_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(CHILDREN * PAIR_W)
  ) u_pairs (
      .clk  (clk),
      .we   (valid_pipe_reg[CYCLE_PAIR-1]),
      .waddr(slot_pair),
      .wdata(pair_bus),
      .re   (valid_pipe_reg[CYCLE_KEY-1]),
      .raddr(slot_key),
      .rdata(pair_read)
  );

  // Form the keys
  // A last or bypass level keeps its list order, so its keys are all zero
  // and the selection orders by child number alone.
  wire                      ordered_key;
  wire [CHILDREN*PED_W-1:0] key_bus;
  wire [      CHILDREN-1:0] key_valid;
  reg  [CHILDREN*PED_W-1:0] ped_word_reg;

  assign ordered_key = (kind_key == KIND_LAST) || (kind_key == KIND_BYPASS);
  assign key_bus     = ordered_key ? {(CHILDREN * PED_W) {1'b0}} : ped_bus;

  generate
    for (child = 0; child < CHILDREN; child = child + 1) begin : g_key
      localparam PARENT = (child < 4) ? 0 : (child - 4) / 2 + 1;
      localparam [LIST_W:0] CHILD_VALUE = child;
      localparam [LIST_W:0] PARENT_VALUE = PARENT;
      localparam FIRST = (child == 0) || (child >= 4 && child % 2 == 0);

      wire middle_valid;
      wire ordered_valid;

      assign middle_valid = CHILD_VALUE < {count_key, 1'b0} + FIRST_CHILDREN;
      assign ordered_valid = FIRST && (PARENT_VALUE < {1'b0, count_key});
      assign key_valid[child] = (kind_key == KIND_ROOT) ? 1'b1
                              : ordered_key ? ordered_valid : middle_valid;
    end
  endgenerate

  always @(posedge clk) begin
    ped_word_reg <= ped_bus;
  end

  // Form the words
  // A word is the output survivor: the PED, the parent's levels and the
  // child's level pair at this level. A bypass word is the parent unchanged.
  wire                       bypass_word;
  wire [CHILDREN*WORD_W-1:0] word_bus;

  assign bypass_word = kind_word == KIND_BYPASS;

  generate
    for (child = 0; child < CHILDREN; child = child + 1) begin : g_word
      localparam PARENT = (child < 4) ? 0 : (child - 4) / 2 + 1;

      wire [PAIR_W-1:0] pair;

      assign pair = bypass_word ? {PAIR_W{1'b0}} : pair_read[child*PAIR_W+:PAIR_W];

      if (LEVEL > 0) begin : g_path
        wire [STORED_W-1:0] parent;

        assign parent = ring_rdata[PARENT*STORED_W+:STORED_W];
        assign word_bus[child*WORD_W+:WORD_W] = {
          pair,
          parent[PED_W+:PATH_W],
          bypass_word ? parent[PED_W-1:0] : ped_word_reg[child*PED_W+:PED_W]
        };
      end else begin : g_root
        assign word_bus[child*WORD_W+:WORD_W] = {pair, ped_word_reg[child*PED_W+:PED_W]};
      end
    end
  endgenerate

  // Select the kept children
  wire [KEEP*WORD_W-1:0] kept;

  hmd_kbest_sel #(
      .CHILDREN(CHILDREN),
      .KEEP    (KEEP),
      .KEY_W   (PED_W),
      .WORD_W  (WORD_W)
  ) u_sel (
      .clk        (clk),
      .s_key      (key_bus),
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

  // Count the survivors out
  wire [  LIST_W:0] children_word;
  reg  [LIST_W-1:0] count_next;
  reg  [LIST_W-1:0] count_reg;
  reg  [   Y_W-1:0] y_reg;
  reg  [ TAG_W-1:0] tag_reg;
  reg               entry_reg;

  assign children_word = {count_word, 1'b0} + FIRST_CHILDREN;

  always @(*) begin
    case (kind_word)
      KIND_ROOT: count_next = ROOT_COUNT;
      KIND_MIDDLE: begin
        if (children_word > KEEP_VALUE) begin
          count_next = KEEP_VALUE[LIST_W-1:0];
        end else begin
          count_next = children_word[LIST_W-1:0];
        end
      end
      default:   count_next = count_word;
    endcase
  end

  always @(posedge clk) begin
    count_reg <= count_next;
    y_reg     <= ring_rdata[STORED*STORED_W+:Y_W];
    tag_reg   <= ring_rdata[STORED*STORED_W+Y_W+:TAG_W];
    entry_reg <= entry_word;
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];
  assign m_count = count_reg;
  assign m_y     = y_reg;
  assign m_entry = entry_reg;
  assign m_tag   = tag_reg;

  // Tie off the fields that no step reads
  // Each step reads only its own fields of a row, level 0 has no Rs, and the
  // list is read up to the levels above this one and up to the survivors that
  // can reach it.
  wire unused_level;
  assign unused_level = ^{s_list, c_rows, row_gain, row_estimate, row_square, row_metric, row_shift};

endmodule
