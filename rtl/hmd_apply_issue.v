// Jacobi pass issue

`include "hmd_defs.vh"

module hmd_apply_issue #(
    parameter NUM_LAYERS = 16,
    parameter TAG_W = 8,
    // Derived, leave at default
    parameter PASS_W = 3,
    parameter BLOCK_W = $clog2(`HMD_MAX_BLOCKS)
) (
    input  wire                       ret_issue,
    input  wire                       ret_valid,
    input  wire                       ret_entry,
    input  wire [         PASS_W-1:0] ret_pass,
    input  wire [          TAG_W-1:0] ret_tag,
    input  wire [    `HMD_BEAT_W-1:0] ret_data,
    input  wire                       beat_tx,
    input  wire                       beat_start,
    input  wire                       beat_done,
    input  wire                       beat_jacobi,
    input  wire                       beat_slot,
    input  wire [`HMD_D_LAYERS_W-1:0] beat_layers,
    input  wire [        BLOCK_W-1:0] beat_block,
    input  wire                       beat_elem_end,
    input  wire [`HMD_U_SYMBOL_W-1:0] beat_symbol,
    input  wire                       beat_group_last,
    input  wire                       beat_job_last,
    input  wire [    `HMD_BEAT_W-1:0] beat_data,
    output wire                       step_first,
    output wire                       step_done,
    output wire                       step_tx,
    output wire                       step_pass,
    output wire                       step_filter,
    output wire [         PASS_W-1:0] step_count,
    output wire [        BLOCK_W-1:0] step_block,
    output wire                       step_elem_last,
    output wire                       step_entry,
    output wire [`HMD_U_SYMBOL_W-1:0] step_symbol,
    output wire                       step_group_last,
    output wire                       step_job_last,
    output wire [    `HMD_BEAT_W-1:0] step_data,
    output wire                       rd_slot,
    output wire [    `HMD_WBLK_W-1:0] rd_block
);

  localparam LANES = `HMD_LANES;
  localparam LANE_W = 2 * `HMD_IQ_W;
  localparam SYMBOL_W = `HMD_U_SYMBOL_W;

  // Fields of the element tag that travels through the loop
  localparam T_JOB_LAST = 0;
  localparam T_GROUP_LAST = 1;
  localparam T_SYMBOL = 2;
  localparam T_ELEM_LAST = T_SYMBOL + SYMBOL_W;

  // Describe the step
  // A returning pass owns the array in its cycle, so it wins over a beat.
  assign step_first      = !ret_issue && (beat_tx || beat_start);
  assign step_done       = beat_done || ret_issue;
  assign step_tx         = !ret_issue && beat_tx;
  assign step_pass       = ret_issue;
  assign step_filter     = !ret_issue && beat_jacobi;
  assign step_count      = ret_pass;
  assign step_block      = beat_block;
  assign step_elem_last  = ret_issue ? ret_tag[T_ELEM_LAST] : beat_elem_end;
  assign step_entry      = ret_issue ? ret_entry : beat_slot;
  assign step_symbol     = ret_issue ? ret_tag[T_SYMBOL+:SYMBOL_W] : beat_symbol;
  assign step_group_last = ret_issue ? ret_tag[T_GROUP_LAST] : beat_elem_end && beat_group_last;
  assign step_job_last   = ret_issue ? ret_tag[T_JOB_LAST] : beat_elem_end && beat_job_last;

  // Read the R rows for a pass and the beat's block otherwise
  assign rd_slot         = ret_issue ? ret_entry : beat_slot;
  assign rd_block        = ret_issue ? `HMD_WBLK_R : {1'b0, beat_block};

  // Place the symbols on the lanes
  // A downlink row repeats the layer symbols once per antenna it holds, and
  // lanes at or above the layer count are cleared.
  reg [`HMD_BEAT_W-1:0] symbols;

  always @(*) begin : b_symbols
    integer c;

    for (c = 0; c < LANES; c = c + 1) begin
      if ((c % NUM_LAYERS) < beat_layers) begin
        symbols[c*LANE_W+:LANE_W] = beat_data[(c%NUM_LAYERS)*LANE_W+:LANE_W];
      end else begin
        symbols[c*LANE_W+:LANE_W] = {LANE_W{1'b0}};
      end
    end
  end

  // Select the pass vector
  // The return flag of the update selects the data, and its reservation,
  // which is the same flag from a register of apply, steers the control, so
  // that neither register drives both loads.
  assign step_data = ret_valid ? ret_data : beat_tx ? symbols : beat_data;

  wire unused_tag;
  assign unused_tag = ret_tag[T_ELEM_LAST+1];

endmodule
