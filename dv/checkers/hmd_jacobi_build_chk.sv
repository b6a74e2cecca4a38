// Jacobi build checker

module hmd_jacobi_build_chk #(
    parameter int NUM_ANT = 64,
    parameter int NUM_LAYERS = 16,
    parameter int NUM_BLOCKS = NUM_ANT / 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  take,
    input logic                  run,
    input logic [           3:0] gen,
    input logic [           4:0] layers,
    input logic [NUM_BLOCKS-1:0] blocks,
    input logic                  claimed,
    // Reciprocal port
    input logic                  req_valid,
    input logic                  req_ready,
    input logic [          31:0] req_value,
    input logic [           7:0] req_tag,
    input logic                  accept,
    input logic [           3:0] accept_layer,
    input logic [NUM_LAYERS-1:0] mr_valid,
    // Estimate reads
    input logic                  ceb_rd_en,
    input logic [           1:0] ceb_rd_block,
    input logic [           3:0] ceb_rd_layer,
    input logic                  read_done,
    // Writes
    input logic                  row_write,
    input logic [           3:0] row_index,
    input logic                  copy_write,
    input logic                  layer_write,
    input logic                  bld_we,
    input logic                  bld_shift_we,
    input logic [           5:0] bld_shift_row,
    input logic                  jr_we,
    input logic [           3:0] jr_layer,
    input logic                  dd_ready,
    input logic                  written
);

  localparam int ROW_W = (NUM_LAYERS > 1) ? $clog2(NUM_LAYERS) : 1;
  localparam logic [31:0] DIAG_MIN = 32'd32;
  localparam logic [31:0] DIAG_MAX = 32'd131071;

  // Bookkeeping per group, cleared at the take and by a flush
  logic [NUM_LAYERS-1:0] requested_q;
  logic [NUM_LAYERS-1:0] rows_q;
  logic [NUM_LAYERS-1:0] layers_q;
  logic [63:0] shifts_q;
  logic [7:0] copies_q;
  logic [4:0] next_row_q;
  logic read_q;

  int active;
  logic [3:0] blocks_wide;
  logic [NUM_LAYERS-1:0] layer_mask;
  logic [ROW_W-1:0] request_index;
  logic [ROW_W-1:0] accept_index;
  logic [ROW_W-1:0] row_slot;
  logic [ROW_W-1:0] layer_slot;

  assign blocks_wide   = 4'(blocks);
  assign layer_mask    = NUM_LAYERS'((33'd1 << layers) - 33'd1);
  assign request_index = req_tag[ROW_W-1:0];
  assign accept_index  = accept_layer[ROW_W-1:0];
  assign row_slot      = row_index[ROW_W-1:0];
  assign layer_slot    = jr_layer[ROW_W-1:0];

  always_comb begin
    active = 0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      active += blocks[b] ? 1 : 0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || take) begin
      requested_q <= '0;
      rows_q      <= '0;
      layers_q    <= '0;
      shifts_q    <= '0;
      copies_q    <= '0;
      next_row_q  <= '0;
      read_q      <= 1'b0;
    end else begin
      if (req_valid && req_ready) begin
        requested_q[request_index] <= 1'b1;
      end
      if (row_write) begin
        rows_q[row_slot] <= 1'b1;
        next_row_q <= next_row_q + 5'd1;
      end
      if (layer_write) begin
        layers_q[layer_slot] <= 1'b1;
      end
      if (bld_shift_we) begin
        shifts_q[bld_shift_row] <= 1'b1;
      end
      if (copy_write) begin
        copies_q <= copies_q + 8'd1;
      end
      if (ceb_rd_en) begin
        read_q <= 1'b1;
      end
    end
  end

  // Requests, one per layer below L, above the floor of the diagonal
  a_request_layer :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      req_valid |-> run && {1'b0, req_tag[3:0]} < layers && req_tag[7:4] == {!gen[3], gen[2:0]}
          && !requested_q[request_index]);

  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      req_valid && !req_ready |=> req_valid && $stable(req_value) && $stable(req_tag));

  a_request_floor :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_value >= DIAG_MIN && req_value <= DIAG_MAX);

  a_accept_requested :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> requested_q[accept_index]);

  // One writer on each port in a cycle, and nothing before the claim
  a_port_rows :
  assert property (@(posedge clk) disable iff (!rst_n) !(row_write && copy_write));

  a_port_shifts :
  assert property (@(posedge clk) disable iff (!rst_n) !(row_write && layer_write));

  a_write_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) bld_we || bld_shift_we || jr_we |-> run && claimed);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> !req_valid && !ceb_rd_en && !bld_we && !bld_shift_we && !jr_we);

  // Rows of R in order, each after its result
  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      row_write |-> {1'b0, row_index} == next_row_q && ({1'b0, row_index} >= layers || mr_valid[row_slot]));

  a_layer_once :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      layer_write |-> !layers_q[layer_slot] && ({1'b0, jr_layer} >= layers || mr_valid[layer_slot]));

  // Reads stay inside the group's layers and active blocks
  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ceb_rd_en |-> {1'b0, ceb_rd_layer} < layers && blocks_wide[ceb_rd_block] && !read_done);

  // dd is offered with every result in
  a_dd_complete :
  assert property (@(posedge clk) disable iff (!rst_n || flush) dd_ready |-> (mr_valid | ~layer_mask) == '1);

  // Written with every row, shift, layer and copy op, after the reads
  a_written_complete :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      written |-> rows_q == '1 && layers_q == '1 && copies_q == 8'(active * NUM_LAYERS) && read_done
          && shifts_q[NUM_LAYERS-1:0] == '1 && shifts_q[16+:NUM_LAYERS] == '1);

  a_read_done :
  assert property (@(posedge clk) disable iff (!rst_n || flush) read_done |-> read_q);

  // Index bits above the build size and shift entries no group writes
  logic unused_bits;

  assign unused_bits = &{1'b0, accept_layer, shifts_q};

endmodule

bind hmd_jacobi_build hmd_jacobi_build_chk #(
    .NUM_ANT   (NUM_ANT),
    .NUM_LAYERS(NUM_LAYERS)
) u_jacobi_build_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .take         (take),
    .run          (run_reg),
    .gen          (gen),
    .layers       (layers),
    .blocks       (blocks_reg),
    .claimed      (claimed),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req_value    (req_value),
    .req_tag      (req_tag),
    .accept       (accept),
    .accept_layer (4'(rsp_layer)),
    .mr_valid     (mr_valid),
    .ceb_rd_en    (ceb_rd_en),
    .ceb_rd_block (ceb_rd_block),
    .ceb_rd_layer (ceb_rd_layer),
    .read_done    (read_done),
    .row_write    (row_write),
    .row_index    (row_write_index),
    .copy_write   (c2_valid_reg),
    .layer_write  (layer_we_reg),
    .bld_we       (bld_we),
    .bld_shift_we (bld_shift_we),
    .bld_shift_row(bld_shift_row),
    .jr_we        (jr_we),
    .jr_layer     (jr_layer),
    .dd_ready     (dd_ready),
    .written      (written)
);
