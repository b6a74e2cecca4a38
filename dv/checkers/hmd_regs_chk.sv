// Register file checker

`include "hmd_defs.vh"

module hmd_regs_chk #(
    parameter int DEPTH = 8,
    parameter int TAG_W = 8,
    parameter int RSN_W = 4,
    parameter int DESC_W = 447,
    parameter int KBEST_BUILT = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axil_awready,
    input logic                   s_axil_wready,
    input logic                   s_axil_arready,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_rvalid,
    input logic                   irq,
    input logic [            3:0] irq_status,
    input logic [            3:0] irq_enable,
    input logic [            3:0] queue_level,
    input logic [      DEPTH-1:0] entry_valid,
    input logic [      DEPTH-1:0] entry_dead,
    input logic [DEPTH*TAG_W-1:0] entry_tag,
    input logic                   queue_pop,
    input logic                   queue_head_valid,
    input logic                   abort_valid,
    input logic                   push_start,
    input logic                   push_busy,
    input logic                   push_done,
    input logic                   push_accept,
    input logic [      RSN_W-1:0] push_reason,
    input logic [      RSN_W-1:0] static_reason,
    input logic [      RSN_W-1:0] kbest_reason,
    input logic                   tag_used,
    input logic                   tag_window,
    input logic [     DESC_W-1:0] staged_desc,
    input logic                   wr_valid,
    input logic                   wr_ready
);

  // Count the occupied entries
  function automatic int occupied(input logic [DEPTH-1:0] valid);
    int count = 0;
    for (int e = 0; e < DEPTH; e++) count += int'(valid[e]);
    return count;
  endfunction

  // Find two occupied entries that share a tag
  function automatic logic shared_tag(input logic [DEPTH-1:0] valid,
                                      input logic [DEPTH*TAG_W-1:0] tags);
    logic found = 1'b0;
    for (int a = 0; a < DEPTH; a++) begin
      for (int b = a + 1; b < DEPTH; b++) begin
        if (valid[a] && valid[b] && tags[a*TAG_W+:TAG_W] == tags[b*TAG_W+:TAG_W]) found = 1'b1;
      end
    end
    return found;
  endfunction

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                 !s_axil_bvalid && !s_axil_rvalid && !irq);

  a_ready_after_reset :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> s_axil_awready && s_axil_wready && s_axil_arready);

  // Queue
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= 4'(DEPTH));

  a_level_entries :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_level) == occupied(entry_valid));

  a_dead_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_dead & ~entry_valid) == '0);

  a_tags_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !shared_tag(entry_valid, entry_tag));

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_accept |-> queue_level < 4'(DEPTH));

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_head_valid);

  a_abort_holds_pop :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |-> !queue_pop);

  // Push decision
  a_push_decided_once :
  assert property (@(posedge clk) disable iff (!rst_n) push_done |-> push_busy && !push_start);

  a_push_accept_reason :
  assert property (@(posedge clk) disable iff (!rst_n) push_accept |-> push_reason == '0);

  a_push_reason_range :
  assert property (@(posedge clk) disable iff (!rst_n) push_done |-> push_reason <= RSN_W'(12));

  // K-best refusals
  // The checked descriptor holds still, because the slave holds the PUSH
  // write until the decision.
  logic       kbest;
  logic       kbest_refusal;
  logic [4:0] layers;

  assign kbest = staged_desc[`HMD_D_KBEST_BIT];
  assign layers = staged_desc[`HMD_D_LAYERS_LSB+:`HMD_D_LAYERS_W];
  assign kbest_refusal = push_reason >= `HMD_RSN_KB_DL;

  logic unused_desc;
  assign unused_desc = ^{staged_desc[DESC_W-2:`HMD_D_LAYERS_LSB+`HMD_D_LAYERS_W],
                         staged_desc[`HMD_D_OUTSEL_BIT-1:`HMD_D_MODE_BIT+1],
                         staged_desc[`HMD_D_DIR_BIT-1:0]};

  a_kbest_reason_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_done |-> static_reason < `HMD_RSN_TAG_USED);

  a_kbest_reason_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_done |-> kbest_reason == '0 || kbest_reason >= `HMD_RSN_KB_DL);

  a_kbest_reason_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_done && kbest_refusal |-> static_reason == '0 && !tag_used && !tag_window
                                     && queue_level < 4'(DEPTH));

  a_kbest_reason_built :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_done && kbest_refusal |-> kbest && KBEST_BUILT != 0);

  a_kbest_mode_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_done && kbest && staged_desc[`HMD_D_MODE_BIT]
      |-> push_reason == `HMD_RSN_QUEUE_FULL || push_reason == `HMD_RSN_RANGE);

  a_kbest_not_built :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_done && kbest && KBEST_BUILT == 0 |-> !push_accept
                                                 && push_reason <= `HMD_RSN_NOT_BUILT);

  a_kbest_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_accept && kbest |-> !staged_desc[`HMD_D_DIR_BIT] && !staged_desc[`HMD_D_OUTSEL_BIT]
                               && layers <= 5'(`HMD_KB_MAX_LAYERS));

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready |=> wr_valid);

  // Interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == ((irq_status & irq_enable) != '0));

endmodule

bind hmd_regs hmd_regs_chk #(
    .DESC_W     (`HMD_DESC_W),
    .KBEST_BUILT(KBEST_BUILT)
) u_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wready   (s_axil_wready),
    .s_axil_arready  (s_axil_arready),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_rvalid   (s_axil_rvalid),
    .irq             (irq),
    .irq_status      (irq_status_reg),
    .irq_enable      (irq_enable_reg),
    .queue_level     (queue_level),
    .entry_valid     (entry_valid),
    .entry_dead      (entry_dead),
    .entry_tag       (entry_tag),
    .queue_pop       (queue_pop),
    .queue_head_valid(queue_head_valid),
    .abort_valid     (abort_valid),
    .push_start      (push_start),
    .push_busy       (push_busy_reg),
    .push_done       (push_done),
    .push_accept     (push_accept),
    .push_reason     (push_reason),
    .static_reason   (static_reason),
    .kbest_reason    (kbest_reason),
    .tag_used        (tag_used),
    .tag_window      (tag_window),
    .staged_desc     (staged_desc),
    .wr_valid        (wr_valid),
    .wr_ready        (wr_ready)
);

bind hmd_regs hmd_axil_chk #(
    .ADDR_W(12),
    .DATA_W(32)
) u_axil_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .awaddr (s_axil_awaddr),
    .awprot (s_axil_awprot),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .wdata  (s_axil_wdata),
    .wstrb  (s_axil_wstrb),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .bresp  (s_axil_bresp),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .araddr (s_axil_araddr),
    .arprot (s_axil_arprot),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp)
);
