// Jacobi build wrapper for equivalence proofs

`include "hmd_defs.vh"

module hmd_jacobi_build_eqy #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    parameter UPPER = NUM_LAYERS * (NUM_LAYERS + 1) / 2
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              flush,
    input  wire                              take,
    input  wire                              take_jacobi,
    input  wire        [       UPPER*36-1:0] take_a,
    input  wire        [        NUM_ANT-1:0] take_mask,
    input  wire        [                3:0] gen,
    input  wire        [                4:0] layers,
    input  wire signed [                4:0] f,
    input  wire                              claimed,
    output wire                              req_valid,
    input  wire                              req_ready,
    output wire        [  `HMD_RCP_IN_W-1:0] req_value,
    output wire        [ `HMD_RCP_TAG_W-1:0] req_tag,
    input  wire                              rsp_valid,
    input  wire        [ `HMD_RCP_TAG_W-1:0] rsp_tag,
    input  wire        [ `HMD_RCP_EXP_W-1:0] rsp_exp,
    input  wire        [`HMD_RCP_MANT_W-1:0] rsp_recip,
    output wire                              ceb_rd_en,
    output wire        [                1:0] ceb_rd_block,
    output wire        [                3:0] ceb_rd_layer,
    input  wire        [              511:0] ceb_rd_data,
    output wire                              read_done,
    output wire                              bld_we,
    output wire        [                3:0] bld_row,
    output wire        [    `HMD_WBLK_W-1:0] bld_block,
    output wire        [              511:0] bld_wdata,
    output wire                              bld_shift_we,
    output wire        [                5:0] bld_shift_row,
    output wire        [   `HMD_SHIFT_W-1:0] bld_shift,
    output wire                              jr_we,
    output wire        [                3:0] jr_layer,
    output wire        [      `HMD_JR_W-1:0] jr_data,
    output wire                              dd_ready,
    output wire        [  NUM_LAYERS*32-1:0] dd_vec,
    output wire                              written
);

  wire [NUM_ANT-1:0] rule_mask;

  // Apply the push rule. A push with fewer than eight enabled antennas is
  // refused, so a taken mask always enables an antenna. A take with an empty
  // mask is replaced by one with antenna 0, which leaves every allowed input
  // unchanged.
  assign rule_mask = (take && take_mask == {NUM_ANT{1'b0}}) ? {{(NUM_ANT - 1) {1'b0}}, 1'b1} : take_mask;

  hmd_jacobi_build #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_build (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .take         (take),
      .take_jacobi  (take_jacobi),
      .take_a       (take_a),
      .take_mask    (rule_mask),
      .gen          (gen),
      .layers       (layers),
      .f            (f),
      .claimed      (claimed),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_value    (req_value),
      .req_tag      (req_tag),
      .rsp_valid    (rsp_valid),
      .rsp_tag      (rsp_tag),
      .rsp_exp      (rsp_exp),
      .rsp_recip    (rsp_recip),
      .ceb_rd_en    (ceb_rd_en),
      .ceb_rd_block (ceb_rd_block),
      .ceb_rd_layer (ceb_rd_layer),
      .ceb_rd_data  (ceb_rd_data),
      .read_done    (read_done),
      .bld_we       (bld_we),
      .bld_row      (bld_row),
      .bld_block    (bld_block),
      .bld_wdata    (bld_wdata),
      .bld_shift_we (bld_shift_we),
      .bld_shift_row(bld_shift_row),
      .bld_shift    (bld_shift),
      .jr_we        (jr_we),
      .jr_layer     (jr_layer),
      .jr_data      (jr_data),
      .dd_ready     (dd_ready),
      .dd_vec       (dd_vec),
      .written      (written)
  );

endmodule
