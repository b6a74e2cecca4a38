// Egress checker

module hmd_egress_chk #(
    parameter int DEPTH         = 128,
    parameter int LEVEL_W       = 8,
    parameter int KB_DEPTH      = 64,
    parameter int KB_LEVEL_W    = 7,
    parameter int ORDER_DEPTH   = 192,
    parameter int ORDER_LEVEL_W = 8,
    parameter int ENTRY_W       = 557,
    parameter int KB_ENTRY_W    = 555
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              3:0] kill,
    input logic                     s_beat_valid,
    input logic [              1:0] s_beat_ctx,
    input logic [              7:0] s_beat_tag,
    input logic [              9:0] s_beat_group,
    input logic [              3:0] s_beat_symbol,
    input logic                     s_beat_elem_last,
    input logic                     write_valid_reg,
    input logic [      LEVEL_W-1:0] unread_reg,
    input logic                     read,
    input logic                     s_kb_valid,
    input logic [              1:0] s_kb_ctx,
    input logic [              7:0] s_kb_tag,
    input logic [              9:0] s_kb_group,
    input logic [              3:0] s_kb_symbol,
    input logic                     kb_write_valid_reg,
    input logic [   KB_LEVEL_W-1:0] kb_unread_reg,
    input logic                     kb_read,
    input logic                     s_xa_kbest,
    input logic                     order_push,
    input logic                     order_load,
    input logic                     order_valid_reg,
    input logic [ORDER_LEVEL_W-1:0] order_stored_reg,
    input logic                     head_pop,
    input logic                     exact_pop,
    input logic                     kb_pop,
    input logic                     head_valid_reg,
    input logic [      ENTRY_W-1:0] exact_head,
    input logic                     kb_head_valid_reg,
    input logic [   KB_ENTRY_W-1:0] kb_head,
    input logic [              1:0] head_ctx,
    input logic [              7:0] head_tag,
    input logic [              9:0] head_group,
    input logic [              3:0] head_symbol,
    input logic                     head_elem_last,
    input logic                     head_job_end,
    input logic [              1:0] eoj_push,
    input logic [              3:0] order_ctx,
    input logic               m_axis_llr_tvalid,
    input logic               m_axis_llr_tready,
    input logic [      511:0] m_axis_llr_tdata,
    input logic [       63:0] m_axis_llr_tkeep,
    input logic [       31:0] m_axis_llr_tuser,
    input logic               m_axis_llr_tlast,
    input logic               m_axis_tx_tvalid,
    input logic               m_axis_tx_tready,
    input logic [      511:0] m_axis_tx_tdata,
    input logic [       63:0] m_axis_tx_tkeep,
    input logic [       31:0] m_axis_tx_tuser,
    input logic               m_axis_tx_tlast,
    input logic               llr_head_valid,
    input logic [        1:0] llr_head_ctx,
    input logic               tx_head_valid,
    input logic [        1:0] tx_head_ctx,
    input logic               eoj_formed,
    input logic               eoj_sent,
    input logic [        1:0] eoj_ctx
);

  // The output buffer never overflows
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_reg |-> unread_reg < LEVEL_W'(DEPTH) || read);

  // No K-best beat is written into a full store
  a_kb_store_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      kb_write_valid_reg |-> kb_unread_reg < KB_LEVEL_W'(KB_DEPTH) || kb_read);

  // The order record never overflows
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_push |-> order_stored_reg < ORDER_LEVEL_W'(ORDER_DEPTH) || order_load);

  a_order_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(order_stored_reg) + int'(order_valid_reg) <= ORDER_DEPTH);

  // A waiting head beat holds until it is taken
  a_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid_reg && !exact_pop |=> $stable(exact_head));

  a_kb_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      kb_head_valid_reg && !kb_pop |=> $stable(kb_head));

  // Elements leave in issue order
  // A model of the two stores and of the issue order names the element
  // that must leave next, by its tag, group and symbol.
  typedef logic [21:0] sign_t;

  logic  issue_q[$];
  sign_t exact_q[$];
  sign_t kb_q   [$];
  logic  order_known;
  logic  order_match;
  sign_t head_sign;

  assign head_sign = {head_tag, head_group, head_symbol};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q.delete();
      exact_q.delete();
      kb_q.delete();
    end else begin
      if (order_push) issue_q.push_back(s_xa_kbest);
      if (s_beat_valid && s_beat_elem_last) exact_q.push_back({s_beat_tag, s_beat_group, s_beat_symbol});
      if (s_kb_valid) kb_q.push_back({s_kb_tag, s_kb_group, s_kb_symbol});
      if (head_pop && head_elem_last && issue_q.size() > 0) begin
        if (issue_q[0]) begin
          if (kb_q.size() > 0) void'(kb_q.pop_front());
        end else begin
          if (exact_q.size() > 0) void'(exact_q.pop_front());
        end
        void'(issue_q.pop_front());
      end
    end
  end

  always_comb begin
    order_known = issue_q.size() > 0;
    order_match = 1'b0;
    if (order_known) begin
      if (issue_q[0]) begin
        order_match = kb_pop && kb_q.size() > 0 && kb_q[0] == head_sign;
      end else begin
        order_match = exact_pop && (!head_elem_last || (exact_q.size() > 0 && exact_q[0] == head_sign));
      end
    end
  end

  a_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> order_known && order_match);

  // One end-of-job beat after the job's last data beat
  // A context's flags clear once it is no port's job, because the sequencer
  // may then give it to another job.
  logic [3:0] is_job;
  logic [3:0] eoj_pushed_reg;
  logic [3:0] job_end_reg;
  logic [7:0] stored_reg [4];
  logic [1:0] eoj_ctx_of[2];
  logic       written_ctx_ok;

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      is_job[c] = (llr_head_valid && llr_head_ctx == 2'(c)) ||
                  (tx_head_valid && tx_head_ctx == 2'(c));
    end
    eoj_ctx_of[0] = order_ctx[1:0];
    eoj_ctx_of[1] = order_ctx[3:2];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eoj_pushed_reg <= '0;
      job_end_reg    <= '0;
      for (int c = 0; c < 4; c++) stored_reg[c] <= '0;
    end else begin
      for (int c = 0; c < 4; c++) begin
        if (!is_job[c]) begin
          eoj_pushed_reg[c] <= 1'b0;
          job_end_reg[c]    <= 1'b0;
        end else begin
          if ((eoj_push[0] && eoj_ctx_of[0] == 2'(c)) || (eoj_push[1] && eoj_ctx_of[1] == 2'(c))) begin
            eoj_pushed_reg[c] <= 1'b1;
          end
          if (head_pop && head_job_end && head_ctx == 2'(c)) job_end_reg[c] <= 1'b1;
        end
        stored_reg[c] <= stored_reg[c]
            + 8'(s_beat_valid && s_beat_elem_last && s_beat_ctx == 2'(c))
            + 8'(s_kb_valid && s_kb_ctx == 2'(c))
            - 8'(head_pop && head_elem_last && head_ctx == 2'(c));
      end
    end
  end

  generate
    for (genvar port = 0; port < 2; port++) begin : g_eoj
      // A job that was not killed ends in band, after its last element
      a_eoj_after_last :
      assert property (@(posedge clk) disable iff (!rst_n)
          eoj_push[port] && !kill[eoj_ctx_of[port]] |-> job_end_reg[eoj_ctx_of[port]]);

      // Neither store holds an element of the job
      a_eoj_stores_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
          eoj_push[port] |-> stored_reg[eoj_ctx_of[port]] == '0);
    end
  endgenerate

  assign written_ctx_ok = !(s_beat_valid && is_job[s_beat_ctx] && eoj_pushed_reg[s_beat_ctx]) &&
                          !(s_kb_valid && is_job[s_kb_ctx] && eoj_pushed_reg[s_kb_ctx]);

  a_no_data_after_eoj :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> !eoj_pushed_reg[head_ctx]);

  a_no_write_after_eoj :
  assert property (@(posedge clk) disable iff (!rst_n) written_ctx_ok);

  // Beat formats
  a_eoj_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && m_axis_llr_tuser[22] |-> m_axis_llr_tlast && m_axis_llr_tkeep == '0
                                                    && m_axis_llr_tdata == '0
                                                    && m_axis_llr_tuser[21:8] == '0
                                                    && m_axis_llr_tuser[31:28] == '0
                                                    && !m_axis_llr_tuser[23]);

  a_data_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && !m_axis_llr_tuser[22] |-> m_axis_llr_tkeep != '0
                                                     && m_axis_llr_tuser[31:24] == '0);

  a_tx_eoj_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tx_tvalid && m_axis_tx_tuser[22] |-> m_axis_tx_tlast && m_axis_tx_tkeep == '0
                                                  && m_axis_tx_tdata == '0
                                                  && m_axis_tx_tuser[21:8] == '0
                                                  && m_axis_tx_tuser[31:28] == '0
                                                  && !m_axis_tx_tuser[23]);

  a_tx_data_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tx_tvalid && !m_axis_tx_tuser[22] |-> m_axis_tx_tkeep == '1
                                                   && m_axis_tx_tuser[31:24] == '0);

  // At most one end-of-job beat is offered at a time
  a_one_eoj_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_axis_llr_tvalid && m_axis_llr_tuser[22] && m_axis_tx_tvalid && m_axis_tx_tuser[22]));

  // One end-of-job beat per use of a context
  // A context may send again only after the sequencer has moved its head
  // off it.
  logic [3:0] sent_reg;
  logic [3:0] is_head;

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      is_head[c] = (llr_head_valid && llr_head_ctx == 2'(c)) ||
                   (tx_head_valid && tx_head_ctx == 2'(c));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= '0;
    end else begin
      for (int c = 0; c < 4; c++) begin
        if (!is_head[c]) begin
          sent_reg[c] <= 1'b0;
        end else if (eoj_sent && eoj_ctx == 2'(c)) begin
          sent_reg[c] <= 1'b1;
        end
      end
    end
  end

  a_one_eoj :
  assert property (@(posedge clk) disable iff (!rst_n) eoj_sent |-> !sent_reg[eoj_ctx]);

  a_eoj_head :
  assert property (@(posedge clk) disable iff (!rst_n) eoj_sent |-> is_head[eoj_ctx]);

  // Each end-of-job beat leaves on its job's own port
  a_llr_eoj_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tuser[22]
      |-> eoj_sent && llr_head_valid && llr_head_ctx == eoj_ctx);

  a_tx_eoj_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tx_tvalid && m_axis_tx_tready && m_axis_tx_tuser[22]
      |-> eoj_sent && tx_head_valid && tx_head_ctx == eoj_ctx);

  a_formed_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      eoj_formed |-> (m_axis_llr_tvalid && m_axis_llr_tuser[22])
                     || (m_axis_tx_tvalid && m_axis_tx_tuser[22]));

  logic unused_inputs;
  assign unused_inputs = ^{m_axis_llr_tuser[7:0], m_axis_tx_tuser[7:0]};

endmodule

bind hmd_egress hmd_egress_chk #(
    .DEPTH        (DEPTH),
    .LEVEL_W      (LEVEL_W),
    .KB_DEPTH     (KB_DEPTH),
    .KB_LEVEL_W   (KB_LEVEL_W),
    .ORDER_DEPTH  (ORDER_DEPTH),
    .ORDER_LEVEL_W(ORDER_LEVEL_W),
    .ENTRY_W      (ENTRY_W),
    .KB_ENTRY_W   (KB_ENTRY_W)
) u_egress_chk (.*);

bind hmd_egress hmd_axis_chk #(
    .DATA_W(512),
    .USER_W(32),
    .KEEP_W(64)
) u_llr_axis_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_llr_tvalid),
    .tready(m_axis_llr_tready),
    .tdata (m_axis_llr_tdata),
    .tuser (m_axis_llr_tuser),
    .tlast (m_axis_llr_tlast),
    .tkeep (m_axis_llr_tkeep)
);

bind hmd_egress hmd_axis_chk #(
    .DATA_W(512),
    .USER_W(32),
    .KEEP_W(64)
) u_tx_axis_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_tx_tvalid),
    .tready(m_axis_tx_tready),
    .tdata (m_axis_tx_tdata),
    .tuser (m_axis_tx_tuser),
    .tlast (m_axis_tx_tlast),
    .tkeep (m_axis_tx_tkeep)
);
