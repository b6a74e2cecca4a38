// Gram word rounding

module hmd_gram_round #(
    parameter IN_WIDTH = 40,
    parameter ALIGN = 17,
    parameter OUT_WIDTH = 18,
    // Derived, leave at default
    parameter SHIFT_WIDTH = $clog2(IN_WIDTH + ALIGN)
) (
    input  wire                   clk,
    input  wire                   en,
    input  wire [SHIFT_WIDTH-1:0] shift,
    input  wire [   IN_WIDTH-1:0] value,
    output wire [  OUT_WIDTH-1:0] word
);

  localparam ALIGNED_WIDTH = IN_WIDTH + ALIGN;
  localparam CLAMP_WIDTH = OUT_WIDTH + 2;
  localparam [CLAMP_WIDTH-1:0] CLAMP_MAX = {1'b0, {(CLAMP_WIDTH - 1) {1'b1}}};
  localparam [CLAMP_WIDTH-1:0] CLAMP_MIN = {1'b1, {(CLAMP_WIDTH - 1) {1'b0}}};
  localparam [OUT_WIDTH-1:0] WORD_MAX = {1'b0, {(OUT_WIDTH - 1) {1'b1}}};
  localparam [OUT_WIDTH-1:0] WORD_MIN = {1'b1, {(OUT_WIDTH - 1) {1'b0}}};

  wire signed [ALIGNED_WIDTH-1:0] aligned;
  wire signed [ALIGNED_WIDTH-1:0] shifted;
  wire                            above;
  wire                            below;
  reg         [  CLAMP_WIDTH-1:0] half_reg;
  wire        [  CLAMP_WIDTH-1:0] halved;
  wire                            word_above;
  wire                            word_below;

  // Shift and clamp
  // The shift keeps one bit below the result, and the value is clamped to a
  // width where it still saturates the same way.
  assign aligned = $signed({value, {ALIGN{1'b0}}});
  assign shifted = aligned >>> shift;
  assign above   = !shifted[ALIGNED_WIDTH-1] && (|shifted[ALIGNED_WIDTH-2:CLAMP_WIDTH-1]);
  assign below   = shifted[ALIGNED_WIDTH-1] && !(&shifted[ALIGNED_WIDTH-2:CLAMP_WIDTH-1]);

  always @(posedge clk) begin
    if (en) begin
      half_reg <= above ? CLAMP_MAX : (below ? CLAMP_MIN : shifted[CLAMP_WIDTH-1:0]);
    end
  end

  // Round half up and saturate
  assign halved     = {half_reg[CLAMP_WIDTH-1], half_reg[CLAMP_WIDTH-1:1]} +
      {{(CLAMP_WIDTH - 1) {1'b0}}, half_reg[0]};
  assign word_above = !halved[CLAMP_WIDTH-1] && (|halved[CLAMP_WIDTH-2:OUT_WIDTH-1]);
  assign word_below = halved[CLAMP_WIDTH-1] && !(&halved[CLAMP_WIDTH-2:OUT_WIDTH-1]);
  assign word = word_above ? WORD_MAX : (word_below ? WORD_MIN : halved[OUT_WIDTH-1:0]);

endmodule
