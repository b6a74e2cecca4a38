// Demapper

`include "hmd_defs.vh"

module hmd_demap #(
    parameter NUM_LAYERS = 16
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire        [              `HMD_NUM_CTX-1:0] kill,
    input  wire                                         prm_req_valid,
    output wire                                         prm_req_ready,
    input  wire                                         prm_req_slot,
    input  wire        [                           3:0] prm_req_layer,
    input  wire        [                          31:0] prm_req_dd,
    input  wire                                         prm_req_last,
    input  wire signed [                           4:0] prm_req_f,
    input  wire        [                          31:0] prm_req_reg,
    input  wire        [                `HMD_CTX_W-1:0] prm_req_ctx,
    input  wire        [                          15:0] prm_req_llrs,
    output wire                                         demap_req_valid,
    input  wire                                         demap_req_ready,
    output wire        [             `HMD_RCP_IN_W-1:0] demap_req_value,
    output wire        [            `HMD_RCP_TAG_W-1:0] demap_req_tag,
    input  wire                                         demap_rsp_valid,
    input  wire        [            `HMD_RCP_TAG_W-1:0] rsp_tag,
    input  wire        [            `HMD_RCP_EXP_W-1:0] rsp_exp,
    input  wire        [           `HMD_RCP_MANT_W-1:0] rsp_recip,
    output wire                                         prm_we,
    output wire                                         prm_slot,
    output wire        [                           3:0] prm_layer,
    output wire        [                `HMD_PRM_W-1:0] prm_data,
    output wire                                         prm_done,
    output wire        [              `HMD_NUM_CTX-1:0] prm_busy_ctx,
    input  wire                                         s_xa_valid,
    input  wire        [    NUM_LAYERS*2*`HMD_IQ_W-1:0] s_xa_data,
    input  wire                                         s_xa_entry,
    input  wire        [           `HMD_U_SYMBOL_W-1:0] s_xa_symbol,
    input  wire                                         s_xa_group_last,
    input  wire                                         s_xa_job_last,
    input  wire                                         s_grp_load,
    input  wire                                         s_grp_entry,
    input  wire        [                `HMD_REC_W-1:0] s_grp_rec,
    input  wire        [`HMD_MAX_LAYERS*`HMD_PRM_W-1:0] s_grp_prm,
    input  wire        [              NUM_LAYERS*4-1:0] s_grp_len,
    input  wire        [                           7:0] s_grp_bytes,
    output wire                                         m_beat_valid,
    output wire        [               `HMD_BEAT_W-1:0] m_beat_data,
    output wire        [                           6:0] m_beat_bytes,
    output wire        [                `HMD_CTX_W-1:0] m_beat_ctx,
    output wire                                         m_beat_entry,
    output wire        [              `HMD_U_TAG_W-1:0] m_beat_tag,
    output wire        [            `HMD_U_GROUP_W-1:0] m_beat_group,
    output wire        [           `HMD_U_SYMBOL_W-1:0] m_beat_symbol,
    output wire                                         m_beat_ns,
    output wire                                         m_beat_elem_last,
    output wire                                         m_beat_group_last,
    output wire                                         m_beat_job_last,
    output wire        [                           7:0] m_beat_sat
);

  localparam IQ_W = `HMD_IQ_W;
  localparam PRM_W = `HMD_PRM_W;
  localparam CONFIG_W = PRM_W + 4;
  localparam LEVELS = $clog2(NUM_LAYERS);
  localparam FIRST_LEVELS = (LEVELS < 2) ? LEVELS : 2;
  localparam VECTOR_W = NUM_LAYERS * 64;
  localparam BEAT_W = `HMD_BEAT_W;
  localparam TWO_BEATS = VECTOR_W > BEAT_W;
  localparam LENGTH_W = 8;
  localparam NODES = NUM_LAYERS - 1;
  localparam SLICE_LATENCY = 10;
  localparam META_W = `HMD_U_SYMBOL_W + 2;
  localparam PARTIALS = (NUM_LAYERS + 3) / 4;

  genvar layer;
  genvar level;
  genvar node;

  // Compute the group parameters
  hmd_demap_param u_param (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (kill),
      .prm_req_valid  (prm_req_valid),
      .prm_req_ready  (prm_req_ready),
      .prm_req_slot   (prm_req_slot),
      .prm_req_layer  (prm_req_layer),
      .prm_req_dd     (prm_req_dd),
      .prm_req_last   (prm_req_last),
      .prm_req_f      (prm_req_f),
      .prm_req_reg    (prm_req_reg),
      .prm_req_ctx    (prm_req_ctx),
      .prm_req_llrs   (prm_req_llrs),
      .demap_req_valid(demap_req_valid),
      .demap_req_ready(demap_req_ready),
      .demap_req_value(demap_req_value),
      .demap_req_tag  (demap_req_tag),
      .demap_rsp_valid(demap_rsp_valid),
      .rsp_tag        (rsp_tag),
      .rsp_exp        (rsp_exp),
      .rsp_recip      (rsp_recip),
      .prm_we         (prm_we),
      .prm_slot       (prm_slot),
      .prm_layer      (prm_layer),
      .prm_data       (prm_data),
      .prm_done       (prm_done),
      .prm_busy_ctx   (prm_busy_ctx)
  );

  // Load the group table
  // One entry per W slot. apply loads an entry when it takes the slot and
  // never reloads it while an element of the previous group is still here.
  localparam ENTRY_W = NUM_LAYERS * CONFIG_W;
  localparam INFO_W = `HMD_CTX_W + `HMD_U_TAG_W + `HMD_U_GROUP_W + 1 + 8;
  localparam LENGTHS_W = NODES * LENGTH_W;

  reg  [          2*ENTRY_W-1:0] config_reg;
  reg  [           2*INFO_W-1:0] info_reg;
  reg  [        2*LENGTHS_W-1:0] node_length_reg;

  reg  [NUM_LAYERS*CONFIG_W-1:0] config_next;
  reg  [     NODES*LENGTH_W-1:0] node_length_next;
  wire [                    4:0] load_layers;

  assign load_layers = s_grp_rec[`HMD_R_LAYERS_LSB+:5];

  always @(*) begin : b_config
    integer l;

    config_next = {(NUM_LAYERS * CONFIG_W) {1'b0}};
    for (l = 0; l < NUM_LAYERS; l = l + 1) begin
      config_next[l*CONFIG_W+:CONFIG_W] = {
        l < load_layers,
        s_grp_rec[`HMD_R_OUTSEL_BIT],
        s_grp_rec[`HMD_R_MOD_LSB+2*l+:2],
        s_grp_prm[l*PRM_W+:PRM_W]
      };
    end
  end

  // Work out the merge shifts
  // Node n places its right half after the bytes of its left half. Nodes
  // are numbered level by level from the leaves up.
  always @(*) begin : b_lengths
    integer l;
    integer n;
    integer half;
    integer span;

    node_length_next = {(NODES * LENGTH_W) {1'b0}};
    n = 0;
    for (half = 1; half < NUM_LAYERS; half = half * 2) begin
      for (span = 0; span < NUM_LAYERS; span = span + 2 * half) begin
        for (l = span; l < span + half; l = l + 1) begin
          node_length_next[n*LENGTH_W+:LENGTH_W] = node_length_next[n*LENGTH_W+:LENGTH_W]
                                                 + {4'd0, s_grp_len[l*4+:4]};
        end
        n = n + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_grp_load) begin
      config_reg[s_grp_entry*ENTRY_W+:ENTRY_W] <= config_next;
      info_reg[s_grp_entry*INFO_W+:INFO_W] <= {
        s_grp_bytes,
        s_grp_rec[`HMD_R_NS_BIT],
        s_grp_rec[`HMD_R_GROUP_LSB+:`HMD_U_GROUP_W],
        s_grp_rec[`HMD_R_TAG_LSB+:`HMD_U_TAG_W],
        s_grp_rec[`HMD_R_CTX_LSB+:`HMD_CTX_W]
      };
      node_length_reg[s_grp_entry*LENGTHS_W+:LENGTHS_W] <= node_length_next;
    end
  end

  // Delay the element sideband
  reg  [       SLICE_LATENCY-1:0] valid_pipe_reg;
  reg  [SLICE_LATENCY*META_W-1:0] meta_pipe_reg;
  reg  [       SLICE_LATENCY-1:0] entry_pipe_reg;
  wire [              META_W-1:0] meta_slice;
  wire                            valid_slice;
  wire                            entry_slice;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {SLICE_LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[SLICE_LATENCY-2:0], s_xa_valid};
    end
  end

  always @(posedge clk) begin
    entry_pipe_reg <= {entry_pipe_reg[SLICE_LATENCY-2:0], s_xa_entry};
    meta_pipe_reg <= {
      meta_pipe_reg[(SLICE_LATENCY-1)*META_W-1:0], s_xa_job_last, s_xa_group_last, s_xa_symbol
    };
  end

  assign valid_slice = valid_pipe_reg[SLICE_LATENCY-1];
  assign entry_slice = entry_pipe_reg[SLICE_LATENCY-1];
  assign meta_slice  = meta_pipe_reg[(SLICE_LATENCY-1)*META_W+:META_W];

  // Demap each layer
  wire [    VECTOR_W-1:0] slice_bytes;
  wire [NUM_LAYERS*4-1:0] slice_sat;

  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_layer
      hmd_demap_llr u_llr (
          .clk      (clk),
          .entry    (s_xa_entry),
          .xa_re    (s_xa_data[2*layer*IQ_W+:IQ_W]),
          .xa_im    (s_xa_data[(2*layer+1)*IQ_W+:IQ_W]),
          .config0  (config_reg[layer*CONFIG_W+:CONFIG_W]),
          .config1  (config_reg[ENTRY_W+layer*CONFIG_W+:CONFIG_W]),
          .bytes    (slice_bytes[layer*64+:64]),
          .sat_count(slice_sat[layer*4+:4])
      );
    end
  endgenerate

  // Pack the LLRs
  // Each level halves the node count. Level v places the right half of
  // every node after the bytes of its left half, whose bytes beyond its
  // length are zero, so the halves are simply ORed.
  wire [(LEVELS+1)*VECTOR_W-1:0] level_bus;
  reg  [           VECTOR_W-1:0] first_stage_reg;
  reg  [           VECTOR_W-1:0] second_stage_reg;
  wire [     NODES*LENGTH_W-1:0] length_slice;
  wire [     NODES*LENGTH_W-1:0] length_first;
  reg                            valid_first_reg;
  reg                            valid_second_reg;
  reg                            entry_first_reg;
  reg                            entry_second_reg;
  reg  [             META_W-1:0] meta_first_reg;
  reg  [             META_W-1:0] meta_second_reg;

  assign length_slice = node_length_reg[entry_slice*LENGTHS_W+:LENGTHS_W];
  assign length_first = node_length_reg[entry_first_reg*LENGTHS_W+:LENGTHS_W];
  assign level_bus[VECTOR_W-1:0] = slice_bytes;

  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODE_W = 64 << level;
      localparam HALF_W = NODE_W / 2;
      localparam FIRST_NODE = NUM_LAYERS - (NUM_LAYERS >> (level - 1));

      wire [VECTOR_W-1:0] source;
      wire [NODES*LENGTH_W-1:0] lengths;

      if (level == FIRST_LEVELS + 1) begin : g_registered
        assign source  = first_stage_reg;
        assign lengths = length_first;
      end else begin : g_direct
        assign source  = level_bus[(level-1)*VECTOR_W+:VECTOR_W];
        assign lengths = (level <= FIRST_LEVELS) ? length_slice : length_first;
      end

      for (node = 0; node < (NUM_LAYERS >> level); node = node + 1) begin : g_node
        wire [  HALF_W-1:0] left;
        wire [  NODE_W-1:0] right;
        wire [LENGTH_W-1:0] left_length;

        assign left = source[node*NODE_W+:HALF_W];
        assign right = {{HALF_W{1'b0}}, source[node*NODE_W+HALF_W+:HALF_W]};
        assign left_length = lengths[(FIRST_NODE+node)*LENGTH_W+:LENGTH_W];
        assign level_bus[level*VECTOR_W+node*NODE_W+:NODE_W] =
            {{HALF_W{1'b0}}, left} | (right << {left_length, 3'd0});
      end

      wire unused_lengths;
      assign unused_lengths = ^lengths;
    end
  endgenerate

  // Count saturations
  reg [PARTIALS*6-1:0] partial_sat_reg;
  reg [PARTIALS*6-1:0] partial_sat_next;
  reg [           7:0] total_sat_reg;
  reg [           7:0] total_sat_next;

  always @(*) begin : b_sat
    integer l;
    integer n;

    partial_sat_next = {(PARTIALS * 6) {1'b0}};
    for (l = 0; l < NUM_LAYERS; l = l + 1) begin
      partial_sat_next[(l/4)*6+:6] = partial_sat_next[(l/4)*6+:6] + {2'd0, slice_sat[l*4+:4]};
    end
    total_sat_next = 8'd0;
    for (n = 0; n < PARTIALS; n = n + 1) begin
      total_sat_next = total_sat_next + {2'd0, partial_sat_reg[n*6+:6]};
    end
  end

  // Narrow builds pack in the first stage and only register in the second
  wire [VECTOR_W-1:0] second_stage_next;

  generate
    if (LEVELS > FIRST_LEVELS) begin : g_second_levels
      assign second_stage_next = level_bus[LEVELS*VECTOR_W+:VECTOR_W];
    end else begin : g_second_register
      assign second_stage_next = first_stage_reg;
    end
  endgenerate

  always @(posedge clk) begin
    first_stage_reg  <= level_bus[FIRST_LEVELS*VECTOR_W+:VECTOR_W];
    second_stage_reg <= second_stage_next;
    entry_first_reg  <= entry_slice;
    entry_second_reg <= entry_first_reg;
    meta_first_reg   <= meta_slice;
    meta_second_reg  <= meta_first_reg;
    partial_sat_reg  <= partial_sat_next;
    total_sat_reg    <= total_sat_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_first_reg  <= 1'b0;
      valid_second_reg <= 1'b0;
    end else begin
      valid_first_reg  <= valid_slice;
      valid_second_reg <= valid_first_reg;
    end
  end

  // Send one or two beats
  // A 16-layer element may need a second beat, which follows in the next
  // cycle. apply spaces such elements so that no element arrives then.
  wire [        INFO_W-1:0] element_info;
  wire [               7:0] element_bytes;
  wire                      element_two;
  reg                       beat_valid_reg;
  reg  [        BEAT_W-1:0] beat_data_reg;
  reg  [               6:0] beat_bytes_reg;
  reg                       beat_entry_reg;
  reg  [    `HMD_CTX_W-1:0] beat_ctx_reg;
  reg  [  `HMD_U_TAG_W-1:0] beat_tag_reg;
  reg  [`HMD_U_GROUP_W-1:0] beat_group_reg;
  reg  [        META_W-1:0] beat_meta_reg;
  reg                       beat_ns_reg;
  reg                       beat_elem_last_reg;
  reg  [               7:0] beat_sat_reg;
  reg                       second_pending_reg;
  reg  [        BEAT_W-1:0] second_data_reg;
  reg  [               6:0] second_bytes_reg;
  reg  [               7:0] second_sat_reg;
  wire [      2*BEAT_W-1:0] element_vector;

  assign element_info   = info_reg[entry_second_reg*INFO_W+:INFO_W];
  assign element_bytes  = element_info[INFO_W-1-:8];
  assign element_two    = TWO_BEATS && (element_bytes > 8'd64);
  assign element_vector = {{(2 * BEAT_W - VECTOR_W) {1'b0}}, second_stage_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg     <= 1'b0;
      second_pending_reg <= 1'b0;
    end else begin
      beat_valid_reg     <= valid_second_reg || second_pending_reg;
      second_pending_reg <= valid_second_reg && element_two;
    end
  end

  always @(posedge clk) begin
    if (valid_second_reg) begin
      beat_data_reg <= element_vector[BEAT_W-1:0];
      beat_bytes_reg <= element_two ? 7'd64 : element_bytes[6:0];
      beat_entry_reg <= entry_second_reg;
      {beat_ns_reg, beat_group_reg, beat_tag_reg, beat_ctx_reg} <= element_info[INFO_W-9:0];
      beat_meta_reg <= meta_second_reg;
      beat_elem_last_reg <= !element_two;
      beat_sat_reg <= element_two ? 8'd0 : total_sat_reg;
      second_data_reg <= element_vector[2*BEAT_W-1:BEAT_W];
      second_bytes_reg <= element_bytes[6:0] - 7'd64;
      second_sat_reg <= total_sat_reg;
    end else if (second_pending_reg) begin
      beat_data_reg      <= second_data_reg;
      beat_bytes_reg     <= second_bytes_reg;
      beat_elem_last_reg <= 1'b1;
      beat_sat_reg       <= second_sat_reg;
    end
  end

  assign m_beat_valid      = beat_valid_reg;
  assign m_beat_data       = beat_data_reg;
  assign m_beat_bytes      = beat_bytes_reg;
  assign m_beat_entry      = beat_entry_reg;
  assign m_beat_ctx        = beat_ctx_reg;
  assign m_beat_tag        = beat_tag_reg;
  assign m_beat_group      = beat_group_reg;
  assign m_beat_symbol     = beat_meta_reg[`HMD_U_SYMBOL_W-1:0];
  assign m_beat_ns         = beat_ns_reg;
  assign m_beat_elem_last  = beat_elem_last_reg;
  assign m_beat_sat        = beat_sat_reg;
  assign m_beat_group_last = beat_elem_last_reg && beat_meta_reg[`HMD_U_SYMBOL_W];
  assign m_beat_job_last   = beat_elem_last_reg && beat_meta_reg[`HMD_U_SYMBOL_W+1];

  wire unused_record;
  assign unused_record = ^{s_grp_rec, s_grp_prm, level_bus};

endmodule
