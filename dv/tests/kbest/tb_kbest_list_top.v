// K-best loader and LLR stage testbench top

`include "hmd_defs.vh"

module tb_kbest_list_top #(
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter KB_ROWS = (NUM_LAYERS < `HMD_KB_MAX_LAYERS) ? NUM_LAYERS : `HMD_KB_MAX_LAYERS
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             rec_offer_valid,
    input  wire                             rec_offer_slot,
    input  wire [           `HMD_REC_W-1:0] rec_offer_rec,
    input  wire [KB_ROWS*`HMD_KB_ROW_W-1:0] rec_offer_rows,
    output wire                             rec_ready,
    output wire                             rec_ready_slot,
    input  wire                             rec_take,
    input  wire                             s_valid,
    input  wire [       `HMD_KB_LIST_W-1:0] s_count,
    input  wire [   `HMD_KB_LIST_BUS_W-1:0] s_list,
    input  wire [                    255:0] s_y,
    input  wire                             s_entry,
    input  wire [                      5:0] s_tag,
    output wire                             m_valid,
    output wire [          `HMD_BEAT_W-1:0] m_data,
    output wire [    `HMD_BEAT_BYTES_W-1:0] m_bytes,
    output wire                             m_entry,
    output wire [                      5:0] m_tag,
    output wire [      `HMD_BEAT_SAT_W-1:0] m_sat
);

  localparam LEVELS = `HMD_KB_MAX_LAYERS;

  wire                            load_ready;
  wire                            load_slot;
  wire [2*LEVELS*`HMD_KB_C_W-1:0] c_levels;
  wire [       2*`HMD_KB_G_W-1:0] c_groups;
  wire [          2*LEVELS*6-1:0] c_offsets;
  wire [                    13:0] c_bytes;

  // The testbench takes a slot only when its entry has no element left
  assign rec_ready = load_ready;
  assign rec_ready_slot = load_slot;

  hmd_kbest_rec #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_rec (
      .clk            (clk),
      .rst_n          (rst_n),
      .rec_offer_valid(rec_offer_valid),
      .rec_offer_slot (rec_offer_slot),
      .rec_offer_rec  (rec_offer_rec),
      .rec_offer_rows (rec_offer_rows),
      .entry_idle_next(2'b11),
      .commit         (rec_take && load_ready),
      .load_ready     (load_ready),
      .load_slot      (load_slot),
      .c_levels       (c_levels),
      .c_groups       (c_groups),
      .c_offsets      (c_offsets),
      .c_bytes        (c_bytes)
  );

  hmd_kbest_llr #(
      .TAG_W(6)
  ) u_llr (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (s_valid),
      .s_count  (s_count),
      .s_list   (s_list),
      .s_y      (s_y),
      .s_entry  (s_entry),
      .s_tag    (s_tag),
      .c_levels (c_levels),
      .c_groups (c_groups),
      .c_offsets(c_offsets),
      .c_bytes  (c_bytes),
      .m_valid  (m_valid),
      .m_data   (m_data),
      .m_bytes  (m_bytes),
      .m_entry  (m_entry),
      .m_tag    (m_tag),
      .m_sat    (m_sat)
  );

endmodule
