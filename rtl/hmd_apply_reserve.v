// Jacobi return reservations

`include "hmd_defs.vh"

module hmd_apply_reserve #(
    parameter LOOP_DELAY = 13,
    parameter UPDATE_DEPTH = 4,
    // Derived, leave at default
    parameter PASSES_W = 3,
    parameter DRAIN_W = 7,
    parameter EXTRA_W = 8
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     take,
    input  wire                     active,
    input  wire                     info_slot,
    input  wire                     info_jacobi,
    input  wire [`HMD_R_ITER_W-1:0] info_iter,
    input  wire [     PASSES_W-1:0] info_passes,
    input  wire                     loop_start,
    input  wire                     group_stop,
    input  wire                     group_jacobi,
    input  wire                     ret_final,
    input  wire                     ret_entry,
    output wire                     ret_issue,
    output wire                     class_free,
    output wire                     final_free,
    output wire [      DRAIN_W-1:0] drain,
    output wire [      EXTRA_W-1:0] take_extra,
    output wire [   LOOP_DELAY-1:0] reservations
);

  localparam ITER_W = `HMD_R_ITER_W;
  localparam SLOT_PASSES_W = PASSES_W - 1;
  localparam FINAL_W = $clog2(UPDATE_DEPTH + (1 << SLOT_PASSES_W));
  localparam [DRAIN_W-1:0] DRAIN_STEP = LOOP_DELAY[DRAIN_W-1:0];
  localparam [FINAL_W-1:0] UPDATE_STAGES = UPDATE_DEPTH[FINAL_W-1:0];
  localparam integer FINAL_WAIT = UPDATE_DEPTH + (1 << SLOT_PASSES_W) - 1;

  // The final pass is the (K + 1)th, and the field holds K - 1
  localparam [DRAIN_W-1:0] FIELD_TO_PASSES = 2;

  // Reserve the return of every pass but the final one
  // A pass issued in one cycle is back at the array input LOOP_DELAY
  // cycles later, and it owns the array in that cycle.
  reg  [LOOP_DELAY-1:0] reserve_reg;
  wire                  will_return;

  assign ret_issue   = reserve_reg[0];
  assign will_return = loop_start || (ret_issue && !ret_final);

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_reg <= {LOOP_DELAY{1'b0}};
    end else begin
      reserve_reg <= {will_return, reserve_reg[LOOP_DELAY-1:1]};
    end
  end

  // Drain the loop on a change of mode or iteration count
  reg               last_jacobi_reg;
  reg  [ITER_W-1:0] last_iter_reg;
  wire              loop_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_jacobi_reg <= 1'b0;
      last_iter_reg   <= {ITER_W{1'b0}};
    end else if (take) begin
      last_jacobi_reg <= info_jacobi;
      last_iter_reg   <= info_iter;
    end
  end

  assign loop_idle = reserve_reg == {LOOP_DELAY{1'b0}};
  assign class_free = loop_idle || (info_jacobi && last_jacobi_reg && (info_iter == last_iter_reg));

  // Count the cycles until the final pass of an ended Jacobi group
  // The last element issues its final pass (K + 1) loop delays after its
  // last beat. Those cycles are reported as remaining apply work, because a
  // group of another class cannot start before then. The longest wait of an
  // exact or downlink element behind a final pass is added, see below.
  reg  [DRAIN_W-1:0] drain_reg;
  reg  [DRAIN_W-1:0] drain_start;
  wire [ ITER_W-1:0] drain_iter;
  wire [DRAIN_W-1:0] drain_passes;

  assign drain_iter   = active ? last_iter_reg : info_iter;
  assign drain_passes = {{(DRAIN_W - ITER_W) {1'b0}}, drain_iter} + FIELD_TO_PASSES;

  always @(*) begin
    drain_start = drain_passes * DRAIN_STEP + FINAL_WAIT[DRAIN_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_reg <= {DRAIN_W{1'b0}};
    end else if (group_stop && group_jacobi) begin
      drain_reg <= drain_start;
    end else if (drain_reg != {DRAIN_W{1'b0}}) begin
      drain_reg <= drain_reg - 1'b1;
    end
  end

  // Count the returns still to issue
  reg [DRAIN_W-1:0] pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {DRAIN_W{1'b0}};
    end else if (loop_start) begin
      pending_reg <= pending_reg + drain_passes;
    end else if (ret_issue) begin
      pending_reg <= pending_reg - 1'b1;
    end
  end

  // Add the loop's work to a Jacobi group at its take
  // Returns already in the loop hold the array while the group issues. The
  // last element's K + 1 returns are counted in its cost but come one loop
  // delay apart after its last beat, so up to (K + 1) (LOOP_DELAY - 1)
  // cycles of the loop's drain are added as well, and the wait behind the
  // final pass.
  localparam [EXTRA_W-1:0] IDLE_STEP = LOOP_DELAY - 1;

  reg [EXTRA_W-1:0] take_idle;

  always @(*) begin
    take_idle = {{(EXTRA_W - DRAIN_W) {1'b0}}, drain_passes} * IDLE_STEP;
  end

  assign take_extra = {{(EXTRA_W - DRAIN_W) {1'b0}}, pending_reg} + take_idle + FINAL_WAIT[EXTRA_W-1:0];

  // Pace results behind a final pass
  // A Jacobi result leaves the update UPDATE_DEPTH cycles after the exact
  // and downlink results of the same issue cycle, and the demapper spends
  // its slot's passes on it, so the next exact or downlink element waits
  // that long from the final pass.
  reg [2*SLOT_PASSES_W-1:0] slot_passes_reg;
  reg [        FINAL_W-1:0] final_wait_reg;

  always @(posedge clk) begin
    if (take) begin
      slot_passes_reg[info_slot*SLOT_PASSES_W+:SLOT_PASSES_W] <= info_passes[SLOT_PASSES_W-1:0];
    end
  end

  assign final_free = final_wait_reg == {FINAL_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      final_wait_reg <= {FINAL_W{1'b0}};
    end else if (ret_issue && ret_final) begin
      final_wait_reg <= {{(FINAL_W - SLOT_PASSES_W) {1'b0}},
                         slot_passes_reg[ret_entry*SLOT_PASSES_W+:SLOT_PASSES_W] - 1'b1} + UPDATE_STAGES;
    end else if (!final_free) begin
      final_wait_reg <= final_wait_reg - 1'b1;
    end
  end

  assign drain        = drain_reg;
  assign reservations = reserve_reg;

  wire unused_passes;
  assign unused_passes = ^info_passes;

endmodule
