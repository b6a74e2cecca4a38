// Cholesky op schedule

`include "hmd_defs.vh"

module hmd_chol_sched #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    // Derived, leave at default
    parameter SLOTS = NUM_LAYERS / 2,
    parameter NUM_BLOCKS = NUM_ANT / `HMD_LANES,
    parameter CHUNKS = (NUM_ANT + NUM_LAYERS) / SLOTS,
    parameter CHUNK_W = $clog2(CHUNKS),
    parameter ROW_INDEX_W = 4,
    parameter GEN_W = 4,
    parameter OP_TAG_W = 8,
    parameter BLOCK_COUNT_W = 3,
    parameter POS_W = 7,
    parameter OP_TYPE_W = 2
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       gh_take,
    input  wire                       take_jacobi,
    input  wire                       fallback_start,
    // Group settings and state
    input  wire                       busy,
    input  wire                       claimed,
    input  wire [          GEN_W-1:0] gen,
    input  wire [`HMD_D_LAYERS_W-1:0] layers,
    input  wire                       dir,
    input  wire [     NUM_BLOCKS-1:0] blocks,
    // Factorization
    input  wire                       fact_read,
    input  wire [    ROW_INDEX_W-1:0] fact_col,
    input  wire                       fact_pass,
    input  wire [     NUM_LAYERS-1:0] ms_valid,
    // Rows of Z written
    input  wire                       z_we,
    input  wire [        CHUNK_W-1:0] z_chunk,
    // Ops, registered
    output wire                       op_read,
    output wire [      OP_TYPE_W-1:0] op_type,
    output wire [    ROW_INDEX_W-1:0] op_row,
    output wire                       op_pass,
    output wire [        CHUNK_W-1:0] op_chunk,
    output wire [       OP_TAG_W-1:0] op_tag,
    output wire                       op_sub,
    output wire                       op_bwd,
    output wire                       op_row_last,
    output wire                       op_dd_last,
    output wire                       op_ceb_last,
    // Group size for the build estimate
    output wire [  BLOCK_COUNT_W-1:0] active_blocks,
    output wire [          POS_W-1:0] row_cycles
);

  localparam ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;
  localparam BLOCK_W = (NUM_BLOCKS > 1) ? $clog2(NUM_BLOCKS) : 1;
  localparam BLOCK_CHUNKS = `HMD_LANES / SLOTS;
  localparam BLOCK_CHUNK_W = $clog2(BLOCK_CHUNKS);
  localparam ID_CHUNKS = 2;
  localparam ZROW_W = 5;
  localparam [POS_W-1:0] ROW_MIN = 7'd8;
  localparam [4:0] SLOTS_COUNT = SLOTS[4:0];

  localparam [1:0] OP_FACT = 2'd0;
  localparam [1:0] OP_FWD = 2'd1;
  localparam [1:0] OP_BWD = 2'd2;

  genvar unit;
  integer list_index;

  // Active blocks in order and the chunk counts
  reg [4*BLOCK_W-1:0] block_list;
  reg [BLOCK_COUNT_W-1:0] block_count;

  always @(*) begin
    block_list  = {4 * BLOCK_W{1'b0}};
    block_count = {BLOCK_COUNT_W{1'b0}};
    for (list_index = 0; list_index < NUM_BLOCKS; list_index = list_index + 1) begin
      if (blocks[list_index]) begin
        block_list[block_count[1:0]*BLOCK_W+:BLOCK_W] = list_index[BLOCK_W-1:0];
        block_count = block_count + 1'b1;
      end
    end
  end

  wire [POS_W-1:0] antenna_chunks;
  wire [POS_W-1:0] id_chunks;
  wire [POS_W-1:0] fwd_chunks;
  wire [POS_W-1:0] row_period;

  assign antenna_chunks = {{(POS_W - BLOCK_COUNT_W) {1'b0}}, block_count} << BLOCK_CHUNK_W;
  assign id_chunks      = dir ? 7'd0 : (layers > SLOTS_COUNT) ? 7'd2 : 7'd1;
  assign fwd_chunks     = id_chunks + antenna_chunks;
  assign row_period     = (antenna_chunks > ROW_MIN) ? antenna_chunks : ROW_MIN;

  // Chunk index of the k-th antenna chunk
  localparam KPOS_W = (CHUNK_W > BLOCK_CHUNK_W + 2) ? CHUNK_W : BLOCK_CHUNK_W + 2;
  localparam integer PART_MASK_VALUE = BLOCK_CHUNKS - 1;
  localparam [CHUNK_W-1:0] FIRST_ANTENNA = ID_CHUNKS;
  localparam [CHUNK_W-1:0] PART_MASK = PART_MASK_VALUE[CHUNK_W-1:0];

  function [CHUNK_W-1:0] antenna_chunk;
    input [KPOS_W-1:0] position;
    input [4*BLOCK_W-1:0] list;
    begin
      antenna_chunk = FIRST_ANTENNA
          + ({{(CHUNK_W - BLOCK_W) {1'b0}}, list[position[BLOCK_CHUNK_W+:2]*BLOCK_W+:BLOCK_W]} << BLOCK_CHUNK_W)
          + (position[CHUNK_W-1:0] & PART_MASK);
    end
  endfunction

  // Rows of Z finished per chunk
  wire [CHUNKS*ZROW_W-1:0] zrows;

  generate
    for (unit = 0; unit < CHUNKS; unit = unit + 1) begin : g_zrows
      localparam [CHUNK_W-1:0] CHUNK_ID = unit;

      reg [ZROW_W-1:0] count_reg;

      always @(posedge clk) begin
        if (gh_take) begin
          count_reg <= {ZROW_W{1'b0}};
        end else if (z_we && (z_chunk == CHUNK_ID)) begin
          count_reg <= count_reg + 1'b1;
        end
      end

      assign zrows[unit*ZROW_W+:ZROW_W] = count_reg;
    end
  endgenerate

  // Forward substitution
  // Rows go in order, identity chunks first. An op waits for the pivot of
  // its row and for the row above in its own chunk, and yields to the
  // factorization, whose ops are fixed in time.
  reg fwd_active_reg;
  reg fwd_issued_reg;
  reg [ROW_INDEX_W-1:0] fwd_row_reg;
  reg [POS_W-1:0] fwd_pos_reg;

  wire [CHUNK_W-1:0] fwd_chunk;
  wire [POS_W-1:0] fwd_antenna;
  wire fwd_pos_last;
  wire fwd_row_last;
  wire fwd_go;

  assign fwd_antenna = fwd_pos_reg - id_chunks;
  assign fwd_chunk = (fwd_pos_reg < id_chunks) ? fwd_pos_reg[CHUNK_W-1:0] : antenna_chunk(
      fwd_antenna[KPOS_W-1:0], block_list
  );
  assign fwd_pos_last = (fwd_pos_reg == fwd_chunks - 7'd1);
  assign fwd_row_last = ({1'b0, fwd_row_reg} == layers - 1'b1);
  assign fwd_go       = fwd_active_reg && !fact_read && ms_valid[fwd_row_reg[ROW_W-1:0]]
      && (zrows[fwd_chunk*ZROW_W+:ZROW_W] == {1'b0, fwd_row_reg});

  // The backward substitution reads the last Z row of antenna chunk c at the
  // c-th op, sixteen cycles after the forward op that writes it at the
  // earliest. The last forward row issues its antenna chunks in the same
  // order, one or more cycles apart, so the start waits only for the last
  // chunk, less the chunks ahead of it.
  localparam [POS_W-1:0] BWD_LEAD = 7'd15;

  reg [POS_W-1:0] bwd_wait_reg;

  wire fwd_last_op;

  assign fwd_last_op = fwd_go && fwd_row_last && fwd_pos_last;

  always @(posedge clk) begin
    if (!rst_n || flush || gh_take) begin
      bwd_wait_reg <= 7'd0;
    end else if (fwd_last_op) begin
      bwd_wait_reg <= (antenna_chunks < BWD_LEAD) ? BWD_LEAD - antenna_chunks : 7'd0;
    end else if (bwd_wait_reg != 7'd0) begin
      bwd_wait_reg <= bwd_wait_reg - 7'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fwd_active_reg <= 1'b0;
      fwd_issued_reg <= 1'b0;
    end else if (gh_take) begin
      fwd_active_reg <= !take_jacobi;
      fwd_issued_reg <= 1'b0;
      fwd_row_reg    <= {ROW_INDEX_W{1'b0}};
      fwd_pos_reg    <= {POS_W{1'b0}};
    end else if (fallback_start) begin
      fwd_active_reg <= 1'b1;
    end else if (fwd_go) begin
      if (fwd_pos_last) begin
        fwd_pos_reg <= {POS_W{1'b0}};
        fwd_row_reg <= fwd_row_reg + 1'b1;
        if (fwd_row_last) begin
          fwd_active_reg <= 1'b0;
          fwd_issued_reg <= 1'b1;
        end
      end else begin
        fwd_pos_reg <= fwd_pos_reg + 7'd1;
      end
    end
  end

  // Backward substitution
  // A fixed period of at least eight cycles a row lets each chunk take the
  // last term of the row below straight from the scaler.
  reg bwd_active_reg;
  reg bwd_done_reg;
  reg [ROW_INDEX_W-1:0] bwd_row_reg;
  reg [POS_W-1:0] bwd_pos_reg;

  wire bwd_start;
  wire bwd_issue;
  wire bwd_pos_last;
  wire [CHUNK_W-1:0] bwd_chunk;

  assign bwd_start    = busy && fwd_issued_reg && claimed && (bwd_wait_reg == 7'd0) && !bwd_active_reg
      && !bwd_done_reg;
  assign bwd_issue = bwd_active_reg && (bwd_pos_reg < antenna_chunks);
  assign bwd_pos_last = (bwd_pos_reg == row_period - 7'd1);
  assign bwd_chunk = antenna_chunk(bwd_pos_reg[KPOS_W-1:0], block_list);

  always @(posedge clk) begin
    if (!rst_n || flush || gh_take) begin
      bwd_active_reg <= 1'b0;
      bwd_done_reg   <= 1'b0;
    end else if (bwd_start) begin
      bwd_active_reg <= 1'b1;
      bwd_row_reg    <= layers[ROW_INDEX_W-1:0] - 1'b1;
      bwd_pos_reg    <= {POS_W{1'b0}};
    end else if (bwd_active_reg) begin
      if (bwd_pos_last) begin
        bwd_pos_reg <= {POS_W{1'b0}};
        bwd_row_reg <= bwd_row_reg - 1'b1;
        if (bwd_row_reg == {ROW_INDEX_W{1'b0}}) begin
          bwd_active_reg <= 1'b0;
          bwd_done_reg   <= 1'b1;
        end
      end else begin
        bwd_pos_reg <= bwd_pos_reg + 7'd1;
      end
    end
  end

  // Op registers
  reg op_read_reg;
  reg op_sub_reg;
  reg [OP_TYPE_W-1:0] op_type_reg;
  reg [ROW_INDEX_W-1:0] op_row_reg;
  reg op_pass_reg;
  reg [CHUNK_W-1:0] op_chunk_reg;
  reg op_row_last_reg;
  reg op_dd_last_reg;
  reg op_ceb_last_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      op_read_reg <= 1'b0;
      op_sub_reg  <= 1'b0;
    end else begin
      op_read_reg <= fact_read || fwd_go || bwd_issue;
      op_sub_reg  <= !fact_read && (fwd_go || bwd_issue);
    end
  end

  always @(posedge clk) begin
    op_pass_reg     <= fact_pass;
    op_row_last_reg <= bwd_issue && (bwd_pos_reg == antenna_chunks - 7'd1);
    op_dd_last_reg  <= fwd_go && fwd_row_last && !dir && (fwd_pos_reg == id_chunks - 7'd1);
    op_ceb_last_reg <= fwd_last_op;
    if (fact_read) begin
      op_type_reg  <= OP_FACT;
      op_row_reg   <= fact_col;
      op_chunk_reg <= {CHUNK_W{1'b0}};
    end else if (bwd_issue) begin
      op_type_reg  <= OP_BWD;
      op_row_reg   <= bwd_row_reg;
      op_chunk_reg <= bwd_chunk;
    end else begin
      op_type_reg  <= OP_FWD;
      op_row_reg   <= fwd_row_reg;
      op_chunk_reg <= fwd_chunk;
    end
  end

  assign op_read       = op_read_reg;
  assign op_type       = op_type_reg;
  assign op_row        = op_row_reg;
  assign op_pass       = op_pass_reg;
  assign op_chunk      = op_chunk_reg;
  assign op_tag        = {gen, op_type_reg, op_row_reg[1:0]};
  assign op_sub        = op_sub_reg;
  assign op_bwd        = (op_type_reg == OP_BWD);
  assign op_row_last   = op_row_last_reg;
  assign op_dd_last    = op_dd_last_reg;
  assign op_ceb_last   = op_ceb_last_reg;

  assign active_blocks = block_count;
  assign row_cycles    = row_period;

  // Unused positions
  wire unused_sched;

  assign unused_sched = &{1'b0, fwd_antenna, bwd_pos_reg};

endmodule
