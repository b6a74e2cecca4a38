// K-best child checker

`include "hmd_defs.vh"

module hmd_kbest_child_chk #(
    parameter int TOTAL_W = `HMD_KB_PED_W + 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               sum_valid,
    input logic [TOTAL_W-1:0] total
);

  localparam int PED_W = `HMD_KB_PED_W;
  localparam longint LAYERS = `HMD_KB_MAX_LAYERS;

  // PED bound of the search
  // A, D and the noise bound of a level are those of Arithmetic, K-best mode,
  // Search. The child sum is not saturated, so the bound must hold at the
  // largest layer count.
  localparam longint INCREMENT_MAX = 64'd66_574_545_408;
  localparam longint NEIGHBOUR_MAX = 64'd4_294_049_792;
  localparam longint NOISE_MAX = 64'd22_184_100;
  localparam longint PED_MAX = (64'd1 <<< (PED_W - 1)) - 1;
  localparam longint CHILD_MAX = LAYERS * INCREMENT_MAX + 2 * NEIGHBOUR_MAX;
  localparam longint CHILD_MIN = -LAYERS * NOISE_MAX;

  if (CHILD_MAX >= PED_MAX || CHILD_MIN <= -PED_MAX) begin : g_bound
    $error("K-best PED bound %0d exceeds the %0d-bit PED at %0d layers", CHILD_MAX, PED_W, LAYERS);
  end

  // Sign copies above the PED
  a_ped_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_valid |-> total[TOTAL_W-1:PED_W+1] == {(TOTAL_W - PED_W - 1) {total[PED_W]}});

endmodule

bind hmd_kbest_child hmd_kbest_child_chk #(
    .TOTAL_W(TOTAL_W)
) u_kbest_child_chk (.*);
