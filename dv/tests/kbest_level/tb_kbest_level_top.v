// K-best level testbench top

`include "hmd_defs.vh"

module tb_kbest_level_top #(
    parameter TAG_W  = 16,
    // Derived, leave at default
    parameter LEVELS = `HMD_KB_MAX_LAYERS
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // Level v takes the bench bundle when inject[v] is set, else the one of
    // level v - 1; level 0 always takes the bench bundle
    input  wire [                   LEVELS-1:0] inject,
    input  wire [                   LEVELS-1:0] s_valid,
    input  wire [    LEVELS*`HMD_KB_LIST_W-1:0] s_count,
    input  wire [LEVELS*`HMD_KB_LIST_BUS_W-1:0] s_list,
    input  wire [               LEVELS*256-1:0] s_y,
    input  wire [                   LEVELS-1:0] s_entry,
    input  wire [             LEVELS*TAG_W-1:0] s_tag,
    input  wire [     LEVELS*2*`HMD_KB_C_W-1:0] c_rows,
    input  wire [         2*`HMD_KB_LIST_W-1:0] c_layers,
    output wire [                   LEVELS-1:0] m_valid,
    output wire [    LEVELS*`HMD_KB_LIST_W-1:0] m_count,
    output wire [LEVELS*`HMD_KB_LIST_BUS_W-1:0] m_list,
    output wire [               LEVELS*256-1:0] m_y,
    output wire [                   LEVELS-1:0] m_entry,
    output wire [             LEVELS*TAG_W-1:0] m_tag
);

  localparam LIST_W = `HMD_KB_LIST_W;
  localparam LIST_BUS_W = `HMD_KB_LIST_BUS_W;
  localparam ROWS_W = 2 * `HMD_KB_C_W;
  localparam Y_W = 256;

  genvar level;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_stage
      wire                  in_valid;
      wire [    LIST_W-1:0] in_count;
      wire [LIST_BUS_W-1:0] in_list;
      wire [       Y_W-1:0] in_y;
      wire                  in_entry;
      wire [     TAG_W-1:0] in_tag;

      // Pick the input of the level
      if (level == 0) begin : g_first
        assign in_valid = s_valid[0];
        assign in_count = s_count[LIST_W-1:0];
        assign in_list  = s_list[LIST_BUS_W-1:0];
        assign in_y     = s_y[Y_W-1:0];
        assign in_entry = s_entry[0];
        assign in_tag   = s_tag[TAG_W-1:0];
      end else begin : g_next
        assign in_valid = inject[level] ? s_valid[level] : m_valid[level-1];
        assign in_count = inject[level] ? s_count[level*LIST_W+:LIST_W]
                                        : m_count[(level-1)*LIST_W+:LIST_W];
        assign in_list  = inject[level] ? s_list[level*LIST_BUS_W+:LIST_BUS_W]
                                        : m_list[(level-1)*LIST_BUS_W+:LIST_BUS_W];
        assign in_y = inject[level] ? s_y[level*Y_W+:Y_W] : m_y[(level-1)*Y_W+:Y_W];
        assign in_entry = inject[level] ? s_entry[level] : m_entry[level-1];
        assign in_tag = inject[level] ? s_tag[level*TAG_W+:TAG_W] : m_tag[(level-1)*TAG_W+:TAG_W];
      end

      hmd_kbest_level #(
          .LEVEL(level),
          .TAG_W(TAG_W)
      ) u_level (
          .clk     (clk),
          .rst_n   (rst_n),
          .s_valid (in_valid),
          .s_count (in_count),
          .s_list  (in_list),
          .s_y     (in_y),
          .s_entry (in_entry),
          .s_tag   (in_tag),
          .c_rows  (c_rows[level*ROWS_W+:ROWS_W]),
          .c_layers(c_layers),
          .m_valid (m_valid[level]),
          .m_count (m_count[level*LIST_W+:LIST_W]),
          .m_list  (m_list[level*LIST_BUS_W+:LIST_BUS_W]),
          .m_y     (m_y[level*Y_W+:Y_W]),
          .m_entry (m_entry[level]),
          .m_tag   (m_tag[level*TAG_W+:TAG_W])
      );
    end
  endgenerate

  wire unused_inject;
  assign unused_inject = ^{inject[0]};

endmodule
