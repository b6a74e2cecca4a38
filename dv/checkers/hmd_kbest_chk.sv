// K-best search checker

`include "hmd_defs.vh"

module hmd_kbest_chk #(
    parameter int COUNT_W = $clog2((`HMD_KB_SEARCH_MAX + `HMD_KB_INTERVAL - 1) / `HMD_KB_INTERVAL + 1),
    parameter int SEARCH_MAX = `HMD_KB_SEARCH_MAX,
    parameter int INTERVAL = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rec_offer_valid,
    input logic                 rec_offer_slot,
    input logic                 rec_offer_kbest,
    input logic                 rec_ready,
    input logic                 rec_ready_slot,
    input logic                 rec_take,
    input logic                 commit,
    input logic                 loader_busy,
    input logic                 loader_loaded,
    input logic                 loader_slot,
    input logic                 s_elem_valid,
    input logic                 s_elem_entry,
    input logic [          3:0] s_elem_symbol,
    input logic                 s_elem_group_last,
    input logic                 s_elem_job_last,
    input logic                 m_beat_valid,
    input logic                 m_beat_entry,
    input logic [          3:0] m_beat_symbol,
    input logic                 m_beat_group_last,
    input logic                 m_beat_job_last,
    input logic [2*COUNT_W-1:0] count_reg
);

  localparam int DEPTH = 64;
  localparam int POINTER_W = $clog2(DEPTH);
  localparam int TIME_W = 32;
  localparam int GEN_W = 16;

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  logic offer_kbest;

  assign offer_kbest = rec_offer_valid && rec_offer_kbest;

  // Elements arrive at least INTERVAL cycles apart
  // Nothing but the reset disables the rule, so it spans the end of a
  // group, a job or a kill, and elements of either entry.
  a_element_interval :
  assert property (s_elem_valid |=> !s_elem_valid [* (INTERVAL - 1)]);

  // rec_ready is a register that answers the K-best offer of the cycle
  // before, of the slot that rec_ready_slot names, once the staging copy
  // holds its record
  a_ready_kbest :
  assert property (rec_ready |-> $past(rst_n) && $past(offer_kbest && rec_offer_slot == rec_ready_slot));

  a_ready_loaded :
  assert property (rec_ready |-> loader_loaded && loader_slot == rec_ready_slot);

  // A K-best slot is taken only while the ready names the offered slot
  a_take_ready :
  assert property (rec_take && offer_kbest |-> rec_ready && rec_ready_slot == rec_offer_slot);

  // No element of the named entry enters while rec_ready is high, and none
  // in the cycle in which the entry takes the staging copy, which the idle
  // mark behind the ready takes as given
  a_ready_entering :
  assert property (rec_ready |-> !(s_elem_valid && s_elem_entry == rec_ready_slot));

  a_load_entering :
  assert property (commit |-> !(s_elem_valid && s_elem_entry == rec_ready_slot));

  // The loader gives up an offer that goes away
  a_abandon :
  assert property (loader_busy && !(offer_kbest && rec_offer_slot == loader_slot) |=> !rec_ready);

  // Model the elements in the search
  // Each element keeps its entry, side fields, start time and the load
  // generation of its entry when it entered.
  logic [    TIME_W-1:0] now_reg;
  logic [ POINTER_W-1:0] head_reg;
  logic [ POINTER_W-1:0] tail_reg;
  logic [   POINTER_W:0] level_reg;
  logic [       COUNT_W-1:0] inside_reg [2];
  logic [     GEN_W-1:0] gen_reg [2];
  logic [     GEN_W-1:0] fifo_gen [DEPTH];
  logic [    TIME_W-1:0] fifo_time [DEPTH];
  logic [           6:0] fifo_side [DEPTH];
  logic [    TIME_W-1:0] latency_reg;
  logic                  latency_known_reg;
  logic [    TIME_W-1:0] latency;
  logic [           6:0] front_side;
  logic [           6:0] beat_side;

  assign latency    = now_reg - fifo_time[head_reg];
  assign front_side = fifo_side[head_reg];
  assign beat_side  = {m_beat_entry, m_beat_job_last, m_beat_group_last, m_beat_symbol};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_reg           <= '0;
      head_reg          <= '0;
      tail_reg          <= '0;
      level_reg         <= '0;
      inside_reg[0]     <= '0;
      inside_reg[1]     <= '0;
      gen_reg[0]        <= '0;
      gen_reg[1]        <= '0;
      latency_known_reg <= 1'b0;
      latency_reg       <= '0;
    end else begin
      now_reg <= now_reg + 1'b1;
      if (s_elem_valid) begin
        fifo_gen[tail_reg]  <= gen_reg[s_elem_entry];
        fifo_time[tail_reg] <= now_reg;
        fifo_side[tail_reg] <= {s_elem_entry, s_elem_job_last, s_elem_group_last, s_elem_symbol};
        tail_reg            <= tail_reg + 1'b1;
      end
      if (m_beat_valid && level_reg != '0) begin
        head_reg <= head_reg + 1'b1;
        if (!latency_known_reg) begin
          latency_known_reg <= 1'b1;
          latency_reg       <= latency;
        end
      end
      level_reg <= level_reg + (POINTER_W + 1)'(s_elem_valid) - (POINTER_W + 1)'(m_beat_valid && level_reg != '0);
      for (int e = 0; e < 2; e++) begin
        inside_reg[e] <= inside_reg[e] + COUNT_W'(s_elem_valid && s_elem_entry == 1'(e))
            - COUNT_W'(m_beat_valid && m_beat_entry == 1'(e));
        if (commit && rec_ready_slot == 1'(e)) begin
          gen_reg[e] <= gen_reg[e] + 1'b1;
        end
      end
    end
  end

  // One beat per element, in the order the elements entered
  a_beat_expected :
  assert property (m_beat_valid |-> level_reg != '0);

  a_beat_order :
  assert property (m_beat_valid && level_reg != '0 |-> beat_side == front_side);

  a_search_room :
  assert property (level_reg < (POINTER_W + 1)'(DEPTH));

  // Every element takes the same time, within the budget
  a_latency_budget :
  assert property (m_beat_valid && level_reg != '0 |-> latency <= TIME_W'(SEARCH_MAX));

  a_latency_fixed :
  assert property (m_beat_valid && level_reg != '0 && latency_known_reg |-> latency == latency_reg);

  a_element_late :
  assert property (level_reg != '0 |-> now_reg - fifo_time[head_reg] <= TIME_W'(SEARCH_MAX));

  // An entry is loaded only while no element of it is in the search, and no
  // element leaves with the record of a later load of its entry
  a_load_idle :
  assert property (commit |-> inside_reg[rec_ready_slot] == '0);

  // rec_ready names an entry only while no element of it is in the search
  a_ready_idle :
  assert property (rec_ready |-> inside_reg[rec_ready_slot] == '0);

  a_own_record :
  assert property (m_beat_valid && level_reg != '0 |-> fifo_gen[head_reg] == gen_reg[m_beat_entry]);

  // The unit's own counts agree
  a_count_entry0 :
  assert property (count_reg[COUNT_W-1:0] == inside_reg[0]);

  a_count_entry1 :
  assert property (count_reg[2*COUNT_W-1:COUNT_W] == inside_reg[1]);

endmodule

bind hmd_kbest hmd_kbest_chk #(
    .COUNT_W   (COUNT_W),
    .SEARCH_MAX(`HMD_KB_SEARCH_MAX),
    .INTERVAL  (`HMD_KB_INTERVAL)
) u_kbest_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rec_offer_valid  (rec_offer_valid),
    .rec_offer_slot   (rec_offer_slot),
    .rec_offer_kbest  (rec_offer_rec[`HMD_R_KBEST_BIT]),
    .rec_ready        (rec_ready),
    .rec_ready_slot   (rec_ready_slot),
    .rec_take         (rec_take),
    .commit           (commit),
    .loader_busy      (u_rec.busy),
    .loader_loaded    (u_rec.loaded_reg),
    .loader_slot      (u_rec.slot_reg),
    .s_elem_valid     (s_elem_valid),
    .s_elem_entry     (s_elem_entry),
    .s_elem_symbol    (s_elem_symbol),
    .s_elem_group_last(s_elem_group_last),
    .s_elem_job_last  (s_elem_job_last),
    .m_beat_valid     (m_beat_valid),
    .m_beat_entry     (m_beat_entry),
    .m_beat_symbol    (m_beat_symbol),
    .m_beat_group_last(m_beat_group_last),
    .m_beat_job_last  (m_beat_job_last),
    .count_reg        (count_reg)
);
