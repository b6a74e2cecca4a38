// Ingest port checker

module hmd_ingest_port_chk #(
    parameter int ITEM_W = 535,
    parameter bit IS_CE  = 1'b1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_tvalid,
    input logic              s_tready,
    input logic              s_tlast,
    input logic [ITEM_W-1:0] input_item,
    input logic              front_valid,
    input logic              front_ready,
    input logic [ITEM_W-1:0] front_item,
    input logic              front_last,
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
    input logic              gate_ahead,
    input logic              gate_free,
    input logic              accept_ok,
    input logic              beat_ready,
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

  // Group starts, from TLAST alone
  logic              first_reg;
  logic              front_first_reg;
  logic [       1:0] firsts_reg;
  logic              first_next;
  logic [       1:0] firsts_next;
  logic [       1:0] held_next;
  logic              ready_reg;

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

  // Track the first beats of groups in the buffer and the TREADY they allow
  assign first_next  = taken ? s_tlast : first_reg;
  assign firsts_next = firsts_reg + {1'b0, taken && first_reg} - {1'b0, left && front_first_reg};
  assign held_next   = held_reg + {1'b0, taken} - {1'b0, left};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_reg       <= 1'b1;
      front_first_reg <= 1'b1;
      firsts_reg      <= 2'd0;
      ready_reg       <= 1'b0;
    end else begin
      first_reg       <= first_next;
      front_first_reg <= left ? front_last : front_first_reg;
      firsts_reg      <= firsts_next;
      ready_reg       <= (held_next < DEPTH) &&
          !(IS_CE && first_next && ((firsts_next != 2'd0) || !gate_ahead));
    end
  end

  // Ready low in the first cycle after reset and high in the second
  a_ready_low_after_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !s_tready);

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_ready_raised :
  assert property (!$past(rst_n) |=> s_tready || (IS_CE && first_reg));

  // Ready while the buffer has room, from registers alone
  a_held_range :
  assert property (held_reg <= DEPTH);

  a_ready_room :
  assert property (s_tready |-> held_reg < DEPTH);

  a_ready_registered :
  assert property ($past(rst_n) |-> s_tready == ready_reg);

  // Hold only a beat that starts a group, and only on the CE port
  a_hold_first_only :
  assert property ($past(rst_n) && !s_tready && (held_reg < DEPTH) |-> IS_CE && first_reg);

  // Take a first beat only with the gate open for it and no other first beat held
  a_firsts_range :
  assert property (IS_CE |-> firsts_reg <= 2'd1);

  a_first_alone :
  assert property (IS_CE && taken && first_reg |-> firsts_reg == 2'd0);

  a_first_gated :
  assert property (IS_CE && taken && first_reg |-> $past(gate_ahead));

  // A beat left by the front is replaced in the next cycle
  a_full_rate :
  assert property (front_ready || !front_valid |=> s_tready || (IS_CE && first_reg));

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
  // A group's first beat that the CE port took under its hold met the limits
  // at its take, and the front holds it only while the Gram stage is busy.
  a_gate_first_beat :
  assert property (take && !group_open_reg |-> gate_open || (IS_CE && front_first_reg && gate_free));

  a_admitted_not_held :
  assert property (IS_CE && front_valid && front_first_reg && accept_ok && beat_ready && gate_free
                   |-> take);

endmodule

bind hmd_ingest_port hmd_ingest_port_chk #(
    .ITEM_W(ITEM_W),
    .IS_CE (IS_CE)
) u_port_chk (
    .*
);
