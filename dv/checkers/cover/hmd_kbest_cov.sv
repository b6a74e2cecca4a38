// K-best search cover points

`include "hmd_defs.vh"

module hmd_kbest_cov #(
    parameter int COUNT_W = 6
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      rec_offer_valid,
    input logic                      rec_offer_slot,
    input logic                      commit,
    input logic                      s_elem_valid,
    input logic                      s_elem_entry,
    input logic [`HMD_KB_LIST_W-1:0] elem_layers,
    input logic [   2*COUNT_W-1:0] count_reg,
    input logic                      m_beat_valid,
    input logic                      m_beat_ns
);

  localparam int GAP_W = 3;

  logic             offer_old_reg;
  logic             slot_old_reg;
  logic             commit_old_reg;
  logic [GAP_W-1:0] gap_reg;
  logic             withdrawn;
  logic             other_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_old_reg  <= 1'b0;
      slot_old_reg   <= 1'b0;
      commit_old_reg <= 1'b0;
      gap_reg        <= '1;
    end else begin
      offer_old_reg  <= rec_offer_valid;
      slot_old_reg   <= rec_offer_slot;
      commit_old_reg <= commit;
      if (s_elem_valid) begin
        gap_reg <= GAP_W'(1);
      end else if (gap_reg != '1) begin
        gap_reg <= gap_reg + 1'b1;
      end
    end
  end

  // Offer gone or changed without its take
  assign withdrawn  = offer_old_reg && !commit_old_reg && (!rec_offer_valid || rec_offer_slot != slot_old_reg);
  assign other_busy = ((rec_offer_slot ? count_reg[0+:COUNT_W] : count_reg[COUNT_W+:COUNT_W]) != '0)
                   || (s_elem_valid && s_elem_entry != rec_offer_slot);

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Every layer count
  c_kb_layers_1 :
  cover property (s_elem_valid && elem_layers == 4'd1);

  c_kb_layers_2 :
  cover property (s_elem_valid && elem_layers == 4'd2);

  c_kb_layers_3 :
  cover property (s_elem_valid && elem_layers == 4'd3);

  c_kb_layers_4 :
  cover property (s_elem_valid && elem_layers == 4'd4);

  c_kb_layers_5 :
  cover property (s_elem_valid && elem_layers == 4'd5);

  c_kb_layers_6 :
  cover property (s_elem_valid && elem_layers == 4'd6);

  c_kb_layers_7 :
  cover property (s_elem_valid && elem_layers == 4'd7);

  c_kb_layers_8 :
  cover property (s_elem_valid && elem_layers == 4'd8);

  // Record offers and takes
  c_kb_offer_withdrawn :
  cover property (withdrawn);

  c_kb_take_other_busy :
  cover property (commit && other_busy);

  // Elements at the 4-cycle interval
  c_kb_back_to_back :
  cover property (s_elem_valid && gap_reg == GAP_W'(`HMD_KB_INTERVAL));

  // Near-singular group
  c_kb_near_singular :
  cover property (m_beat_valid && m_beat_ns);

endmodule

bind hmd_kbest hmd_kbest_cov u_kbest_cov (.*);
