// Apply slot release

`include "hmd_defs.vh"

module hmd_apply_release #(
    parameter LOOP_W = 7,
    parameter SLOTS  = 2
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        group_stop,
    input  wire                        group_slot,
    input  wire [      `HMD_CTX_W-1:0] group_ctx,
    input  wire                        loop_start,
    input  wire                        loop_slot,
    input  wire [           SLOTS-1:0] loop_done,
    output wire                        release_valid,
    output wire                        release_slot,
    output wire [      `HMD_CTX_W-1:0] release_ctx,
    output wire [           SLOTS-1:0] pending,
    output wire [SLOTS*`HMD_CTX_W-1:0] pending_ctx,
    output wire [    SLOTS*LOOP_W-1:0] loop_count
);

  localparam CTX_W = `HMD_CTX_W;

  // Count the elements of each slot in the Jacobi loop
  reg [SLOTS*LOOP_W-1:0] loop_count_reg;

  always @(posedge clk) begin : b_loop
    integer slot;

    if (!rst_n) begin
      loop_count_reg <= {(SLOTS * LOOP_W) {1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        loop_count_reg[slot*LOOP_W+:LOOP_W] <= loop_count_reg[slot*LOOP_W+:LOOP_W]
            + {{(LOOP_W - 1) {1'b0}}, loop_start && (loop_slot == slot[0])}
            - {{(LOOP_W - 1) {1'b0}}, loop_done[slot]};
      end
    end
  end

  // Release the slots
  // A slot is released when its group has ended and no element of it is
  // left in the loop, so that its R rows, shifts and inverse diagonal stay
  // in place for the last pass. Exact and downlink slots have nothing in the
  // loop and go at once. Two slots ready together go one after the other.
  reg [      SLOTS-1:0] pend_reg;
  reg [SLOTS*CTX_W-1:0] pend_ctx_reg;
  reg                   release_reg;
  reg                   release_slot_reg;
  reg [      CTX_W-1:0] release_ctx_reg;
  reg [      SLOTS-1:0] pend_now;
  reg [SLOTS*CTX_W-1:0] pend_ctx_now;
  reg [      SLOTS-1:0] free_now;
  reg                   release_pick;

  always @(*) begin : b_release
    integer slot;

    pend_now     = pend_reg;
    pend_ctx_now = pend_ctx_reg;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (group_stop && (group_slot == slot[0])) begin
        pend_now[slot]                  = 1'b1;
        pend_ctx_now[slot*CTX_W+:CTX_W] = group_ctx;
      end
      free_now[slot] = pend_now[slot] && (loop_count_reg[slot*LOOP_W+:LOOP_W] == {LOOP_W{1'b0}})
                    && !(loop_start && (loop_slot == slot[0]));
    end
    release_pick = !free_now[0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      release_reg <= 1'b0;
      pend_reg    <= {SLOTS{1'b0}};
    end else begin
      release_reg <= |free_now;
      pend_reg    <= pend_now & ~((|free_now) ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << release_pick) : {SLOTS{1'b0}});
    end
  end

  always @(posedge clk) begin
    pend_ctx_reg <= pend_ctx_now;
    if (|free_now) begin
      release_slot_reg <= release_pick;
      release_ctx_reg  <= pend_ctx_now[release_pick*CTX_W+:CTX_W];
    end
  end

  assign release_valid = release_reg;
  assign release_slot  = release_slot_reg;
  assign release_ctx   = release_ctx_reg;
  assign pending       = pend_reg;
  assign pending_ctx   = pend_ctx_reg;
  assign loop_count    = loop_count_reg;

endmodule
