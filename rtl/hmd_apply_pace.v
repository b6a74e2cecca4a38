// Apply demapper and search pacing

`include "hmd_defs.vh"

module hmd_apply_pace #(
    parameter DEMAP_WAIT_W = 2,
    // Derived, leave at default
    parameter KB_WAIT_W = $clog2(`HMD_KB_INTERVAL)
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    issue_done,
    input  wire                    beat_kbest,
    input  wire                    beat_jacobi,
    input  wire [DEMAP_WAIT_W-1:0] beat_passes,
    input  wire                    final_free,
    output wire                    last_free
);

  localparam integer KB_WAIT_LAST = `HMD_KB_INTERVAL - 1;
  localparam [KB_WAIT_W-1:0] KB_WAIT_START = KB_WAIT_LAST[KB_WAIT_W-1:0];

  reg  [DEMAP_WAIT_W-1:0] demap_wait_reg;
  reg  [   KB_WAIT_W-1:0] kb_wait_reg;
  wire                    demap_free;
  wire                    kb_free;

  // Pace the demapper
  // An element leaves the array in its last step and reaches the demapper
  // a fixed time later. The next element's last step waits until the
  // demapper has finished with this one. A Jacobi element reaches the
  // demapper a constant time after its last sample beat, so it is paced
  // there. Its result comes out of the update four cycles after those of
  // exact and downlink steps, so the last step of an exact or downlink
  // group after a Jacobi group also waits those four cycles from the final
  // pass. That keeps the results in issue order on the xa bus.
  assign demap_free = demap_wait_reg == {DEMAP_WAIT_W{1'b0}};

  // Pace the search
  // A K-best element bypasses the demapper, and its last step waits for the
  // search interval since the last step of the previous K-best element. The
  // wait runs across groups, jobs and kills, because the element's ỹ leaves
  // the array a fixed time after its last step whatever its block count.
  assign kb_free = kb_wait_reg == {KB_WAIT_W{1'b0}};

  assign last_free = beat_kbest ? (kb_free && final_free) : (demap_free && (beat_jacobi || final_free));

  always @(posedge clk) begin
    if (!rst_n) begin
      demap_wait_reg <= {DEMAP_WAIT_W{1'b0}};
      kb_wait_reg    <= {KB_WAIT_W{1'b0}};
    end else begin
      if (issue_done && !beat_kbest) begin
        demap_wait_reg <= beat_passes - 1'b1;
      end else if (!demap_free) begin
        demap_wait_reg <= demap_wait_reg - 1'b1;
      end

      if (issue_done && beat_kbest) begin
        kb_wait_reg <= KB_WAIT_START;
      end else if (!kb_free) begin
        kb_wait_reg <= kb_wait_reg - 1'b1;
      end
    end
  end

endmodule
