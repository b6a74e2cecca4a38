// Queued apply count sum

// Keep this boundary in synthesis. The apply and output ports arrive half a
// cycle late, which the mapper does not see inside the whole buffer, where
// it traded the speed of this sum for area.
(* keep_hierarchy *)
module hmd_wbuf_sum #(
    parameter CYCLES_W = 16
) (
    input  wire [CYCLES_W-1:0] app_remaining,
    input  wire [CYCLES_W-1:0] out_backlog,
    input  wire                kb_queued,
    input  wire                kb_in_use,
    input  wire [  CYCLES_W:0] full_tail_work,
    input  wire [  CYCLES_W:0] left_tail_work,
    output wire                kb_counted,
    output wire [  CYCLES_W:0] queued_sum
);

  wire [CYCLES_W:0] remaining_work;
  wire [CYCLES_W:0] backlog_work;
  wire [CYCLES_W:0] port_sum;
  wire [CYCLES_W-1:0] port_carry;
  wire [CYCLES_W:0] full_sum;
  wire [CYCLES_W:0] full_carry;
  wire [CYCLES_W:0] left_sum;
  wire [CYCLES_W:0] left_carry;
  wire [CYCLES_W:0] full_total;
  wire [CYCLES_W:0] left_total;

  // Count the search tail of a K-best group in apply
  assign kb_counted = kb_queued || (kb_in_use && (app_remaining != {CYCLES_W{1'b0}}));

  // Add the ports to each local sum in one carry-save step
  // Both totals are formed, so that the tail select waits only for the last
  // multiplexer. The totals wrap at the width of a plain sum of the terms.
  assign remaining_work = {1'b0, app_remaining};
  assign backlog_work = {1'b0, out_backlog};
  assign port_sum = remaining_work ^ backlog_work;
  assign port_carry = app_remaining & out_backlog;

  assign full_sum = port_sum ^ full_tail_work;
  assign full_carry = {(port_carry | (port_sum[CYCLES_W-1:0] & full_tail_work[CYCLES_W-1:0])), 1'b0};
  assign left_sum = port_sum ^ left_tail_work;
  assign left_carry = {(port_carry | (port_sum[CYCLES_W-1:0] & left_tail_work[CYCLES_W-1:0])), 1'b0};

  assign full_total = full_sum + full_carry;
  assign left_total = left_sum + left_carry;

  assign queued_sum = kb_counted ? full_total : left_total;

endmodule
