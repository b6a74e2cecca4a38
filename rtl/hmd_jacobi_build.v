// Jacobi weight build

`include "hmd_defs.vh"

module hmd_jacobi_build #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter NUM_BLOCKS = NUM_ANT / `HMD_LANES,
    parameter UPPER = NUM_LAYERS * (NUM_LAYERS + 1) / 2,
    parameter A_WORD_W = 2 * `HMD_CHOL_W,
    parameter ROW_INDEX_W = 4,
    parameter GEN_W = `HMD_RCP_TAG_W - ROW_INDEX_W,
    parameter ANT_INDEX_W = 6,
    parameter DD_OUT_W = 32,
    parameter BLOCK_INDEX_W = 2
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  flush,
    // Group start and settings
    input  wire                                  take,
    input  wire                                  take_jacobi,
    input  wire        [     UPPER*A_WORD_W-1:0] take_a,
    input  wire        [            NUM_ANT-1:0] take_mask,
    input  wire        [              GEN_W-1:0] gen,
    input  wire        [    `HMD_D_LAYERS_W-1:0] layers,
    input  wire signed [     `HMD_BFP_EXP_W-1:0] f,
    input  wire                                  claimed,
    // Reciprocal requests
    output wire                                  req_valid,
    input  wire                                  req_ready,
    output wire        [      `HMD_RCP_IN_W-1:0] req_value,
    output wire        [     `HMD_RCP_TAG_W-1:0] req_tag,
    input  wire                                  rsp_valid,
    input  wire        [     `HMD_RCP_TAG_W-1:0] rsp_tag,
    input  wire        [     `HMD_RCP_EXP_W-1:0] rsp_exp,
    input  wire        [    `HMD_RCP_MANT_W-1:0] rsp_recip,
    // Channel-estimate buffer
    output wire                                  ceb_rd_en,
    output wire        [      BLOCK_INDEX_W-1:0] ceb_rd_block,
    output wire        [        ROW_INDEX_W-1:0] ceb_rd_layer,
    input  wire        [        `HMD_BEAT_W-1:0] ceb_rd_data,
    output wire                                  read_done,
    // W slot writes
    output wire                                  bld_we,
    output wire        [        ROW_INDEX_W-1:0] bld_row,
    output wire        [        `HMD_WBLK_W-1:0] bld_block,
    output wire        [        `HMD_BEAT_W-1:0] bld_wdata,
    output wire                                  bld_shift_we,
    output wire        [        ANT_INDEX_W-1:0] bld_shift_row,
    output wire        [       `HMD_SHIFT_W-1:0] bld_shift,
    output wire                                  jr_we,
    output wire        [        ROW_INDEX_W-1:0] jr_layer,
    output wire        [          `HMD_JR_W-1:0] jr_data,
    // Parameter step and completion
    output wire                                  dd_ready,
    output wire        [NUM_LAYERS*DD_OUT_W-1:0] dd_vec,
    output wire                                  written
);

  localparam C_W = `HMD_CHOL_W;
  localparam MANT_W = `HMD_RCP_MANT_W;
  localparam EXP_W = `HMD_RCP_EXP_W;
  localparam M_W = `HMD_W_MANT_W;
  localparam SH_W = `HMD_SHIFT_W;
  localparam ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;
  localparam BLOCK_W = (NUM_BLOCKS > 1) ? $clog2(NUM_BLOCKS) : 1;
  localparam PARTS = 2 * NUM_LAYERS;
  localparam LANE_BITS = `HMD_BEAT_W / `HMD_LANES;
  localparam IQ_W = `HMD_IQ_W;
  localparam SHM_W = 7;
  localparam ROW_STAGES = 6;

  localparam LAYERS_W = `HMD_D_LAYERS_W;
  localparam [LAYERS_W-1:0] LAYER_COUNT = NUM_LAYERS[LAYERS_W-1:0];
  localparam [LAYERS_W-1:0] LAST_ROW = LAYER_COUNT - 1;
  localparam [ANT_INDEX_W-1:0] R_SHIFT_ROW = `HMD_JAC_R_SHIFT_ROW;
  localparam [SHM_W-1:0] SHM_BIAS = 12;

  genvar lane;
  genvar layer;
  integer block_index;

  // Upper-triangle entry (i, j), i <= j, of the hand-over
  function automatic integer upper_index;
    input integer i;
    input integer j;
    begin
      upper_index = i * NUM_LAYERS - i * (i - 1) / 2 + (j - i);
    end
  endfunction

  wire clear;
  wire [NUM_LAYERS-1:0] layer_mask;
  wire [NUM_LAYERS-1:0] mr_valid;

  assign clear = !rst_n || flush;

  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_layer_mask
      assign layer_mask[layer] = (layer < layers);
    end
  endgenerate

  // Group state
  // The counters below stop at their ends, so a finished group stays quiet
  // until the next take reloads them.
  reg run_reg;
  reg [UPPER*A_WORD_W-1:0] a_reg;
  reg [NUM_ANT-1:0] mask_reg;
  reg [NUM_BLOCKS-1:0] blocks_reg;

  always @(posedge clk) begin
    if (clear) begin
      run_reg <= 1'b0;
    end else if (take) begin
      run_reg <= take_jacobi;
    end
  end

  // Capture A and the mask
  generate
    for (lane = 0; lane < NUM_BLOCKS; lane = lane + 1) begin : g_blocks
      always @(posedge clk) begin
        if (take && take_jacobi) begin
          blocks_reg[lane] <= |take_mask[`HMD_LANES*lane+:`HMD_LANES];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (take && take_jacobi) begin
      a_reg    <= take_a;
      mask_reg <= take_mask;
    end
  end


  // Diagonal reciprocals
  wire accept;
  wire [ROW_INDEX_W-1:0] rsp_layer;
  wire [NUM_LAYERS*C_W-1:0] diagonal;
  wire [NUM_LAYERS*MANT_W-1:0] mr_vec;
  wire [NUM_LAYERS*EXP_W-1:0] k_vec;

  generate
    for (layer = 0; layer < NUM_LAYERS; layer = layer + 1) begin : g_diagonal
      assign diagonal[layer*C_W+:C_W] = a_reg[upper_index(layer, layer)*A_WORD_W+:C_W];
    end
  endgenerate

  hmd_jacobi_pivot #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_pivot (
      .clk         (clk),
      .clear       (clear),
      .take        (take),
      .run         (run_reg),
      .gen         (gen),
      .layers      (layers),
      .layer_mask  (layer_mask),
      .diagonal    (diagonal),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req_value   (req_value),
      .req_tag     (req_tag),
      .rsp_valid   (rsp_valid),
      .rsp_tag     (rsp_tag),
      .rsp_exp     (rsp_exp),
      .rsp_recip   (rsp_recip),
      .accept      (accept),
      .accept_layer(rsp_layer),
      .mr_valid    (mr_valid),
      .mr_vec      (mr_vec),
      .k_vec       (k_vec),
      .dd_vec      (dd_vec),
      .dd_ready    (dd_ready)
  );

  // Rows of R
  wire [ROW_STAGES:1] row_stages;
  wire [ROW_INDEX_W-1:0] row_write_index;
  wire [SH_W-1:0] row_shift;
  wire [PARTS*M_W-1:0] row_mantissa;

  hmd_jacobi_rows #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_rows (
      .clk         (clk),
      .clear       (clear),
      .take        (take),
      .run         (run_reg),
      .claimed     (claimed),
      .layers      (layers),
      .a_words     (a_reg),
      .mr_valid    (mr_valid),
      .mr_vec      (mr_vec),
      .k_vec       (k_vec),
      .row_stages  (row_stages),
      .row_layer   (row_write_index),
      .row_shift   (row_shift),
      .row_mantissa(row_mantissa)
  );

  // Copy Hm row by row into the active blocks
  // A copy op writes three cycles after it issues, so it yields to a row of R
  // that is three stages from its write.
  reg copy_pending_reg;
  reg [BLOCK_W-1:0] copy_block_reg;
  reg [`HMD_D_LAYERS_W-1:0] copy_row_reg;
  reg [BLOCK_W-1:0] first_block;
  reg [BLOCK_W-1:0] next_block;
  reg next_found;

  wire copy_go;
  wire copy_row_last;
  wire copy_last;
  wire copy_read;

  always @(*) begin
    first_block = {BLOCK_W{1'b0}};
    for (block_index = NUM_BLOCKS - 1; block_index >= 0; block_index = block_index - 1) begin
      if (take_mask[`HMD_LANES*block_index+:`HMD_LANES] != {`HMD_LANES{1'b0}}) begin
        first_block = block_index[BLOCK_W-1:0];
      end
    end

    next_block = copy_block_reg;
    next_found = 1'b0;
    for (block_index = NUM_BLOCKS - 1; block_index >= 0; block_index = block_index - 1) begin
      if (blocks_reg[block_index] && (block_index[BLOCK_W-1:0] > copy_block_reg)) begin
        next_block = block_index[BLOCK_W-1:0];
        next_found = 1'b1;
      end
    end
  end

  assign copy_go       = run_reg && claimed && copy_pending_reg && !row_stages[3];
  assign copy_row_last = (copy_row_reg == LAST_ROW);
  assign copy_last     = copy_row_last && !next_found;
  assign copy_read     = copy_go && (copy_row_reg < layers);

  always @(posedge clk) begin
    if (clear) begin
      copy_pending_reg <= 1'b0;
    end else if (take) begin
      copy_pending_reg <= take_jacobi;
      copy_block_reg   <= first_block;
      copy_row_reg     <= {`HMD_D_LAYERS_W{1'b0}};
    end else if (copy_go) begin
      if (copy_row_last) begin
        copy_row_reg   <= {`HMD_D_LAYERS_W{1'b0}};
        copy_block_reg <= next_block;
        if (!next_found) begin
          copy_pending_reg <= 1'b0;
        end
      end else begin
        copy_row_reg <= copy_row_reg + 1'b1;
      end
    end
  end

  wire [BLOCK_INDEX_W-1:0] block_wide;

  generate
    if (NUM_BLOCKS > 2) begin : g_four_blocks
      assign block_wide = copy_block_reg;
    end else if (NUM_BLOCKS > 1) begin : g_two_blocks
      assign block_wide = {1'b0, copy_block_reg};
    end else begin : g_one_block
      wire unused_block;

      assign block_wide   = {BLOCK_INDEX_W{1'b0}};
      assign unused_block = &{1'b0, copy_block_reg, next_block};
    end
  endgenerate

  // Read the estimate beat from registers
  reg c0_valid_reg;
  reg c0_read_reg;
  reg c0_last_reg;
  reg [BLOCK_INDEX_W-1:0] c0_block_reg;
  reg [ROW_INDEX_W-1:0] c0_row_reg;

  always @(posedge clk) begin
    if (clear) begin
      c0_valid_reg <= 1'b0;
      c0_read_reg  <= 1'b0;
    end else begin
      c0_valid_reg <= copy_go;
      c0_read_reg  <= copy_read;
    end
  end

  always @(posedge clk) begin
    c0_last_reg  <= copy_last;
    c0_block_reg <= block_wide;
    c0_row_reg   <= copy_row_reg[ROW_INDEX_W-1:0];
  end

  assign ceb_rd_en    = c0_read_reg;
  assign ceb_rd_block = c0_block_reg;
  assign ceb_rd_layer = c0_row_reg;

  // Conjugate the beat, with sat16 on the negated imaginary part
  reg c1_valid_reg;
  reg c1_read_reg;
  reg c1_last_reg;
  reg [BLOCK_INDEX_W-1:0] c1_block_reg;
  reg [ROW_INDEX_W-1:0] c1_row_reg;
  reg c2_valid_reg;
  reg c2_last_reg;
  reg [BLOCK_INDEX_W-1:0] c2_block_reg;
  reg [ROW_INDEX_W-1:0] c2_row_reg;
  reg [`HMD_BEAT_W-1:0] c2_data_reg;

  wire [`HMD_LANES-1:0] lane_mask;

  always @(posedge clk) begin
    if (clear) begin
      c1_valid_reg <= 1'b0;
      c2_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= c0_valid_reg;
      c2_valid_reg <= c1_valid_reg;
    end
  end

  always @(posedge clk) begin
    c1_read_reg  <= c0_read_reg;
    c1_last_reg  <= c0_last_reg;
    c1_block_reg <= c0_block_reg;
    c1_row_reg   <= c0_row_reg;
    c2_last_reg  <= c1_last_reg;
    c2_block_reg <= c1_block_reg;
    c2_row_reg   <= c1_row_reg;
  end

  generate
    if (NUM_BLOCKS > 1) begin : g_mask_blocks
      assign lane_mask = mask_reg[c1_block_reg[BLOCK_W-1:0]*`HMD_LANES+:`HMD_LANES];
    end else begin : g_mask_one
      assign lane_mask = mask_reg[`HMD_LANES-1:0];
    end
  endgenerate

  generate
    for (lane = 0; lane < `HMD_LANES; lane = lane + 1) begin : g_conj
      wire [IQ_W-1:0] h_re;
      wire [IQ_W-1:0] h_im;
      wire [IQ_W-1:0] negated;
      wire [IQ_W-1:0] conj_im;
      wire live;

      assign h_re = ceb_rd_data[lane*LANE_BITS+:IQ_W];
      assign h_im = ceb_rd_data[lane*LANE_BITS+IQ_W+:IQ_W];
      assign negated = -h_im;
      assign conj_im = (h_im == {1'b1, {(IQ_W - 1) {1'b0}}}) ? {1'b0, {(IQ_W - 1) {1'b1}}} : negated;
      assign live = c1_read_reg && lane_mask[lane];

      always @(posedge clk) begin
        c2_data_reg[lane*LANE_BITS+:LANE_BITS] <= live ? {conj_im, h_re} : {LANE_BITS{1'b0}};
      end
    end
  endgenerate

  // Hold the estimates until the last read has returned
  reg read_done_reg;

  always @(posedge clk) begin
    if (clear || take) begin
      read_done_reg <= 1'b0;
    end else if (c1_valid_reg && c1_last_reg) begin
      read_done_reg <= 1'b1;
    end
  end

  assign read_done = read_done_reg;

  // Write mr[l] and shm[l] = 2f + 2k[l] - 12, one layer a cycle
  // The write is registered, so it yields to a row of R one stage earlier.
  reg [`HMD_D_LAYERS_W-1:0] layer_next_reg;
  reg layer_we_reg;
  reg [ROW_INDEX_W-1:0] layer_reg;
  reg [MANT_W-1:0] layer_mr_reg;
  reg [SH_W-1:0] layer_shm_reg;

  wire [ROW_W-1:0] layer_select;
  wire layer_live;
  wire layer_go;
  wire [EXP_W-1:0] layer_k;
  wire [SHM_W-1:0] shm;

  assign layer_select = layer_next_reg[ROW_W-1:0];
  assign layer_live = (layer_next_reg < layers);
  assign layer_go = run_reg && claimed && (layer_next_reg < LAYER_COUNT) && (!layer_live || mr_valid[layer_select])
      && !row_stages[5];
  assign layer_k = k_vec[layer_select*EXP_W+:EXP_W];
  assign shm = {f[4], f, 1'b0} + {1'b0, layer_k, 1'b0} - SHM_BIAS;

  always @(posedge clk) begin
    if (take) begin
      layer_next_reg <= {`HMD_D_LAYERS_W{1'b0}};
    end else if (layer_go) begin
      layer_next_reg <= layer_next_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      layer_we_reg <= 1'b0;
    end else begin
      layer_we_reg <= layer_go;
    end
  end

  always @(posedge clk) begin
    layer_reg     <= layer_next_reg[ROW_INDEX_W-1:0];
    layer_mr_reg  <= layer_live ? mr_vec[layer_select*MANT_W+:MANT_W] : {MANT_W{1'b0}};
    layer_shm_reg <= layer_live ? shm[SH_W-1:0] : {SH_W{1'b0}};
  end

  assign jr_we    = layer_we_reg;
  assign jr_layer = layer_reg;
  assign jr_data  = layer_mr_reg;

  // W slot ports, rows of R first
  wire row_write;
  wire [`HMD_BEAT_W-1:0] rm_data;

  assign row_write = row_stages[ROW_STAGES];

  generate
    for (lane = 0; lane < `HMD_LANES; lane = lane + 1) begin : g_rm_lane
      if (lane < NUM_LAYERS) begin : g_used
        assign rm_data[lane*LANE_BITS+:LANE_BITS] = {
          row_mantissa[(2*lane+1)*M_W+:M_W], row_mantissa[(2*lane)*M_W+:M_W]
        };
      end else begin : g_empty
        assign rm_data[lane*LANE_BITS+:LANE_BITS] = {LANE_BITS{1'b0}};
      end
    end
  endgenerate

  assign bld_we = row_write || c2_valid_reg;
  assign bld_row = row_write ? row_write_index : c2_row_reg;
  assign bld_block = row_write ? `HMD_WBLK_R : {1'b0, c2_block_reg};
  assign bld_wdata = row_write ? rm_data : c2_data_reg;
  assign bld_shift_we = row_write || layer_we_reg;
  assign bld_shift_row = row_write ? (R_SHIFT_ROW + {{(ANT_INDEX_W - ROW_INDEX_W) {1'b0}}, row_write_index})
      : {{(ANT_INDEX_W - ROW_INDEX_W) {1'b0}}, layer_reg};
  assign bld_shift = row_write ? row_shift : layer_shm_reg;

  // Finish once every row, copy op and layer is written
  reg rows_written_reg;
  reg copy_written_reg;
  reg layers_written_reg;

  always @(posedge clk) begin
    if (clear || take) begin
      rows_written_reg   <= 1'b0;
      copy_written_reg   <= 1'b0;
      layers_written_reg <= 1'b0;
    end else begin
      if (row_write && ({1'b0, row_write_index} == LAST_ROW)) begin
        rows_written_reg <= 1'b1;
      end
      if (c2_valid_reg && c2_last_reg) begin
        copy_written_reg <= 1'b1;
      end
      if (layer_we_reg && ({1'b0, layer_reg} == LAST_ROW)) begin
        layers_written_reg <= 1'b1;
      end
    end
  end

  assign written = run_reg && rows_written_reg && copy_written_reg && layers_written_reg;

  // Unused sideband
  wire unused_build;

  assign unused_build = &{1'b0, shm[SHM_W-1], accept, rsp_layer};

endmodule
