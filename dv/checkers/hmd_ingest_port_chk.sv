// Ingest port checker

module hmd_ingest_port_chk #(
    parameter int ITEM_W = 535
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_tvalid,
    input logic              s_tready,
    input logic [ITEM_W-1:0] input_item,
    input logic              front_valid,
    input logic              front_ready,
    input logic [ITEM_W-1:0] front_item,
    input logic [       7:0] front_tag,
    input logic              window_drop,
    input logic              head_valid_reg,
    input logic [       7:0] head_tag_reg,
    input logic              open_head,
    input logic              open_late,
    input logic              win_open_reg,
    input logic [       7:0] win_tag_reg,
    input logic              take,
    input logic              group_open_reg,
    input logic              gate_open,
    input logic              err_valid,
    input logic              job_done,
    input logic              tag_error,
    input logic              tag_drop,
    input logic              error_event
);

  localparam logic [1:0] DEPTH = 2'd2;

  logic              win_open_old;
  logic [       7:0] win_tag_old;
  logic              opened_old;

  // Input buffer model
  logic              taken;
  logic              left;
  logic [       1:0] held_reg;
  logic [ITEM_W-1:0] held_item_reg[2];
  logic              write_slot;

  assign taken = s_tvalid && s_tready;
  assign left = front_valid && front_ready;

  // A beat taken as the front leaves goes behind the one that stays
  assign write_slot = (held_reg == 2'd2) || ((held_reg == 2'd1) && !left);

  // Reset closes the window, whatever was opening in its cycle
  always_ff @(posedge clk) begin
    win_open_old <= rst_n && win_open_reg;
    win_tag_old  <= rst_n ? win_tag_reg : '0;
    opened_old   <= rst_n && (open_head || open_late);
  end

  // Track the beats held, oldest first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 2'd0;
    end else begin
      held_reg <= held_reg + {1'b0, taken} - {1'b0, left};
    end

    if (left) begin
      held_item_reg[0] <= held_item_reg[1];
    end
    if (taken) begin
      held_item_reg[write_slot] <= input_item;
    end
  end

  // Ready low in the first cycle after reset and high in the second
  a_ready_low_after_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !s_tready);

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_ready_raised :
  assert property (!$past(rst_n) |=> s_tready);

  // Ready while the buffer has room
  a_held_range :
  assert property (held_reg <= DEPTH);

  a_ready_room :
  assert property ($past(rst_n) |-> s_tready == (held_reg < DEPTH));

  // A beat left by the front is replaced in the next cycle
  a_full_rate :
  assert property (front_ready || !front_valid |=> s_tready);

  // Judge the oldest beat, from the cycle after it was taken
  a_front_present :
  assert property (front_valid == (held_reg != 2'd0));

  a_front_oldest :
  assert property (front_valid |-> front_item == held_item_reg[0]);

  a_front_held :
  assert property (front_valid && !front_ready |=> front_valid && $stable(front_item));

  // A beat leaves only when dropped or accepted
  a_leave_judged :
  assert property (left |-> window_drop || tag_drop || take || (error_event && !tag_error));

  a_take_leaves :
  assert property (take |-> left);

  a_transfer_judged :
  assert property (left |-> window_drop || head_valid_reg);

  // A beat with no head waits
  a_no_head_waits :
  assert property (front_valid && !window_drop && !head_valid_reg |-> !front_ready);

  a_take_tagged :
  assert property (take |-> !window_drop && head_valid_reg && (front_tag == head_tag_reg));

  // A TAG error drops a beat that is not live and keeps a live one
  a_tag_error_waits :
  assert property (front_valid && tag_error |-> front_ready == tag_drop);

  a_tag_drop_ends :
  assert property (tag_drop |-> tag_error);

  // One window per port
  // A window opens or changes its tag only when a job ends on the port.
  a_window_opens :
  assert property (!win_open_old && win_open_reg |-> opened_old);

  a_window_replaced :
  assert property (win_open_old && win_open_reg && (win_tag_reg != win_tag_old) |-> opened_old);

  // Every error ends the head
  a_error_ends_job :
  assert property (err_valid |-> job_done);

  // Gate on the first beat of a group
  a_gate_first_beat :
  assert property (take && !group_open_reg |-> gate_open);

endmodule

bind hmd_ingest_port hmd_ingest_port_chk #(.ITEM_W(ITEM_W)) u_port_chk (.*);
