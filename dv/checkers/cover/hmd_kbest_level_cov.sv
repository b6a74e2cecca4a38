// K-best level cover points

`include "hmd_defs.vh"

// The cover points read the level's steps through its tap buses, tap k
// being the phase that started k cycles ago. The squares include the
// rounding half on both I values, so a difference of two squares on one axis
// is the growth of the squared distance from the nearest level to its
// neighbour.
module hmd_kbest_level_cov #(
    parameter int LEVEL = 0,
    parameter int LATENCY = 20,
    parameter int SIDE_W = 12,
    parameter int SIDE_ENTRY = 0,
    parameter int SIDE_PHASE = 1,
    parameter int SIDE_COUNT = 5,
    parameter int CYCLE_ESTIMATE = 7,
    parameter int CYCLE_SQUARE = 10,
    parameter int LANES = 3,
    parameter int PHASES = 4,
    parameter int PHASE_W = 2,
    parameter int UNITS = 8,
    // Derived, leave at default
    parameter int CHILDREN = (LEVEL == 0) ? 4 : (LEVEL == 1) ? 10 : 2 * `HMD_KB_K + 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [             LATENCY-1:0] launch_taps,
    input logic [      LATENCY*SIDE_W-1:0] side_taps,
    input logic [    2*`HMD_KB_LIST_W-1:0] c_layers,
    input logic [       2*`HMD_KB_C_W-1:0] c_rows,
    input logic [                     1:0] mod,
    input logic                            launch_key,
    input logic [               PHASE_W-1:0] phase_key,
    input logic [                     1:0] kind_key,
    input logic [      `HMD_KB_LIST_W-1:0] count_key,
    input logic [UNITS*`HMD_KB_PED_W-1:0] ped_bus,
    input logic [               UNITS-1:0] key_valid,
    input logic [LANES*`HMD_KB_LEVEL_W-1:0] near_i_bus,
    input logic [LANES*`HMD_KB_LEVEL_W-1:0] near_q_bus,
    input logic [               LANES-1:0] pick_late_bus,
    input logic [            LANES*34-1:0] near_square_i_bus,
    input logic [            LANES*34-1:0] near_square_q_bus,
    input logic [            LANES*34-1:0] neighbour_square_i_bus,
    input logic [            LANES*34-1:0] neighbour_square_q_bus
);

  localparam int LIST_W = `HMD_KB_LIST_W;
  localparam int LEVEL_W = `HMD_KB_LEVEL_W;
  localparam int PED_W = `HMD_KB_PED_W;
  localparam logic [1:0] KIND_MIDDLE = 2'd0;
  localparam logic [33:0] GROWTH_EDGE = 34'd1 << 22;

  function automatic logic [LIST_W-1:0] layers_of(input logic entry);
    layers_of = entry ? c_layers[2*LIST_W-1:LIST_W] : c_layers[LIST_W-1:0];
  endfunction

  function automatic logic [LEVEL_W-1:0] top_of(input logic [1:0] code);
    case (code)
      `HMD_MOD_QPSK:  top_of = 5'd1;
      `HMD_MOD_QAM16: top_of = 5'd3;
      `HMD_MOD_QAM64: top_of = 5'd7;
      default:        top_of = 5'd15;
    endcase
  endfunction

  // Side fields and nearest levels of the steps
  logic                        entry_estimate;
  logic                        entry_square;
  logic [           PHASE_W-1:0] phase_square;
  logic [          LIST_W-1:0] count_square;
  logic [LANES*LEVEL_W-1:0] near_i_old_reg;
  logic [LANES*LEVEL_W-1:0] near_q_old_reg;

  assign entry_estimate = side_taps[CYCLE_ESTIMATE*SIDE_W+SIDE_ENTRY];
  assign entry_square   = side_taps[CYCLE_SQUARE*SIDE_W+SIDE_ENTRY];
  assign phase_square   = side_taps[CYCLE_SQUARE*SIDE_W+SIDE_PHASE+:PHASE_W];
  assign count_square   = (LEVEL == 0) ? LIST_W'(1) : side_taps[CYCLE_SQUARE*SIDE_W+SIDE_COUNT+:LIST_W];

  always_ff @(posedge clk) begin
    near_i_old_reg <= near_i_bus;
    near_q_old_reg <= near_q_bus;
  end

  // Element searched at this level
  logic searched_estimate;
  logic searched_square;
  logic middle_square;
  logic [LEVEL_W-1:0] top_square;

  assign searched_estimate = launch_taps[CYCLE_ESTIMATE] && (layers_of(entry_estimate) > LIST_W'(LEVEL));
  assign searched_square   = launch_taps[CYCLE_SQUARE] && (layers_of(entry_square) > LIST_W'(LEVEL));
  assign middle_square     = searched_square && (LEVEL > 0) && (layers_of(entry_square) > LIST_W'(LEVEL + 1));
  assign top_square        = top_of(c_rows[entry_square*`HMD_KB_C_W+`HMD_KB_C_MOD_LSB+:2]);

  // Two-child rule, edge clips and clipped estimates
  logic two_child_i;
  logic two_child_q;
  logic two_child_tie;
  logic edge_i;
  logic edge_q;
  logic clip_b_i;
  logic clip_b_q;

  always_comb begin
    logic [33:0] growth_i;
    logic [33:0] growth_q;
    logic [33:0] clipped;
    logic [LEVEL_W-1:0] near_i;
    logic [LEVEL_W-1:0] near_q;

    two_child_i   = 1'b0;
    two_child_q   = 1'b0;
    two_child_tie = 1'b0;
    edge_i        = 1'b0;
    edge_q        = 1'b0;
    clip_b_i      = 1'b0;
    clip_b_q      = 1'b0;
    clipped       = 34'(17'd65536 - 17'(top_square) * 17'd1024) * 34'(17'd65536 - 17'(top_square) * 17'd1024);
    for (int s = 0; s < LANES; s++) begin
      int survivor;

      survivor = LANES * int'(phase_square) + s;
      growth_i = neighbour_square_i_bus[s*34+:34] - near_square_i_bus[s*34+:34];
      growth_q = neighbour_square_q_bus[s*34+:34] - near_square_q_bus[s*34+:34];
      near_i   = near_i_old_reg[s*LEVEL_W+:LEVEL_W];
      near_q   = near_q_old_reg[s*LEVEL_W+:LEVEL_W];
      if (middle_square && survivor > 0 && survivor < int'(count_square)) begin
        two_child_i   |= pick_late_bus[s] && (growth_i != growth_q);
        two_child_q   |= !pick_late_bus[s];
        two_child_tie |= pick_late_bus[s] && (growth_i == growth_q);
      end
      if (searched_square && survivor < int'(count_square)) begin
        edge_i   |= (near_i == top_square && growth_i >= GROWTH_EDGE)
                 || (near_i == -top_square && growth_i > GROWTH_EDGE);
        edge_q   |= (near_q == top_square && growth_q >= GROWTH_EDGE)
                 || (near_q == -top_square && growth_q > GROWTH_EDGE);
        clip_b_i |= (near_i == top_square || near_i == -top_square)
                 && (near_square_i_bus[s*34+:34] - 34'd2048 == clipped);
        clip_b_q |= (near_q == top_square || near_q == -top_square)
                 && (near_square_q_bus[s*34+:34] == clipped);
      end
    end
  end

  // Kept children of a middle level
  // The keys of an element's phases are gathered by child number, and the
  // ties among all of them are looked for in the cycle after its last phase.
  logic [PED_W-1:0] key_store   [CHILDREN];
  logic             valid_store [CHILDREN];
  logic             complete_reg;
  logic             middle_full_reg;
  logic             middle_full;
  logic             middle_tie;

  always_ff @(posedge clk) begin
    if (launch_key) begin
      for (int unit = 0; unit < UNITS; unit++) begin
        int child;

        // Units 2 and 3 are idle after the first phase
        child = (phase_key == '0) ? unit : 6 * int'(phase_key) + ((unit < 2) ? unit + 2 : unit);
        if (child < CHILDREN && (phase_key == '0 || unit < 2 || unit > 3)) begin
          key_store[child]   <= ped_bus[unit*PED_W+:PED_W];
          valid_store[child] <= key_valid[unit];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      complete_reg <= 1'b0;
    end else begin
      complete_reg <= launch_key && int'(phase_key) == PHASES - 1;
    end
    middle_full_reg <= (kind_key == KIND_MIDDLE) && (LEVEL >= 2) && (count_key == LIST_W'(`HMD_KB_K));
  end

  always_comb begin
    middle_tie  = 1'b0;
    middle_full = complete_reg && middle_full_reg;
    for (int i = 0; i < CHILDREN; i++) begin
      middle_full &= valid_store[i];
      for (int j = i + 1; j < CHILDREN; j++) begin
        middle_tie |= valid_store[i] && valid_store[j] && (key_store[i] == key_store[j]);
      end
    end
  end

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Every modulation on a level
  c_kb_level_qpsk :
  cover property (searched_estimate && mod == `HMD_MOD_QPSK);

  c_kb_level_16qam :
  cover property (searched_estimate && mod == `HMD_MOD_QAM16);

  c_kb_level_64qam :
  cover property (searched_estimate && mod == `HMD_MOD_QAM64);

  c_kb_level_256qam :
  cover property (searched_estimate && mod == `HMD_MOD_QAM256);

  // 10 of 22 kept, a PED tie among them
  c_kb_keep_10_of_22_tie :
  cover property (middle_full && middle_tie);

  // Two-child rule
  c_kb_two_child_i :
  cover property (two_child_i);

  c_kb_two_child_q :
  cover property (two_child_q);

  c_kb_two_child_tie :
  cover property (two_child_tie);

  // Neighbour clipped at the edge
  c_kb_edge_i :
  cover property (edge_i);

  c_kb_edge_q :
  cover property (edge_q);

  // Estimate clipped at ±2^16
  c_kb_b_clip_i :
  cover property (clip_b_i);

  c_kb_b_clip_q :
  cover property (clip_b_q);

endmodule

bind hmd_kbest_level hmd_kbest_level_cov #(
    .LEVEL         (LEVEL),
    .LATENCY       (LATENCY),
    .SIDE_W        (SIDE_W),
    .SIDE_ENTRY    (SIDE_ENTRY),
    .SIDE_PHASE    (SIDE_PHASE),
    .SIDE_COUNT    (SIDE_COUNT),
    .CYCLE_ESTIMATE(CYCLE_ESTIMATE),
    .CYCLE_SQUARE  (CYCLE_SQUARE),
    .LANES         (LANES),
    .PHASES        (PHASES),
    .PHASE_W       (PHASE_W),
    .UNITS         (UNITS)
) u_level_cov (.*);
