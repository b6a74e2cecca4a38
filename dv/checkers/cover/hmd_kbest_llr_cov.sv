// K-best LLR cover points

`include "hmd_defs.vh"

// The lanes hold their LLRs at the output stage, where the phases are
// placed. Lane l of phase p forms level 2p + l. A bit is missing from the
// list when every candidate has the best candidate's label there, and the
// labels are the Gray labels of the arithmetic chapter.
module hmd_kbest_llr_cov (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        q0_valid,
    input logic [                                 1:0] q0_phase,
    input logic                                        hold_entry_reg,
    input logic [              `HMD_KB_LIST_W-1:0] hold_count_reg,
    input logic [          `HMD_KB_LIST_BUS_W-1:0] hold_list_reg,
    input logic                                        out_valid,
    input logic [                                 1:0] out_phase,
    input logic                                        out_entry,
    input logic [                                 3:0] out_layers,
    input logic [2*`HMD_KB_MAX_LAYERS*`HMD_KB_C_W-1:0] c_levels,
    input logic [                   2*`HMD_KB_G_W-1:0] c_groups,
    input logic [                               127:0] lane_bytes,
    input logic [                                15:0] lane_saturated
);

  localparam int C_W = `HMD_KB_C_W;
  localparam int SV_W = `HMD_KB_SV_W;
  localparam int LEV_W = `HMD_KB_SV_LEV_W;

  function automatic logic [1:0] mod_of(input logic entry, input logic [2:0] level);
    mod_of = c_levels[{entry, level}*C_W+`HMD_KB_C_MOD_LSB+:2];
  endfunction

  // Bits of a level in use
  function automatic logic [7:0] used_bits(input logic entry, input logic [2:0] level,
                                           input logic [3:0] layers);
    logic [7:0] bits;
    for (int i = 0; i < 8; i++) begin
      bits[i] = ({1'b0, level} < layers) && (i < 2 * int'(mod_of(entry, level)) + 2);
    end
    return bits;
  endfunction

  // Gray labels of an odd level n on one axis, from n >>> 1
  function automatic logic [3:0] labels(input logic [1:0] code, input logic [3:0] half_level);
    logic [3:0] index;
    logic [3:0] gray;
    index  = half_level + (4'd1 << code);
    gray   = index ^ (index >> 1);
    labels = '0;
    for (int ci = 0; ci <= int'(code); ci++) begin
      labels[ci] = !gray[int'(code)-ci];
    end
  endfunction

  // Saturated LLRs at the output
  logic sat_positive;
  logic sat_negative;

  always_comb begin
    logic [7:0] used;

    sat_positive = 1'b0;
    sat_negative = 1'b0;
    for (int l = 0; l < 2; l++) begin
      used = used_bits(out_entry, {out_phase, l[0]}, out_layers);
      for (int i = 0; i < 8; i++) begin
        if (out_valid && used[i] && lane_saturated[l*8+i]) begin
          sat_positive |= !lane_bytes[(l*8+i)*8+7];
          sat_negative |= lane_bytes[(l*8+i)*8+7];
        end
      end
    end
  end

  // Bits that no candidate of the list has at the other value
  logic counter_i;
  logic counter_q;

  always_comb begin
    logic [2:0] level;
    logic [1:0] code;
    logic [3:0] layers;
    logic [3:0] first_i;
    logic [3:0] first_q;
    logic [3:0] differ_i;
    logic [3:0] differ_q;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LEV_W-1:0] pair;
    /* verilator lint_on UNUSEDSIGNAL */

    counter_i = 1'b0;
    counter_q = 1'b0;
    layers    = c_groups[hold_entry_reg*`HMD_KB_G_W+`HMD_KB_G_L_LSB+:4];
    for (int l = 0; l < 2; l++) begin
      level    = {q0_phase, l[0]};
      code     = mod_of(hold_entry_reg, level);
      pair     = hold_list_reg[`HMD_KB_SV_LEV_LSB+level*LEV_W+:LEV_W];
      first_i  = labels(code, pair[4:1]);
      first_q  = labels(code, pair[9:6]);
      differ_i = '0;
      differ_q = '0;
      for (int c = 1; c < `HMD_KB_K; c++) begin
        pair = hold_list_reg[c*SV_W+`HMD_KB_SV_LEV_LSB+level*LEV_W+:LEV_W];
        if (c < int'(hold_count_reg)) begin
          differ_i |= labels(code, pair[4:1]) ^ first_i;
          differ_q |= labels(code, pair[9:6]) ^ first_q;
        end
      end
      for (int ci = 0; ci <= int'(code); ci++) begin
        if (q0_valid && {1'b0, level} < layers) begin
          counter_i |= !differ_i[ci];
          counter_q |= !differ_q[ci];
        end
      end
    end
  end

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Bit missing from the list
  c_kb_counter_i :
  cover property (counter_i);

  c_kb_counter_q :
  cover property (counter_q);

  // LLR saturated
  c_kb_llr_sat_positive :
  cover property (sat_positive);

  c_kb_llr_sat_negative :
  cover property (sat_negative);

endmodule

bind hmd_kbest_llr hmd_kbest_llr_cov u_llr_cov (.*);
