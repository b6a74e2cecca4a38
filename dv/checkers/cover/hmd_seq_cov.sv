// Sequencer cover points

`include "hmd_defs.vh"

module hmd_seq_cov (
    input logic                      clk,
    input logic                      rst_n,
    input logic [`HMD_NUM_BANKS-1:0] bank_busy,
    input logic [  `HMD_NUM_CTX-1:0] ctx_valid
);

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Both banks and all four contexts held
  c_banks_all_held :
  cover property (&bank_busy);

  c_contexts_all_held :
  cover property (&ctx_valid);

endmodule

bind hmd_seq hmd_seq_cov u_seq_cov (.*);
