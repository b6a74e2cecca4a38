// K-best level cover points

`include "hmd_defs.vh"

// A step of the level reads its inputs a fixed number of cycles after
// s_valid: the estimate at 6, the level pairs at 8, the squares at 9 and the
// keys at 14. The squares include the rounding half on both I values, so a
// difference of two squares on one axis is the growth of the squared
// distance from the nearest level to its neighbour.
module hmd_kbest_level_cov #(
    parameter int LEVEL = 0,
    // Derived, leave at default
    parameter int SURVIVORS = (LEVEL == 0) ? 1 : (LEVEL == 1) ? 4 : `HMD_KB_K,
    parameter int CHILDREN = (LEVEL == 0) ? 4 : 2 * SURVIVORS + 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [             `HMD_KB_LIST_W-1:0] s_count,
    input logic [                           15:0] valid_pipe_reg,
    input logic [           2*`HMD_KB_LIST_W-1:0] c_layers,
    input logic [              2*`HMD_KB_C_W-1:0] c_rows,
    input logic                                   entry_estimate,
    input logic                                   entry_square,
    input logic [                            1:0] mod,
    input logic [                            1:0] kind_key,
    input logic [             `HMD_KB_LIST_W-1:0] count_key,
    input logic [   CHILDREN*`HMD_KB_PED_W-1:0] key_bus,
    input logic [                 CHILDREN-1:0] key_valid,
    input logic [SURVIVORS*`HMD_KB_LEVEL_W-1:0] near_i_bus,
    input logic [SURVIVORS*`HMD_KB_LEVEL_W-1:0] near_q_bus,
    input logic [                SURVIVORS-1:0] pick_late_bus,
    input logic [             SURVIVORS*34-1:0] near_square_i_bus,
    input logic [             SURVIVORS*34-1:0] near_square_q_bus,
    input logic [             SURVIVORS*34-1:0] neighbour_square_i_bus,
    input logic [             SURVIVORS*34-1:0] neighbour_square_q_bus
);

  localparam int LIST_W = `HMD_KB_LIST_W;
  localparam int LEVEL_W = `HMD_KB_LEVEL_W;
  localparam int PED_W = `HMD_KB_PED_W;
  localparam int STEP_ESTIMATE = 6;
  localparam int STEP_SQUARE = 9;
  localparam int STEP_KEY = 14;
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

  // Survivor counts and nearest levels of the steps
  logic [       LIST_W-1:0] count_pipe_reg[16];
  logic [SURVIVORS*LEVEL_W-1:0] near_i_old_reg;
  logic [SURVIVORS*LEVEL_W-1:0] near_q_old_reg;

  always_ff @(posedge clk) begin
    count_pipe_reg[0] <= s_count;
    for (int k = 1; k < 16; k++) begin
      count_pipe_reg[k] <= count_pipe_reg[k-1];
    end
    near_i_old_reg <= near_i_bus;
    near_q_old_reg <= near_q_bus;
  end

  // Element searched at this level
  logic searched_estimate;
  logic searched_square;
  logic middle_square;
  logic [LIST_W-1:0] count_square;
  logic [LEVEL_W-1:0] top_square;

  assign searched_estimate = valid_pipe_reg[STEP_ESTIMATE-1] && (layers_of(entry_estimate) > LIST_W'(LEVEL));
  assign searched_square   = valid_pipe_reg[STEP_SQUARE-1] && (layers_of(entry_square) > LIST_W'(LEVEL));
  assign middle_square     = searched_square && (LEVEL > 0) && (layers_of(entry_square) > LIST_W'(LEVEL + 1));
  assign count_square      = (LEVEL == 0) ? LIST_W'(1) : count_pipe_reg[STEP_SQUARE-1];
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
    for (int s = 0; s < SURVIVORS; s++) begin
      growth_i = neighbour_square_i_bus[s*34+:34] - near_square_i_bus[s*34+:34];
      growth_q = neighbour_square_q_bus[s*34+:34] - near_square_q_bus[s*34+:34];
      near_i   = near_i_old_reg[s*LEVEL_W+:LEVEL_W];
      near_q   = near_q_old_reg[s*LEVEL_W+:LEVEL_W];
      if (middle_square && s > 0 && LIST_W'(s) < count_square) begin
        two_child_i   |= pick_late_bus[s] && (growth_i != growth_q);
        two_child_q   |= !pick_late_bus[s];
        two_child_tie |= pick_late_bus[s] && (growth_i == growth_q);
      end
      if (searched_square && LIST_W'(s) < count_square) begin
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
  logic middle_full;
  logic middle_tie;

  always_comb begin
    middle_tie = 1'b0;
    for (int i = 0; i < CHILDREN; i++) begin
      for (int j = i + 1; j < CHILDREN; j++) begin
        middle_tie |= key_valid[i] && key_valid[j] && (key_bus[i*PED_W+:PED_W] == key_bus[j*PED_W+:PED_W]);
      end
    end
  end

  assign middle_full = valid_pipe_reg[STEP_KEY-1] && (kind_key == KIND_MIDDLE) && (LEVEL >= 2)
                    && (count_key == LIST_W'(`HMD_KB_K)) && (&key_valid);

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

// The level taps the entry bit one cycle ahead of each step to register its
// constants, so the steps' own entry bits are taken from the side pipe here.
bind hmd_kbest_level hmd_kbest_level_cov #(
    .LEVEL(LEVEL)
) u_level_cov (
    .entry_estimate(side_pipe_reg[(CYCLE_ESTIMATE-1)*SIDE_W+SIDE_ENTRY]),
    .entry_square  (side_pipe_reg[(CYCLE_SQUARE-1)*SIDE_W+SIDE_ENTRY]),
    .mod           (mod_reg),
    .*
);
