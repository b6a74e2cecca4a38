// Precoder row norms

`include "hmd_defs.vh"

module hmd_precode_norm #(
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter SLOTS = NUM_LAYERS / 2,
    parameter WORD_W = 2 * `HMD_WORK_W,
    parameter ROW_INDEX_W = 4,
    parameter TQ_W = 6
) (
    input  wire                               clk,
    input  wire                               clear,
    input  wire [NUM_LAYERS*`HMD_POWER_W-1:0] power,
    // Rows of Wf, one chunk per cycle
    input  wire                               row_valid,
    input  wire [            ROW_INDEX_W-1:0] row_index,
    input  wire                               row_last,
    input  wire [           SLOTS*WORD_W-1:0] row_data,
    // Inverse square root request of one row
    output wire                               req_valid,
    output wire [          `HMD_RCP_IN_W-1:0] req_value,
    output wire [            ROW_INDEX_W-1:0] req_row,
    output wire [                   TQ_W-1:0] req_tq,
    output wire [           `HMD_POWER_W-1:0] req_power
);

  localparam X_W = `HMD_WORK_W;
  localparam HALF_W = X_W / 2;
  localparam PW_W = `HMD_POWER_W;
  localparam ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;
  localparam PARTS = 2 * SLOTS;
  localparam PART_W = X_W + HALF_W + 1;
  localparam SQUARE_W = 2 * X_W;
  localparam GROUPS = (SLOTS + 3) / 4;
  localparam GROUP_W = SQUARE_W + 2;
  localparam NORM_W = 54;
  localparam PIECE_W = 14;
  localparam PIECES = 4;
  localparam PIECE_PRODUCT_W = PW_W + PIECE_W;
  localparam MPROD_W = PW_W + NORM_W;
  localparam BITLEN_W = 7;
  localparam PW_BITLEN_W = 5;
  localparam Q_W = 5;
  localparam SHIFTED_W = 34;
  localparam [BITLEN_W-1:0] PRODUCT_LIMIT = 32;
  localparam [BITLEN_W-1:0] EXCESS_OFFSET = 31;
  localparam [PW_BITLEN_W-1:0] POWER_TARGET = 16;

  genvar lane;
  integer sum_index;
  integer piece_index;

  // Bit length of an unsigned value
  function [BITLEN_W-1:0] bitlen_m;
    input [MPROD_W-1:0] value;
    integer position;
    begin
      bitlen_m = {BITLEN_W{1'b0}};
      for (position = 0; position < MPROD_W; position = position + 1) begin
        if (value[position]) begin
          bitlen_m = position[BITLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  function [PW_BITLEN_W-1:0] bitlen_pw;
    input [PW_W-1:0] value;
    integer position;
    begin
      bitlen_pw = {PW_BITLEN_W{1'b0}};
      for (position = 0; position < PW_W; position = position + 1) begin
        if (value[position]) begin
          bitlen_pw = position[PW_BITLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // Square every part, |z|^2 = z * z_high * 2^12 + z * z_low
  reg n1_valid_reg;
  reg n1_last_reg;
  reg [ROW_INDEX_W-1:0] n1_row_reg;
  reg [PARTS*2*PART_W-1:0] n1_part_reg;

  always @(posedge clk) begin
    if (clear) begin
      n1_valid_reg <= 1'b0;
    end else begin
      n1_valid_reg <= row_valid;
    end
  end

  always @(posedge clk) begin
    n1_last_reg <= row_last;
    n1_row_reg  <= row_index;
  end

  generate
    for (lane = 0; lane < PARTS; lane = lane + 1) begin : g_square
      wire signed [X_W-1:0] z;

      assign z = row_data[lane*X_W+:X_W];

      always @(posedge clk) begin
        n1_part_reg[(2*lane)*PART_W+:PART_W]   <= z * $signed(z[X_W-1:HALF_W]);
        n1_part_reg[(2*lane+1)*PART_W+:PART_W] <= z * $signed({1'b0, z[HALF_W-1:0]});
      end
    end
  endgenerate

  // Sum the parts of each lane
  reg n2_valid_reg;
  reg n2_last_reg;
  reg [ROW_INDEX_W-1:0] n2_row_reg;
  reg [SLOTS*SQUARE_W-1:0] n2_square_reg;

  always @(posedge clk) begin
    if (clear) begin
      n2_valid_reg <= 1'b0;
    end else begin
      n2_valid_reg <= n1_valid_reg;
    end
  end

  always @(posedge clk) begin
    n2_last_reg <= n1_last_reg;
    n2_row_reg  <= n1_row_reg;
  end

  generate
    for (lane = 0; lane < SLOTS; lane = lane + 1) begin : g_lane
      wire [SQUARE_W-1:0] re_high;
      wire [SQUARE_W-1:0] re_low;
      wire [SQUARE_W-1:0] im_high;
      wire [SQUARE_W-1:0] im_low;
      wire [  PART_W-1:0] re_high_part;
      wire [  PART_W-1:0] re_low_part;
      wire [  PART_W-1:0] im_high_part;
      wire [  PART_W-1:0] im_low_part;

      assign re_high_part = n1_part_reg[(4*lane)*PART_W+:PART_W];
      assign re_low_part = n1_part_reg[(4*lane+1)*PART_W+:PART_W];
      assign im_high_part = n1_part_reg[(4*lane+2)*PART_W+:PART_W];
      assign im_low_part = n1_part_reg[(4*lane+3)*PART_W+:PART_W];

      assign re_high = {re_high_part[SQUARE_W-HALF_W-1:0], {HALF_W{1'b0}}};
      assign im_high = {im_high_part[SQUARE_W-HALF_W-1:0], {HALF_W{1'b0}}};
      assign re_low = {{(SQUARE_W - PART_W) {re_low_part[PART_W-1]}}, re_low_part};
      assign im_low = {{(SQUARE_W - PART_W) {im_low_part[PART_W-1]}}, im_low_part};

      always @(posedge clk) begin
        n2_square_reg[lane*SQUARE_W+:SQUARE_W] <= re_high + re_low + im_high + im_low;
      end

      wire unused_high;

      assign unused_high = &{1'b0, re_high_part[PART_W-1:SQUARE_W-HALF_W], im_high_part[PART_W-1:SQUARE_W-HALF_W]};
    end
  endgenerate

  // Sum the lanes in groups of four
  reg n3_valid_reg;
  reg n3_last_reg;
  reg [ROW_INDEX_W-1:0] n3_row_reg;
  reg [GROUPS*GROUP_W-1:0] n3_group_reg;

  always @(posedge clk) begin
    if (clear) begin
      n3_valid_reg <= 1'b0;
    end else begin
      n3_valid_reg <= n2_valid_reg;
    end
  end

  always @(posedge clk) begin
    n3_last_reg <= n2_last_reg;
    n3_row_reg  <= n2_row_reg;
  end

  wire [4*GROUPS*SQUARE_W-1:0] group_terms;

  assign group_terms = {{((4 * GROUPS - SLOTS) * SQUARE_W) {1'b0}}, n2_square_reg};

  generate
    for (lane = 0; lane < GROUPS; lane = lane + 1) begin : g_group
      always @(posedge clk) begin
        n3_group_reg[lane*GROUP_W+:GROUP_W] <= {{(GROUP_W - SQUARE_W) {1'b0}}, group_terms[(4*lane)*SQUARE_W+:SQUARE_W]}
            + {{(GROUP_W - SQUARE_W) {1'b0}}, group_terms[(4*lane+1)*SQUARE_W+:SQUARE_W]}
            + {{(GROUP_W - SQUARE_W) {1'b0}}, group_terms[(4*lane+2)*SQUARE_W+:SQUARE_W]}
            + {{(GROUP_W - SQUARE_W) {1'b0}}, group_terms[(4*lane+3)*SQUARE_W+:SQUARE_W]};
      end
    end
  endgenerate

  // Accumulate the row, n[l] = sum of |Wf[l][k]|^2
  reg [NORM_W-1:0] acc_reg;
  reg n4_valid_reg;
  reg [ROW_INDEX_W-1:0] n4_row_reg;
  reg [NORM_W-1:0] n4_norm_reg;
  reg [PW_W-1:0] n4_power_reg;
  reg [NORM_W-1:0] row_total;

  always @(*) begin
    row_total = acc_reg;
    for (sum_index = 0; sum_index < GROUPS; sum_index = sum_index + 1) begin
      row_total = row_total + {{(NORM_W - GROUP_W) {1'b0}}, n3_group_reg[sum_index*GROUP_W+:GROUP_W]};
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      acc_reg      <= {NORM_W{1'b0}};
      n4_valid_reg <= 1'b0;
    end else begin
      n4_valid_reg <= n3_valid_reg && n3_last_reg;
      if (n3_valid_reg) begin
        acc_reg <= n3_last_reg ? {NORM_W{1'b0}} : row_total;
      end
    end
  end

  always @(posedge clk) begin
    n4_row_reg   <= n3_row_reg;
    n4_norm_reg  <= row_total;
    n4_power_reg <= power[n3_row_reg[ROW_W-1:0]*PW_W+:PW_W];
  end

  // m = pw * n, from four partial products
  reg m1_valid_reg;
  reg [ROW_INDEX_W-1:0] m1_row_reg;
  reg [PW_W-1:0] m1_power_reg;
  reg [PIECES*PIECE_PRODUCT_W-1:0] m1_piece_reg;

  wire [PIECES*PIECE_W-1:0] norm_pieces;

  assign norm_pieces = {{(PIECES * PIECE_W - NORM_W) {1'b0}}, n4_norm_reg};

  always @(posedge clk) begin
    if (clear) begin
      m1_valid_reg <= 1'b0;
    end else begin
      m1_valid_reg <= n4_valid_reg;
    end
  end

  generate
    for (lane = 0; lane < PIECES; lane = lane + 1) begin : g_piece
      always @(posedge clk) begin
        m1_piece_reg[lane*PIECE_PRODUCT_W+:PIECE_PRODUCT_W] <= n4_power_reg * norm_pieces[lane*PIECE_W+:PIECE_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    m1_row_reg   <= n4_row_reg;
    m1_power_reg <= n4_power_reg;
  end

  reg m2_valid_reg;
  reg [ROW_INDEX_W-1:0] m2_row_reg;
  reg [PW_W-1:0] m2_power_reg;
  reg [MPROD_W-1:0] m2_product_reg;
  reg [MPROD_W-1:0] product_sum;

  always @(*) begin
    product_sum = {MPROD_W{1'b0}};
    for (piece_index = 0; piece_index < PIECES; piece_index = piece_index + 1) begin
      product_sum = product_sum + ({{(MPROD_W - PIECE_PRODUCT_W) {1'b0}},
                                    m1_piece_reg[piece_index*PIECE_PRODUCT_W+:PIECE_PRODUCT_W]}
                                   << (piece_index * PIECE_W));
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      m2_valid_reg <= 1'b0;
    end else begin
      m2_valid_reg <= m1_valid_reg;
    end
  end

  always @(posedge clk) begin
    m2_row_reg     <= m1_row_reg;
    m2_power_reg   <= m1_power_reg;
    m2_product_reg <= product_sum;
  end

  // q = max(0, ceil((bitlen(m) - 32) / 2)) and the power normalized to 16 bits
  reg q_valid_reg;
  reg [ROW_INDEX_W-1:0] q_row_reg;
  reg [MPROD_W-1:0] q_product_reg;
  reg [Q_W-1:0] q_reg;
  reg [PW_BITLEN_W-1:0] q_pe_reg;
  reg [PW_W-1:0] q_power_reg;

  wire [BITLEN_W-1:0] product_bits;
  wire [BITLEN_W-1:0] excess;
  wire [PW_BITLEN_W-1:0] power_bits;
  wire [PW_BITLEN_W-1:0] power_shift;

  assign product_bits = bitlen_m(m2_product_reg);
  assign excess       = product_bits - EXCESS_OFFSET;
  assign power_bits   = bitlen_pw(m2_power_reg);
  assign power_shift  = POWER_TARGET - power_bits;

  always @(posedge clk) begin
    if (clear) begin
      q_valid_reg <= 1'b0;
    end else begin
      q_valid_reg <= m2_valid_reg;
    end
  end

  always @(posedge clk) begin
    q_row_reg     <= m2_row_reg;
    q_product_reg <= m2_product_reg;
    q_reg         <= (product_bits > PRODUCT_LIMIT) ? excess[Q_W:1] : {Q_W{1'b0}};
    q_pe_reg      <= power_shift;
    q_power_reg   <= m2_power_reg << power_shift;
  end

  // v = usat32(rnd(m, 2q)), formed as (floor(2m / 4^q) + 1) / 2
  reg v_valid_reg;
  reg [ROW_INDEX_W-1:0] v_row_reg;
  reg [`HMD_RCP_IN_W-1:0] v_reg;
  reg [TQ_W-1:0] v_tq_reg;
  reg [PW_W-1:0] v_power_reg;

  wire [MPROD_W:0] doubled;
  wire [MPROD_W:0] shifted;
  wire [SHIFTED_W:0] rounded;

  assign doubled = {q_product_reg, 1'b0};
  assign shifted = doubled >> {q_reg, 1'b0};
  assign rounded = {1'b0, shifted[SHIFTED_W-1:0]} + 1'b1;

  always @(posedge clk) begin
    if (clear) begin
      v_valid_reg <= 1'b0;
    end else begin
      v_valid_reg <= q_valid_reg;
    end
  end

  always @(posedge clk) begin
    v_row_reg   <= q_row_reg;
    v_reg       <= rounded[SHIFTED_W-1] ? {`HMD_RCP_IN_W{1'b1}} : rounded[SHIFTED_W-2:1];
    v_tq_reg    <= {1'b0, q_reg} + {1'b0, q_pe_reg};
    v_power_reg <= q_power_reg;
  end

  assign req_valid = v_valid_reg;
  assign req_value = v_reg;
  assign req_row   = v_row_reg;
  assign req_tq    = v_tq_reg;
  assign req_power = v_power_reg;

  // Unused sideband
  wire unused_norm;

  assign unused_norm = &{1'b0, excess[0], excess[BITLEN_W-1:Q_W+1], rounded[SHIFTED_W], rounded[0],
                         shifted[MPROD_W:SHIFTED_W]};

endmodule
