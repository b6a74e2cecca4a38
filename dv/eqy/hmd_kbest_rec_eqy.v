// K-best constants wrapper for equivalence proofs

`include "hmd_defs.vh"

module hmd_kbest_rec_eqy #(
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter KB_ROWS = (NUM_LAYERS < `HMD_KB_MAX_LAYERS) ? NUM_LAYERS : `HMD_KB_MAX_LAYERS,
    parameter LEVELS = `HMD_KB_MAX_LAYERS,
    parameter SIDE_W = `HMD_U_SYMBOL_W + 2
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Record loader
    input  wire                                   rec_offer_valid,
    input  wire                                   rec_offer_slot,
    input  wire [                 `HMD_REC_W-1:0] rec_offer_rec,
    input  wire [      KB_ROWS*`HMD_KB_ROW_W-1:0] rec_offer_rows,
    input  wire                                   commit,
    output wire                                   load_ready,
    output wire [2*(LEVELS-1)*`HMD_KB_C_W-1:0] lower_levels,
    output wire [              2*`HMD_KB_G_W-1:0] c_groups,
    output wire [                2*LEVELS*6-1:0] c_offsets,
    output wire [                          13:0] c_bytes,
    // Level 0 of the search
    input  wire                                   top_valid,
    input  wire [             `HMD_KB_LIST_W-1:0] top_count,
    input  wire [         `HMD_KB_LIST_BUS_W-1:0] top_list,
    input  wire [                          255:0] top_y,
    input  wire                                   top_entry,
    input  wire [                     SIDE_W-1:0] top_tag,
    output wire                                   top_m_valid,
    output wire [             `HMD_KB_LIST_W-1:0] top_m_count,
    output wire [         `HMD_KB_LIST_BUS_W-1:0] top_m_list,
    output wire [                          255:0] top_m_y,
    output wire                                   top_m_entry,
    output wire [                     SIDE_W-1:0] top_m_tag,
    // List LLRs
    input  wire                                   llr_valid,
    input  wire [             `HMD_KB_LIST_W-1:0] llr_count,
    input  wire [         `HMD_KB_LIST_BUS_W-1:0] llr_list,
    input  wire [                          255:0] llr_y,
    input  wire                                   llr_entry,
    input  wire [                     SIDE_W-1:0] llr_tag,
    output wire                                   llr_m_valid,
    output wire [                `HMD_BEAT_W-1:0] llr_m_data,
    output wire [                            6:0] llr_m_bytes,
    output wire                                   llr_m_entry,
    output wire [                     SIDE_W-1:0] llr_m_tag,
    output wire [            `HMD_BEAT_SAT_W-1:0] llr_m_sat
);

  localparam C_W = `HMD_KB_C_W;
  localparam G_W = `HMD_KB_G_W;
  localparam LIST_W = `HMD_KB_LIST_W;

  wire [2*LEVELS*C_W-1:0] c_levels;
  wire [    2*LIST_W-1:0] layer_counts;

  hmd_kbest_rec #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_rec (
      .clk            (clk),
      .rst_n          (rst_n),
      .rec_offer_valid(rec_offer_valid),
      .rec_offer_slot (rec_offer_slot),
      .rec_offer_rec  (rec_offer_rec),
      .rec_offer_rows (rec_offer_rows),
      .commit         (commit),
      .load_ready     (load_ready),
      .c_levels       (c_levels),
      .c_groups       (c_groups),
      .c_offsets      (c_offsets),
      .c_bytes        (c_bytes)
  );

  // Pass the constants of the levels below level 0 out
  // As in the search, each of those levels reads only its own constants.
  assign lower_levels = {
    c_levels[(LEVELS+1)*C_W+:(LEVELS-1)*C_W], c_levels[C_W+:(LEVELS-1)*C_W]
  };

  // Connect level 0 as the search does
  assign layer_counts = {c_groups[G_W+`HMD_KB_G_L_LSB+:LIST_W], c_groups[`HMD_KB_G_L_LSB+:LIST_W]};

  hmd_kbest_level #(
      .LEVEL(0),
      .TAG_W(SIDE_W)
  ) u_level (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (top_valid),
      .s_count (top_count),
      .s_list  (top_list),
      .s_y     (top_y),
      .s_entry (top_entry),
      .s_tag   (top_tag),
      .c_rows  ({c_levels[LEVELS*C_W+:C_W], c_levels[0+:C_W]}),
      .c_layers(layer_counts),
      .m_valid (top_m_valid),
      .m_count (top_m_count),
      .m_list  (top_m_list),
      .m_y     (top_m_y),
      .m_entry (top_m_entry),
      .m_tag   (top_m_tag)
  );

  // Connect the LLR stage to every level's constants
  hmd_kbest_llr #(
      .TAG_W(SIDE_W)
  ) u_llr (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (llr_valid),
      .s_count  (llr_count),
      .s_list   (llr_list),
      .s_y      (llr_y),
      .s_entry  (llr_entry),
      .s_tag    (llr_tag),
      .c_levels (c_levels),
      .c_groups (c_groups),
      .c_offsets(c_offsets),
      .c_bytes  (c_bytes),
      .m_valid  (llr_m_valid),
      .m_data   (llr_m_data),
      .m_bytes  (llr_m_bytes),
      .m_entry  (llr_m_entry),
      .m_tag    (llr_m_tag),
      .m_sat    (llr_m_sat)
  );

endmodule
