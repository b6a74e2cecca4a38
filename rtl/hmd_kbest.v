// K-best search unit

`include "hmd_defs.vh"

module hmd_kbest #(
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter KB_ROWS = (NUM_LAYERS < `HMD_KB_MAX_LAYERS) ? NUM_LAYERS : `HMD_KB_MAX_LAYERS
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // Record of the offered W slot
    input  wire                             rec_offer_valid,
    input  wire                             rec_offer_slot,
    input  wire [           `HMD_REC_W-1:0] rec_offer_rec,
    input  wire [KB_ROWS*`HMD_KB_ROW_W-1:0] rec_offer_rows,
    output wire                             rec_ready,
    output wire                             rec_ready_slot,
    input  wire                             rec_take,
    // Elements from apply
    input  wire                             s_elem_valid,
    input  wire                             s_elem_entry,
    input  wire [          `HMD_BEAT_W-1:0] s_elem_data,
    input  wire [      `HMD_U_SYMBOL_W-1:0] s_elem_symbol,
    input  wire                             s_elem_group_last,
    input  wire                             s_elem_job_last,
    // LLR beats to egress
    output wire                             m_beat_valid,
    output wire [          `HMD_BEAT_W-1:0] m_beat_data,
    output wire [    `HMD_BEAT_BYTES_W-1:0] m_beat_bytes,
    output wire [           `HMD_CTX_W-1:0] m_beat_ctx,
    output wire                             m_beat_entry,
    output wire [         `HMD_U_TAG_W-1:0] m_beat_tag,
    output wire [       `HMD_U_GROUP_W-1:0] m_beat_group,
    output wire [      `HMD_U_SYMBOL_W-1:0] m_beat_symbol,
    output wire                             m_beat_ns,
    output wire                             m_beat_group_last,
    output wire                             m_beat_job_last,
    output wire [      `HMD_BEAT_SAT_W-1:0] m_beat_sat
);

  localparam LEVELS = `HMD_KB_MAX_LAYERS;
  localparam C_W = `HMD_KB_C_W;
  localparam G_W = `HMD_KB_G_W;
  localparam LIST_W = `HMD_KB_LIST_W;
  localparam LIST_BUS_W = `HMD_KB_LIST_BUS_W;
  localparam CTX_W = `HMD_CTX_W;
  localparam TAG_W = `HMD_U_TAG_W;
  localparam GROUP_W = `HMD_U_GROUP_W;
  localparam SYMBOL_W = `HMD_U_SYMBOL_W;
  localparam OFFSET_W = 6;
  localparam BYTES_W = `HMD_BEAT_BYTES_W;
  localparam Y_W = 2 * `HMD_IQ_W;
  localparam LEVEL_INDEX_W = 3;
  localparam SIDE_W = SYMBOL_W + 2;
  localparam COUNT_W = $clog2((`HMD_KB_SEARCH_MAX + `HMD_KB_INTERVAL - 1) / `HMD_KB_INTERVAL + 1);
  localparam FIELDS_W = CTX_W + TAG_W + GROUP_W + 1;

  genvar lev;

  // Count the elements of each entry in the search
  // Mark the entries that will have no element in the search
  reg  [2*COUNT_W-1:0] count_next;
  reg  [2*COUNT_W-1:0] count_reg;
  reg  [          1:0] idle_next;
  wire                 leave;
  wire                 leave_entry;

  always @(*) begin : b_count_next
    integer e;

    for (e = 0; e < 2; e = e + 1) begin
      count_next[e*COUNT_W+:COUNT_W] = count_reg[e*COUNT_W+:COUNT_W]
          + {{(COUNT_W - 1) {1'b0}}, s_elem_valid && (s_elem_entry == e[0])}
          - {{(COUNT_W - 1) {1'b0}}, leave && (leave_entry == e[0])};
      idle_next[e] = count_next[e*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {(2 * COUNT_W) {1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  // Load the offered slot's record
  // The constants are formed ahead of the take, and they become the entry's
  // only at the take, once no element of the entry's previous group is left
  // in the search. rec_ready is a register that names its slot, so neither
  // the offer nor an element input reaches it. An element of an offered
  // entry cannot enter in a cycle in which the entry is idle, because its
  // group still holds the slot until apply has issued it, and a new build
  // must finish before the slot is offered again.
  wire                         load_ready;
  wire                         load_slot;
  wire                         commit;
  wire [     2*LEVELS*C_W-1:0] c_levels;
  wire [            2*G_W-1:0] c_groups;
  wire [2*LEVELS*OFFSET_W-1:0] c_offsets;
  wire [        2*BYTES_W-1:0] c_bytes;

  assign rec_ready = load_ready;
  assign rec_ready_slot = load_slot;
  assign commit = rec_take && load_ready;

  hmd_kbest_rec #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_rec (
      .clk            (clk),
      .rst_n          (rst_n),
      .rec_offer_valid(rec_offer_valid),
      .rec_offer_slot (rec_offer_slot),
      .rec_offer_rec  (rec_offer_rec),
      .rec_offer_rows (rec_offer_rows),
      .entry_idle_next(idle_next),
      .commit         (commit),
      .load_ready     (load_ready),
      .load_slot      (load_slot),
      .c_levels       (c_levels),
      .c_groups       (c_groups),
      .c_offsets      (c_offsets),
      .c_bytes        (c_bytes)
  );

  // Keep the group fields of each entry
  reg [2*FIELDS_W-1:0] fields_reg;

  always @(posedge clk) begin
    if (commit) begin
      fields_reg[load_slot*FIELDS_W+:FIELDS_W] <= {
        rec_offer_rec[`HMD_R_NS_BIT],
        rec_offer_rec[`HMD_R_GROUP_LSB+:GROUP_W],
        rec_offer_rec[`HMD_R_TAG_LSB+:TAG_W],
        rec_offer_rec[`HMD_R_CTX_LSB+:CTX_W]
      };
    end
  end

  // Put the element in level order
  // Level u searches position L - 1 - u, and the lanes at or above L are zero.
  reg                   order_valid_reg;
  reg                   order_entry_reg;
  reg  [    SIDE_W-1:0] order_side_reg;
  reg  [LEVELS*Y_W-1:0] order_y_reg;
  wire [    LIST_W-1:0] elem_layers;

  assign elem_layers = c_groups[s_elem_entry*G_W+`HMD_KB_G_L_LSB+:LIST_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      order_valid_reg <= 1'b0;
    end else begin
      order_valid_reg <= s_elem_valid;
    end
  end

  always @(posedge clk) begin : b_order
    integer u;
    reg [LEVEL_INDEX_W-1:0] position;

    if (s_elem_valid) begin
      order_entry_reg <= s_elem_entry;
      order_side_reg  <= {s_elem_job_last, s_elem_group_last, s_elem_symbol};
      for (u = 0; u < LEVELS; u = u + 1) begin
        position = elem_layers[LEVEL_INDEX_W-1:0] - 1'b1 - u[LEVEL_INDEX_W-1:0];
        if (u < elem_layers) begin
          order_y_reg[u*Y_W+:Y_W] <= s_elem_data[position*Y_W+:Y_W];
        end else begin
          order_y_reg[u*Y_W+:Y_W] <= {Y_W{1'b0}};
        end
      end
    end
  end

  // Search the levels
  wire [                 LEVELS:0] chain_valid;
  wire [    (LEVELS+1)*LIST_W-1:0] chain_count;
  wire [(LEVELS+1)*LIST_BUS_W-1:0] chain_list;
  wire [(LEVELS+1)*LEVELS*Y_W-1:0] chain_y;
  wire [                 LEVELS:0] chain_entry;
  wire [    (LEVELS+1)*SIDE_W-1:0] chain_side;
  wire [             2*LIST_W-1:0] layer_counts;

  assign chain_valid[0] = order_valid_reg;
  assign chain_count[0+:LIST_W] = {LIST_W{1'b0}};
  assign chain_list[0+:LIST_BUS_W] = {LIST_BUS_W{1'b0}};
  assign chain_y[0+:LEVELS*Y_W] = order_y_reg;
  assign chain_entry[0] = order_entry_reg;
  assign chain_side[0+:SIDE_W] = order_side_reg;
  assign layer_counts = {c_groups[G_W+`HMD_KB_G_L_LSB+:LIST_W], c_groups[`HMD_KB_G_L_LSB+:LIST_W]};

  generate
    for (lev = 0; lev < LEVELS; lev = lev + 1) begin : g_stage
      hmd_kbest_level #(
          .LEVEL(lev),
          .TAG_W(SIDE_W)
      ) u_level (
          .clk     (clk),
          .rst_n   (rst_n),
          .s_valid (chain_valid[lev]),
          .s_count (chain_count[lev*LIST_W+:LIST_W]),
          .s_list  (chain_list[lev*LIST_BUS_W+:LIST_BUS_W]),
          .s_y     (chain_y[lev*LEVELS*Y_W+:LEVELS*Y_W]),
          .s_entry (chain_entry[lev]),
          .s_tag   (chain_side[lev*SIDE_W+:SIDE_W]),
          .c_rows  ({c_levels[(LEVELS+lev)*C_W+:C_W], c_levels[lev*C_W+:C_W]}),
          .c_layers(layer_counts),
          .m_valid (chain_valid[lev+1]),
          .m_count (chain_count[(lev+1)*LIST_W+:LIST_W]),
          .m_list  (chain_list[(lev+1)*LIST_BUS_W+:LIST_BUS_W]),
          .m_y     (chain_y[(lev+1)*LEVELS*Y_W+:LEVELS*Y_W]),
          .m_entry (chain_entry[lev+1]),
          .m_tag   (chain_side[(lev+1)*SIDE_W+:SIDE_W])
      );
    end
  endgenerate

  // Form the LLRs of the final list
  wire [  SIDE_W-1:0] beat_side;
  wire [FIELDS_W-1:0] beat_fields;

  hmd_kbest_llr #(
      .TAG_W(SIDE_W)
  ) u_llr (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (chain_valid[LEVELS]),
      .s_count  (chain_count[LEVELS*LIST_W+:LIST_W]),
      .s_list   (chain_list[LEVELS*LIST_BUS_W+:LIST_BUS_W]),
      .s_y      (chain_y[LEVELS*LEVELS*Y_W+:LEVELS*Y_W]),
      .s_entry  (chain_entry[LEVELS]),
      .s_tag    (chain_side[LEVELS*SIDE_W+:SIDE_W]),
      .c_levels (c_levels),
      .c_groups (c_groups),
      .c_offsets(c_offsets),
      .c_bytes  (c_bytes),
      .m_valid  (m_beat_valid),
      .m_data   (m_beat_data),
      .m_bytes  (m_beat_bytes),
      .m_entry  (m_beat_entry),
      .m_tag    (beat_side),
      .m_sat    (m_beat_sat)
  );

  assign leave = m_beat_valid;
  assign leave_entry = m_beat_entry;
  assign beat_fields = fields_reg[m_beat_entry*FIELDS_W+:FIELDS_W];
  assign {m_beat_job_last, m_beat_group_last, m_beat_symbol} = beat_side;
  assign {m_beat_ns, m_beat_group, m_beat_tag, m_beat_ctx} = beat_fields;

  wire unused_inputs;
  assign unused_inputs = ^{s_elem_data[`HMD_BEAT_W-1:LEVELS*Y_W], c_groups};

endmodule
