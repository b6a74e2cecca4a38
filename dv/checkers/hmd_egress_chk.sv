// Egress checker

module hmd_egress_chk #(
    parameter int DEPTH   = 64,
    parameter int LEVEL_W = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_beat_valid,
    input logic [LEVEL_W-1:0] unread_reg,
    input logic               read,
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
      s_beat_valid |-> unread_reg < LEVEL_W'(DEPTH) || read);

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
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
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
