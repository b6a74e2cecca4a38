// Demapper

`include "hmd_defs.vh"

module hmd_demap #(
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter DD_W = 32
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire        [              `HMD_NUM_CTX-1:0] kill,
    input  wire                                         prm_req_valid,
    output wire                                         prm_req_ready,
    input  wire                                         prm_req_slot,
    input  wire        [              `HMD_LAYER_W-1:0] prm_req_layer,
    input  wire        [                      DD_W-1:0] prm_req_dd,
    input  wire                                         prm_req_last,
    input  wire signed [            `HMD_BFP_EXP_W-1:0] prm_req_f,
    input  wire        [              `HMD_D_REG_W-1:0] prm_req_reg,
    input  wire        [                `HMD_CTX_W-1:0] prm_req_ctx,
    input  wire        [             `HMD_D_LLRS_W-1:0] prm_req_llrs,
    input  wire                                         chol_req_valid,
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
    output wire        [              `HMD_LAYER_W-1:0] prm_layer,
    output wire        [                `HMD_PRM_W-1:0] prm_data,
    output wire                                         prm_done,
    output wire        [              `HMD_NUM_CTX-1:0] prm_busy_ctx,
    input  wire                                         s_xa_valid,
    input  wire                                         s_xa_tx,
    input  wire        [               `HMD_BEAT_W-1:0] s_xa_data,
    input  wire        [             `HMD_XA_SAT_W-1:0] s_xa_sat,
    input  wire                                         s_xa_entry,
    input  wire        [           `HMD_U_SYMBOL_W-1:0] s_xa_symbol,
    input  wire                                         s_xa_elem_last,
    input  wire                                         s_xa_group_last,
    input  wire                                         s_xa_job_last,
    input  wire                                         s_grp_load,
    input  wire                                         s_grp_entry,
    input  wire        [                `HMD_REC_W-1:0] s_grp_rec,
    input  wire        [`HMD_MAX_LAYERS*`HMD_PRM_W-1:0] s_grp_prm,
    input  wire        [              NUM_LAYERS*4-1:0] s_grp_len,
    input  wire        [         `HMD_ELEM_BYTES_W-1:0] s_grp_bytes,
    output wire                                         m_beat_valid,
    output wire                                         m_beat_tx,
    output wire        [               `HMD_BEAT_W-1:0] m_beat_data,
    output wire        [         `HMD_BEAT_BYTES_W-1:0] m_beat_bytes,
    output wire        [                `HMD_CTX_W-1:0] m_beat_ctx,
    output wire                                         m_beat_entry,
    output wire        [              `HMD_U_TAG_W-1:0] m_beat_tag,
    output wire        [            `HMD_U_GROUP_W-1:0] m_beat_group,
    output wire        [           `HMD_U_SYMBOL_W-1:0] m_beat_symbol,
    output wire                                         m_beat_ns,
    output wire                                         m_beat_elem_last,
    output wire                                         m_beat_group_last,
    output wire                                         m_beat_job_last,
    output wire        [           `HMD_BEAT_SAT_W-1:0] m_beat_sat
);

  localparam IQ_W = `HMD_IQ_W;
  localparam PRM_W = `HMD_PRM_W;
  localparam BEAT_W = `HMD_BEAT_W;
  localparam CTX_W = `HMD_CTX_W;
  localparam TAG_W = `HMD_U_TAG_W;
  localparam GROUP_W = `HMD_U_GROUP_W;
  localparam SYMBOL_W = `HMD_U_SYMBOL_W;
  localparam MOD_W = 2;
  localparam CONFIG_W = PRM_W + MOD_W + 2;
  localparam LAYERS_FIELD_W = `HMD_D_LAYERS_W;
  localparam LEN_W = 4;
  localparam XA_SAT_W = `HMD_XA_SAT_W;
  localparam LANE_SAT_W = `HMD_LANE_SAT_W;
  localparam QUAD_SAT_W = 6;
  localparam SAT_W = `HMD_BEAT_SAT_W;
  localparam BEAT_BYTES_W = `HMD_BEAT_BYTES_W;
  localparam ELEM_BYTES_W = `HMD_ELEM_BYTES_W;
  localparam [BEAT_BYTES_W-1:0] BEAT_BYTES = `HMD_KEEP_W;
  localparam [ELEM_BYTES_W-1:0] BEAT_BYTES_LONG = `HMD_KEEP_W;

  // Bytes and bits of one layer's LLRs
  localparam LAYER_LLR_W = `HMD_LAYER_LLR_W;
  localparam LAYER_BYTES = LAYER_LLR_W / 8;
  localparam BYTE_SHIFT = 3;

  // Layers are demapped WAYS at a time, in up to PASSES cycles per element
  localparam MAX_WAYS = 4;
  localparam WAY_SHIFT = 2;
  localparam WAYS = (NUM_LAYERS < MAX_WAYS) ? NUM_LAYERS : MAX_WAYS;
  localparam PASSES = NUM_LAYERS / WAYS;
  localparam PASS_W = 2;
  localparam PASS_COUNT_W = 3;
  localparam XA_W = NUM_LAYERS * 2 * IQ_W;
  localparam VECTOR_W = NUM_LAYERS * LAYER_LLR_W;
  localparam VECTOR_BYTES = NUM_LAYERS * LAYER_BYTES;
  localparam QUAD_W = WAYS * LAYER_LLR_W;
  localparam [LAYERS_FIELD_W:0] WAY_ROUND = MAX_WAYS - 1;
  localparam TWO_BEATS = VECTOR_W > BEAT_W;
  localparam LANE_OFFSET_W = 5;
  localparam PASS_OFFSET_W = $clog2(VECTOR_BYTES);
  localparam LANE_LATENCY = 11;
  localparam TX_DEPTH = 16;
  localparam TX_ADDR_W = 4;

  genvar way;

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
      .chol_req_valid (chol_req_valid),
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
  localparam INFO_W = CTX_W + TAG_W + GROUP_W + 1 + ELEM_BYTES_W + 1 + PASS_COUNT_W;
  localparam INFO_BYTES_MSB = INFO_W - PASS_COUNT_W - 2;
  localparam LANE_OFFSETS_W = NUM_LAYERS * LANE_OFFSET_W;
  localparam PASS_OFFSETS_W = PASSES * PASS_OFFSET_W;

  reg  [       2*ENTRY_W-1:0] config_reg;
  reg  [        2*INFO_W-1:0] info_reg;
  reg  [2*LANE_OFFSETS_W-1:0] lane_offset_reg;
  reg  [2*PASS_OFFSETS_W-1:0] pass_offset_reg;

  reg  [         ENTRY_W-1:0] config_next;
  reg  [  LANE_OFFSETS_W-1:0] lane_offset_next;
  reg  [  PASS_OFFSETS_W-1:0] pass_offset_next;
  wire [  LAYERS_FIELD_W-1:0] load_layers;
  wire                        load_tx;
  wire [    LAYERS_FIELD_W:0] load_passes;

  assign load_layers = s_grp_rec[`HMD_R_LAYERS_LSB+:LAYERS_FIELD_W];
  assign load_tx     = s_grp_rec[`HMD_R_DIR_BIT];
  assign load_passes = ({1'b0, load_layers} + WAY_ROUND) >> WAY_SHIFT;

  always @(*) begin : b_config
    integer l;

    config_next = {ENTRY_W{1'b0}};
    for (l = 0; l < NUM_LAYERS; l = l + 1) begin
      config_next[l*CONFIG_W+:CONFIG_W] = {
        l < load_layers,
        s_grp_rec[`HMD_R_OUTSEL_BIT],
        s_grp_rec[`HMD_R_MOD_LSB+MOD_W*l+:MOD_W],
        s_grp_prm[l*PRM_W+:PRM_W]
      };
    end
  end

  // Work out where each layer's bytes go
  // A lane's bytes follow those of the earlier lanes of its pass, and a
  // pass's bytes follow those of the earlier passes.
  always @(*) begin : b_offsets
    integer p;
    integer i;
    reg [ELEM_BYTES_W-1:0] lane_sum;
    reg [ELEM_BYTES_W-1:0] pass_sum;

    lane_offset_next = {LANE_OFFSETS_W{1'b0}};
    pass_offset_next = {PASS_OFFSETS_W{1'b0}};
    pass_sum = {ELEM_BYTES_W{1'b0}};
    for (p = 0; p < PASSES; p = p + 1) begin
      pass_offset_next[p*PASS_OFFSET_W+:PASS_OFFSET_W] = pass_sum[PASS_OFFSET_W-1:0];
      lane_sum = {ELEM_BYTES_W{1'b0}};
      for (i = 0; i < WAYS; i = i + 1) begin
        lane_offset_next[(p*WAYS+i)*LANE_OFFSET_W+:LANE_OFFSET_W] = lane_sum[LANE_OFFSET_W-1:0];
        lane_sum = lane_sum + {{(ELEM_BYTES_W - LEN_W) {1'b0}}, s_grp_len[(p*WAYS+i)*LEN_W+:LEN_W]};
      end
      pass_sum = pass_sum + lane_sum;
    end
  end

  always @(posedge clk) begin
    if (s_grp_load) begin
      config_reg[s_grp_entry*ENTRY_W+:ENTRY_W] <= config_next;
      info_reg[s_grp_entry*INFO_W+:INFO_W] <= {
        load_passes[PASS_COUNT_W-1:0],
        load_tx,
        s_grp_bytes,
        s_grp_rec[`HMD_R_NS_BIT],
        s_grp_rec[`HMD_R_GROUP_LSB+:GROUP_W],
        s_grp_rec[`HMD_R_TAG_LSB+:TAG_W],
        s_grp_rec[`HMD_R_CTX_LSB+:CTX_W]
      };
      lane_offset_reg[s_grp_entry*LANE_OFFSETS_W+:LANE_OFFSETS_W] <= lane_offset_next;
      pass_offset_reg[s_grp_entry*PASS_OFFSETS_W+:PASS_OFFSETS_W] <= pass_offset_next;
    end
  end

  // Hold the element
  // apply sends an element no sooner than the cycle after its predecessor's
  // last pass, so the held values last through every pass.
  localparam META_W = 1 + 1 + SYMBOL_W + 1 + 1 + 1 + XA_SAT_W;

  reg [     XA_W-1:0] hold_data_reg;
  reg [   META_W-1:0] hold_meta_reg;
  reg [TX_ADDR_W-1:0] tx_write_reg;
  reg [TX_ADDR_W-1:0] hold_tx_addr_reg;

  always @(posedge clk) begin
    if (s_xa_valid) begin
      hold_data_reg <= s_xa_data[XA_W-1:0];
      hold_meta_reg <= {
        s_xa_tx, s_xa_entry, s_xa_symbol, s_xa_elem_last, s_xa_group_last, s_xa_job_last, s_xa_sat
      };
      hold_tx_addr_reg <= tx_write_reg;
    end
  end

  // Store downlink blocks until their turn
  wire [   BEAT_W-1:0] tx_read_data;
  wire                 tx_read;
  wire [TX_ADDR_W-1:0] tx_read_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_write_reg <= {TX_ADDR_W{1'b0}};
    end else if (s_xa_valid && s_xa_tx) begin
      tx_write_reg <= tx_write_reg + 1'b1;
    end
  end

  hmd_ram_1r1w #(
      .DEPTH(TX_DEPTH),
      .WIDTH(BEAT_W)
  ) u_tx_store (
      .clk  (clk),
      .we   (s_xa_valid && s_xa_tx),
      .waddr(tx_write_reg),
      .wdata(s_xa_data),
      .re   (tx_read),
      .raddr(tx_read_addr),
      .rdata(tx_read_data)
  );

  // Issue the passes of each element
  // A downlink block takes one pass, in which the lanes idle.
  reg                     issue_valid_reg;
  reg  [      PASS_W-1:0] issue_pass_reg;
  reg  [      PASS_W-1:0] issue_final_reg;
  wire                    issue_last;
  wire                    hold_tx;
  wire                    hold_entry;
  wire [PASS_COUNT_W-1:0] entry_passes;

  assign hold_tx = hold_meta_reg[META_W-1];
  assign hold_entry = hold_meta_reg[META_W-2];
  assign issue_last = issue_pass_reg == issue_final_reg;
  assign entry_passes = info_reg[s_xa_entry*INFO_W+INFO_W-1-:PASS_COUNT_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
      issue_pass_reg  <= {PASS_W{1'b0}};
    end else if (s_xa_valid) begin
      issue_valid_reg <= 1'b1;
      issue_pass_reg  <= {PASS_W{1'b0}};
    end else if (issue_valid_reg && !issue_last) begin
      issue_pass_reg <= issue_pass_reg + 1'b1;
    end else begin
      issue_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_xa_valid) begin
      issue_final_reg <= s_xa_tx ? {PASS_W{1'b0}} : entry_passes[PASS_W-1:0] - 1'b1;
    end
  end

  // Select the layers of the pass
  // Each lane registers its inputs as its first stage.
  reg  [  WAYS*2*IQ_W-1:0] lane_xa;
  reg  [WAYS*CONFIG_W-1:0] lane_config;
  wire [      ENTRY_W-1:0] hold_config;

  assign hold_config = config_reg[hold_entry*ENTRY_W+:ENTRY_W];

  always @(*) begin : b_lanes
    integer i;

    for (i = 0; i < WAYS; i = i + 1) begin
      lane_xa[i*2*IQ_W+:2*IQ_W] = hold_data_reg[(issue_pass_reg*WAYS+i)*2*IQ_W+:2*IQ_W];
      lane_config[i*CONFIG_W+:CONFIG_W] = hold_config[(issue_pass_reg*WAYS+i)*CONFIG_W+:CONFIG_W];
      if (hold_tx) begin
        lane_config[i*CONFIG_W+CONFIG_W-1] = 1'b0;
      end
    end
  end

  // Carry the pass along the lanes
  localparam SIDE_STAGES = LANE_LATENCY + 1;
  localparam SIDE_W = TX_ADDR_W + PASS_W + 1 + 1 + META_W;

  reg  [       SIDE_STAGES-1:0] valid_pipe_reg;
  reg  [       SIDE_STAGES-1:0] entry_pipe_reg;
  reg  [SIDE_STAGES*SIDE_W-1:0] side_pipe_reg;
  wire [            SIDE_W-1:0] side_issue;

  assign side_issue = {
    hold_tx_addr_reg, issue_pass_reg, issue_pass_reg == {PASS_W{1'b0}}, issue_last, hold_meta_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {SIDE_STAGES{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[SIDE_STAGES-2:0], issue_valid_reg};
    end
  end

  always @(posedge clk) begin
    entry_pipe_reg <= {entry_pipe_reg[SIDE_STAGES-2:0], hold_entry};
    side_pipe_reg  <= {side_pipe_reg[(SIDE_STAGES-1)*SIDE_W-1:0], side_issue};
  end

  // Demap the lanes
  wire [WAYS*LAYER_LLR_W-1:0] lane_bytes;
  wire [ WAYS*LANE_SAT_W-1:0] lane_sat;

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      hmd_demap_llr u_llr (
          .clk        (clk),
          .xa_re      (lane_xa[2*way*IQ_W+:IQ_W]),
          .xa_im      (lane_xa[(2*way+1)*IQ_W+:IQ_W]),
          .config_word(lane_config[way*CONFIG_W+:CONFIG_W]),
          .bytes      (lane_bytes[way*LAYER_LLR_W+:LAYER_LLR_W]),
          .sat_count  (lane_sat[way*LANE_SAT_W+:LANE_SAT_W])
      );
    end
  endgenerate

  // Pack the lanes of a pass
  wire [        SIDE_W-1:0] side_lanes;
  wire                      valid_lanes;
  wire                      entry_lanes;
  wire [        PASS_W-1:0] pass_lanes;
  wire                      tx_lanes;
  reg  [        QUAD_W-1:0] quad_next;
  reg  [    QUAD_SAT_W-1:0] quad_sat_next;
  reg  [        QUAD_W-1:0] quad_reg;
  reg  [    QUAD_SAT_W-1:0] quad_sat_reg;
  reg                       valid_pack_reg;
  reg                       entry_pack_reg;
  reg  [        SIDE_W-1:0] side_pack_reg;
  wire [LANE_OFFSETS_W-1:0] lane_offsets;

  assign side_lanes   = side_pipe_reg[(SIDE_STAGES-1)*SIDE_W+:SIDE_W];
  assign valid_lanes  = valid_pipe_reg[SIDE_STAGES-1];
  assign entry_lanes  = entry_pipe_reg[SIDE_STAGES-1];
  assign pass_lanes   = side_lanes[META_W+2+:PASS_W];
  assign tx_lanes     = side_lanes[META_W-1];
  assign lane_offsets = lane_offset_reg[entry_lanes*LANE_OFFSETS_W+:LANE_OFFSETS_W];

  always @(*) begin : b_pack
    integer i;
    reg [LANE_OFFSET_W-1:0] offset;

    quad_next     = {QUAD_W{1'b0}};
    quad_sat_next = {QUAD_SAT_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      offset = lane_offsets[(pass_lanes*WAYS+i)*LANE_OFFSET_W+:LANE_OFFSET_W];
      quad_next = quad_next |
          ({{(QUAD_W - LAYER_LLR_W) {1'b0}}, lane_bytes[i*LAYER_LLR_W+:LAYER_LLR_W]} << {offset, {BYTE_SHIFT{1'b0}}});
      quad_sat_next = quad_sat_next + {{(QUAD_SAT_W - LANE_SAT_W) {1'b0}}, lane_sat[i*LANE_SAT_W+:LANE_SAT_W]};
    end
  end

  assign tx_read      = valid_lanes && tx_lanes;
  assign tx_read_addr = side_lanes[SIDE_W-1-:TX_ADDR_W];

  always @(posedge clk) begin
    quad_reg       <= quad_next;
    quad_sat_reg   <= quad_sat_next;
    entry_pack_reg <= entry_lanes;
    side_pack_reg  <= side_lanes;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pack_reg <= 1'b0;
    end else begin
      valid_pack_reg <= valid_lanes;
    end
  end

  // Assemble the element
  localparam FIELD_SAT = 0;
  localparam FIELD_JOB_LAST = FIELD_SAT + XA_SAT_W;
  localparam FIELD_GROUP_LAST = FIELD_JOB_LAST + 1;
  localparam FIELD_ELEM_LAST = FIELD_GROUP_LAST + 1;
  localparam FIELD_SYMBOL = FIELD_ELEM_LAST + 1;

  wire                     pack_tx;
  wire                     pack_first;
  wire                     pack_last;
  wire [       PASS_W-1:0] pack_pass;
  wire [PASS_OFFSET_W-1:0] pass_offset;
  wire [     VECTOR_W-1:0] shifted;
  wire [     VECTOR_W-1:0] element_next;
  wire [        SAT_W-1:0] element_sat_next;
  reg  [     VECTOR_W-1:0] element_reg;
  reg  [        SAT_W-1:0] element_sat_reg;

  assign pack_tx = side_pack_reg[META_W-1];
  assign pack_last = side_pack_reg[META_W];
  assign pack_first = side_pack_reg[META_W+1];
  assign pack_pass = side_pack_reg[META_W+2+:PASS_W];
  assign pass_offset = pass_offset_reg[entry_pack_reg*PASS_OFFSETS_W+pack_pass*PASS_OFFSET_W+:PASS_OFFSET_W];
  assign shifted = {{(VECTOR_W - QUAD_W) {1'b0}}, quad_reg} << {pass_offset, {BYTE_SHIFT{1'b0}}};
  assign element_next = (pack_first ? {VECTOR_W{1'b0}} : element_reg) | shifted;
  assign element_sat_next = (pack_first ? {SAT_W{1'b0}} : element_sat_reg) +
      {{(SAT_W - QUAD_SAT_W) {1'b0}}, quad_sat_reg};

  always @(posedge clk) begin
    if (valid_pack_reg && !pack_tx) begin
      element_reg     <= element_next;
      element_sat_reg <= element_sat_next;
    end
  end

  // Form the beats of a finished element or downlink block
  localparam RECORD_W = 1 + BEAT_W + BEAT_BYTES_W + 1 + CTX_W + TAG_W + GROUP_W + SYMBOL_W + 1 + 1 + 1 + 1 +
      SAT_W;

  wire [               INFO_W-1:0] element_info;
  wire [         ELEM_BYTES_W-1:0] element_bytes;
  wire                             complete;
  wire                             two;
  wire [             2*BEAT_W-1:0] element_vector;
  wire [               BEAT_W-1:0] first_data;
  wire [                SAT_W-1:0] total_sat;
  wire                             item_elem_last;
  wire [             RECORD_W-1:0] first_record;
  wire [             RECORD_W-1:0] second_record;
  wire [CTX_W+TAG_W+GROUP_W+1-1:0] group_fields;

  assign element_info = info_reg[entry_pack_reg*INFO_W+:INFO_W];
  assign element_bytes = element_info[INFO_BYTES_MSB-:ELEM_BYTES_W];
  assign group_fields = element_info[CTX_W+TAG_W+GROUP_W+1-1:0];
  assign complete = valid_pack_reg && (pack_last || pack_tx);
  assign two = TWO_BEATS && !pack_tx && (element_bytes > BEAT_BYTES_LONG);
  assign element_vector = {{(2 * BEAT_W - VECTOR_W) {1'b0}}, element_next};
  assign first_data = pack_tx ? tx_read_data : element_vector[BEAT_W-1:0];
  assign total_sat      = pack_tx ? {{(SAT_W - XA_SAT_W) {1'b0}}, side_pack_reg[FIELD_SAT+:XA_SAT_W]} :
      element_sat_next;
  assign item_elem_last = !pack_tx || side_pack_reg[FIELD_ELEM_LAST];

  assign first_record = {
    pack_tx,
    first_data,
    (pack_tx || two) ? BEAT_BYTES : element_bytes[BEAT_BYTES_W-1:0],
    side_pack_reg[META_W-2],
    group_fields,
    side_pack_reg[FIELD_SYMBOL+:SYMBOL_W],
    item_elem_last && !two,
    side_pack_reg[FIELD_GROUP_LAST] && !two,
    side_pack_reg[FIELD_JOB_LAST] && !two,
    two ? {SAT_W{1'b0}} : total_sat
  };

  assign second_record = {
    1'b0,
    element_vector[2*BEAT_W-1:BEAT_W],
    element_bytes[BEAT_BYTES_W-1:0] - BEAT_BYTES,
    side_pack_reg[META_W-2],
    group_fields,
    side_pack_reg[FIELD_SYMBOL+:SYMBOL_W],
    1'b1,
    side_pack_reg[FIELD_GROUP_LAST],
    side_pack_reg[FIELD_JOB_LAST],
    total_sat
  };

  // Send one beat a cycle
  // An element of two beats holds the second one back for a cycle. apply
  // spaces elements by their passes, and no element has more beats than
  // passes, so at most one beat ever waits.
  reg                beat_valid_reg;
  reg [RECORD_W-1:0] beat_reg;
  reg                pending_valid_reg;
  reg [RECORD_W-1:0] pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg    <= 1'b0;
      pending_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg    <= complete || pending_valid_reg;
      pending_valid_reg <= complete && (pending_valid_reg || two);
    end
  end

  always @(posedge clk) begin
    if (pending_valid_reg) begin
      beat_reg <= pending_reg;
    end else if (complete) begin
      beat_reg <= first_record;
    end
    if (complete) begin
      pending_reg <= pending_valid_reg ? first_record : second_record;
    end
  end

  wire [CTX_W-1:0] beat_ctx;
  wire [TAG_W-1:0] beat_tag;
  wire [GROUP_W-1:0] beat_group;
  wire beat_ns;

  assign {m_beat_tx, m_beat_data, m_beat_bytes, m_beat_entry, beat_ns, beat_group, beat_tag, beat_ctx,
          m_beat_symbol, m_beat_elem_last, m_beat_group_last, m_beat_job_last, m_beat_sat} = beat_reg;

  assign m_beat_valid = beat_valid_reg;
  assign m_beat_ctx = beat_ctx;
  assign m_beat_tag = beat_tag;
  assign m_beat_group = beat_group;
  assign m_beat_ns = beat_ns;

  wire unused_record;
  assign unused_record = ^{s_grp_rec, s_grp_prm, s_xa_data, load_passes, entry_passes[2], element_info,
                           side_pack_reg, hold_meta_reg, side_lanes};

endmodule
