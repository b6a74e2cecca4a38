// K-best level checker

`include "hmd_defs.vh"

module hmd_kbest_level_chk #(
    parameter int LEVEL   = 0,
    parameter int TAG_W   = 16,
    parameter int LATENCY = 20,
    parameter int PHASES  = 4,
    parameter int PHASE_W = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_valid,
    input logic [    `HMD_KB_LIST_W-1:0] s_count,
    input logic [`HMD_KB_LIST_BUS_W-1:0] s_list,
    input logic [                 255:0] s_y,
    input logic                          s_entry,
    input logic [             TAG_W-1:0] s_tag,
    input logic [     2*`HMD_KB_C_W-1:0] c_rows,
    input logic [  2*`HMD_KB_LIST_W-1:0] c_layers,
    input logic                          m_valid,
    input logic [    `HMD_KB_LIST_W-1:0] m_count,
    input logic [`HMD_KB_LIST_BUS_W-1:0] m_list,
    input logic [                 255:0] m_y,
    input logic                          m_entry,
    input logic [             TAG_W-1:0] m_tag,
    input logic                          start_reg,
    input logic [             PHASE_W-1:0] phase_reg,
    input logic                          launch_valid
);

  localparam int LIST_W = `HMD_KB_LIST_W;
  localparam int C_W = `HMD_KB_C_W;
  localparam int SV_W = `HMD_KB_SV_W;
  localparam int PED_W = `HMD_KB_PED_W;
  localparam int PAIR_W = `HMD_KB_SV_LEV_W;
  localparam int LEVEL_W = `HMD_KB_LEVEL_W;
  localparam int KEEP = `HMD_KB_K;
  localparam int SURVIVORS = (LEVEL == 0) ? 1 : (LEVEL == 1) ? 4 : KEEP;
  localparam int SHIFT_MAX = 39;
  localparam int FLIGHT_W = 4;

  typedef enum logic [1:0] {
    KIND_MIDDLE,
    KIND_LAST,
    KIND_ROOT,
    KIND_BYPASS
  } kind_t;

  // Classify the element as the level does, from its entry's layer count
  logic  [LIST_W-1:0] layers_in;
  logic  [   C_W-1:0] row_in;
  kind_t              kind_in;

  assign layers_in = c_layers[s_entry*LIST_W+:LIST_W];
  assign row_in    = c_rows[s_entry*C_W+:C_W];

  always_comb begin
    if (int'(layers_in) <= LEVEL) begin
      kind_in = KIND_BYPASS;
    end else if (LEVEL == 0) begin
      kind_in = KIND_ROOT;
    end else if (int'(layers_in) == LEVEL + 1) begin
      kind_in = KIND_LAST;
    end else begin
      kind_in = KIND_MIDDLE;
    end
  end

  // Elements are spaced and their inputs in range
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid |=> !s_valid [* (`HMD_KB_INTERVAL - 1)]);

  a_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid |-> layers_in >= 1 && int'(layers_in) <= `HMD_KB_MAX_LAYERS);

  a_count_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid |-> (LEVEL == 0) ? s_count == '0 : s_count >= 1 && int'(s_count) <= SURVIVORS);

  a_exponents :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && kind_in != KIND_BYPASS
      |-> int'(row_in[`HMD_KB_C_ED_LSB+:`HMD_KB_X_W]) <= SHIFT_MAX
          && int'(row_in[`HMD_KB_C_EV_LSB+:`HMD_KB_X_W]) <= SHIFT_MAX);

  // One phase a cycle from the cycle after s_valid
  // An element starts only on free lanes and runs its phases in order, so
  // the lanes take exactly one element per interval. Reset clears the start
  // and phase, so an s_valid or start from a cycle with rst_n low counts for
  // nothing.
  logic [PHASES:0] settled_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_reg <= '0;
    end else begin
      settled_reg <= {settled_reg[PHASES-1:0], 1'b1};
    end
  end

  a_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_reg == ($past(rst_n) && $past(s_valid)));

  a_phase_free :
  assert property (@(posedge clk) disable iff (!rst_n) start_reg |-> phase_reg == '0);

  a_launch :
  assert property (@(posedge clk) disable iff (!rst_n) launch_valid == (start_reg || phase_reg != '0));

  for (genvar phase = 1; phase < PHASES; phase++) begin : g_phase
    a_phase_order :
    assert property (@(posedge clk) disable iff (!rst_n) start_reg |-> ##phase phase_reg == PHASE_W'(phase));

    a_phase_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase_reg == PHASE_W'(phase) |-> settled_reg[phase-1] && $past(start_reg, phase));
  end

  a_phase_end :
  assert property (@(posedge clk) disable iff (!rst_n) start_reg |-> ##PHASES phase_reg == '0);

  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |=> !m_valid [* (`HMD_KB_INTERVAL - 1)]);

  // Constants hold still under the elements of their entry
  // The level classifies an element by a copy of c_layers a cycle behind, so
  // an entry's layer count, and with it its row, must also be stable in the
  // cycle of its element's s_valid.
  logic [FLIGHT_W-1:0] flight[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight[0] <= '0;
      flight[1] <= '0;
    end else begin
      for (int entry = 0; entry < 2; entry++) begin
        flight[entry] <= flight[entry] + FLIGHT_W'(s_valid && s_entry == 1'(entry))
                       - FLIGHT_W'(m_valid && m_entry == 1'(entry));
      end
    end
  end

  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    a_rows_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        flight[entry] != '0 || (s_valid && s_entry == 1'(entry))
        |-> $stable(
        c_rows[entry*C_W+:C_W]
    ) && $stable(
        c_layers[entry*LIST_W+:LIST_W]
    ));
  end

  // Fixed latency, side fields unchanged
  logic  [LATENCY-1:0] valid_pipe;
  logic                entry_pipe [LATENCY];
  logic  [  TAG_W-1:0] tag_pipe   [LATENCY];
  logic  [      255:0] y_pipe     [LATENCY];
  logic  [ LIST_W-1:0] count_pipe [LATENCY];
  kind_t               kind_pipe  [LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], s_valid};
    end
  end

  always_ff @(posedge clk) begin
    entry_pipe[0] <= s_entry;
    tag_pipe[0]   <= s_tag;
    y_pipe[0]     <= s_y;
    count_pipe[0] <= s_count;
    kind_pipe[0]  <= kind_in;
    for (int stage = 1; stage < LATENCY; stage++) begin
      entry_pipe[stage] <= entry_pipe[stage-1];
      tag_pipe[stage]   <= tag_pipe[stage-1];
      y_pipe[stage]     <= y_pipe[stage-1];
      count_pipe[stage] <= count_pipe[stage-1];
      kind_pipe[stage]  <= kind_pipe[stage-1];
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == valid_pipe[LATENCY-1]);

  a_side :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> m_entry == entry_pipe[LATENCY-1] && m_tag == tag_pipe[LATENCY-1]
                  && m_y == y_pipe[LATENCY-1]);

  // Survivor count out
  kind_t              kind_out;
  logic  [LIST_W-1:0] count_in_out;
  int                 count_expected;

  assign kind_out     = kind_pipe[LATENCY-1];
  assign count_in_out = count_pipe[LATENCY-1];

  always_comb begin
    case (kind_out)
      KIND_ROOT: count_expected = 4;
      KIND_MIDDLE:
      count_expected = (2 * int'(count_in_out) + 2 > KEEP) ? KEEP : 2 * int'(count_in_out) + 2;
      default: count_expected = int'(count_in_out);
    endcase
  end

  a_count_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> int'(m_count) == count_expected && int'(m_count) <= KEEP);

  // Kept lists are sorted, and their levels are odd and in range
  logic [1:0] mod_out;
  int         top_level;
  logic       kept;
  logic       sorted;

  assign mod_out   = c_rows[m_entry*C_W+`HMD_KB_C_MOD_LSB+:2];
  assign top_level = (2 << mod_out) - 1;
  assign kept      = kind_out != KIND_BYPASS;
  assign sorted    = kind_out == KIND_ROOT || kind_out == KIND_MIDDLE;

  for (genvar row = 0; row < KEEP; row++) begin : g_row
    logic signed [LEVEL_W-1:0] level_i;
    logic signed [LEVEL_W-1:0] level_q;

    assign level_i = m_list[row*SV_W+PED_W+LEVEL*PAIR_W+:LEVEL_W];
    assign level_q = m_list[row*SV_W+PED_W+LEVEL*PAIR_W+LEVEL_W+:LEVEL_W];

    if (row + 1 < KEEP) begin : g_order
      logic signed [PED_W-1:0] ped;

      assign ped = m_list[row*SV_W+:PED_W];

      a_sorted :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_valid && sorted && row + 1 < int'(m_count)
          |-> ped <= $signed(
          m_list[(row+1)*SV_W+:PED_W]
      ));
    end

    a_level_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_valid && kept && row < int'(m_count)
        |-> level_i[0] && level_q[0] && int'(level_i) <= top_level && int'(level_i) >= -top_level
            && int'(level_q) <= top_level && int'(level_q) >= -top_level);

    for (genvar above = 0; above < LEVEL; above++) begin : g_above
      a_level_odd :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_valid && kept && row < int'(m_count)
          |-> m_list[row*SV_W+PED_W+above*PAIR_W] && m_list[row*SV_W+PED_W+above*PAIR_W+LEVEL_W]);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{s_list, row_in, m_list, settled_reg};

endmodule

bind hmd_kbest_level hmd_kbest_level_chk #(
    .LEVEL  (LEVEL),
    .TAG_W  (TAG_W),
    .LATENCY(LATENCY),
    .PHASES (PHASES),
    .PHASE_W(PHASE_W)
) u_kbest_level_chk (.*);
