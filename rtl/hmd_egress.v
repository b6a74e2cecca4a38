// Output ports

`include "hmd_defs.vh"

module hmd_egress #(
    parameter DEPTH = 32
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [                `HMD_NUM_CTX-1:0] kill,
    input  wire                                    s_beat_valid,
    input  wire [                 `HMD_BEAT_W-1:0] s_beat_data,
    input  wire [                             6:0] s_beat_bytes,
    input  wire [                  `HMD_CTX_W-1:0] s_beat_ctx,
    input  wire                                    s_beat_entry,
    input  wire [                `HMD_U_TAG_W-1:0] s_beat_tag,
    input  wire [              `HMD_U_GROUP_W-1:0] s_beat_group,
    input  wire [             `HMD_U_SYMBOL_W-1:0] s_beat_symbol,
    input  wire                                    s_beat_ns,
    input  wire                                    s_beat_elem_last,
    input  wire                                    s_beat_group_last,
    input  wire                                    s_beat_job_last,
    input  wire [                             7:0] s_beat_sat,
    input  wire [                `HMD_NUM_CTX-1:0] out_busy_ctx,
    output wire                                    out_credit,
    output wire                                    out_elem_done,
    output wire [                  `HMD_CTX_W-1:0] out_elem_ctx,
    output wire                                    out_elem_entry,
    output wire                                    m_axis_llr_tvalid,
    input  wire                                    m_axis_llr_tready,
    output wire [                 `HMD_BEAT_W-1:0] m_axis_llr_tdata,
    output wire [                 `HMD_KEEP_W-1:0] m_axis_llr_tkeep,
    output wire [                 `HMD_UOUT_W-1:0] m_axis_llr_tuser,
    output wire                                    m_axis_llr_tlast,
    output wire                                    m_axis_tx_tvalid,
    input  wire                                    m_axis_tx_tready,
    output wire [                 `HMD_BEAT_W-1:0] m_axis_tx_tdata,
    output wire [                 `HMD_KEEP_W-1:0] m_axis_tx_tkeep,
    output wire [                 `HMD_UOUT_W-1:0] m_axis_tx_tuser,
    output wire                                    m_axis_tx_tlast,
    input  wire                                    llr_head_valid,
    input  wire [                  `HMD_CTX_W-1:0] llr_head_ctx,
    input  wire                                    tx_head_valid,
    input  wire [                  `HMD_CTX_W-1:0] tx_head_ctx,
    input  wire [   `HMD_NUM_CTX*`HMD_U_TAG_W-1:0] ctx_tag,
    input  wire [`HMD_NUM_CTX*`HMD_U_STATUS_W-1:0] ctx_status,
    output wire                                    eoj_formed,
    output wire [                  `HMD_CTX_W-1:0] eoj_formed_ctx,
    output wire                                    eoj_sent,
    output wire [                  `HMD_CTX_W-1:0] eoj_ctx,
    output wire                                    sat_valid,
    output wire [                  `HMD_CTX_W-1:0] sat_ctx,
    output wire [                             7:0] sat_count,
    output wire                                    ns_group,
    output wire [                  `HMD_CTX_W-1:0] ns_ctx,
    output wire                                    group_out,
    output wire [                  `HMD_CTX_W-1:0] group_out_ctx
);

  localparam BEAT_W = `HMD_BEAT_W;
  localparam KEEP_W = `HMD_KEEP_W;
  localparam USER_W = `HMD_UOUT_W;
  localparam CTX_W = `HMD_CTX_W;
  localparam NUM_CTX = `HMD_NUM_CTX;
  localparam TAG_W = `HMD_U_TAG_W;
  localparam STATUS_W = `HMD_U_STATUS_W;
  localparam ADDR_W = $clog2(DEPTH);
  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam ENTRY_W = BEAT_W + 7 + CTX_W + 1 + TAG_W + `HMD_U_GROUP_W + `HMD_U_SYMBOL_W + 4 + 8;
  localparam PORT_W = BEAT_W + KEEP_W + USER_W + 1 + CTX_W;

  localparam integer LAST = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST[ADDR_W-1:0];

  // Buffer the beats
  // hmd_apply reserves a beat here for every beat it issues, so a write
  // always finds room. The head register holds the beat being offered.
  reg  [ ADDR_W-1:0] write_addr_reg;
  reg  [ ADDR_W-1:0] read_addr_reg;
  reg  [LEVEL_W-1:0] unread_reg;
  reg                head_valid_reg;
  wire               read;
  wire               head_pop;
  wire [ENTRY_W-1:0] head;

  assign read = (unread_reg != {LEVEL_W{1'b0}}) && (!head_valid_reg || head_pop);

  hmd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_buffer (
      .clk(clk),
      .we(s_beat_valid),
      .waddr(write_addr_reg),
      .wdata({
        s_beat_data,
        s_beat_bytes,
        s_beat_ctx,
        s_beat_entry,
        s_beat_tag,
        s_beat_group,
        s_beat_symbol,
        s_beat_ns,
        s_beat_elem_last,
        s_beat_group_last,
        s_beat_job_last,
        s_beat_sat
      }),
      .re(read),
      .raddr(read_addr_reg),
      .rdata(head)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      write_addr_reg <= {ADDR_W{1'b0}};
      read_addr_reg  <= {ADDR_W{1'b0}};
      unread_reg     <= {LEVEL_W{1'b0}};
      head_valid_reg <= 1'b0;
    end else begin
      if (s_beat_valid) begin
        write_addr_reg <= (write_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : write_addr_reg + 1'b1;
      end
      if (read) begin
        read_addr_reg <= (read_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : read_addr_reg + 1'b1;
      end
      case ({
        s_beat_valid, read
      })
        2'b10:   unread_reg <= unread_reg + 1'b1;
        2'b01:   unread_reg <= unread_reg - 1'b1;
        default: unread_reg <= unread_reg;
      endcase
      head_valid_reg <= read || (head_valid_reg && !head_pop);
    end
  end

  wire [         BEAT_W-1:0] head_data;
  wire [                6:0] head_bytes;
  wire [          CTX_W-1:0] head_ctx;
  wire                       head_entry;
  wire [          TAG_W-1:0] head_tag;
  wire [ `HMD_U_GROUP_W-1:0] head_group;
  wire [`HMD_U_SYMBOL_W-1:0] head_symbol;
  wire                       head_ns;
  wire                       head_elem_last;
  wire                       head_group_last;
  wire                       head_job_last;
  wire [                7:0] head_sat;

  assign {head_data, head_bytes, head_ctx, head_entry, head_tag, head_group, head_symbol, head_ns,
          head_elem_last, head_group_last, head_job_last, head_sat} = head;

  // Insert end-of-job beats
  // The end-of-job beat of the head job goes after its last element, or
  // once a killed job has nothing left in the output path. The flags of a
  // context clear when the sequencer moves its head on.
  reg  [NUM_CTX-1:0] eoj_done_reg;
  reg  [NUM_CTX-1:0] inband_reg;
  wire               out_ready;
  wire               eoj_due;
  wire               eoj_push;
  wire               head_ok;

  assign eoj_due  = llr_head_valid && !eoj_done_reg[llr_head_ctx]
                 && (inband_reg[llr_head_ctx] || (kill[llr_head_ctx] && !out_busy_ctx[llr_head_ctx]));
  assign eoj_push = eoj_due && out_ready;
  assign head_ok = head_valid_reg && llr_head_valid && (head_ctx == llr_head_ctx) && !eoj_due;
  assign head_pop = head_ok && out_ready;

  always @(posedge clk) begin : b_flags
    integer c;

    if (!rst_n) begin
      eoj_done_reg <= {NUM_CTX{1'b0}};
      inband_reg   <= {NUM_CTX{1'b0}};
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (!llr_head_valid || (llr_head_ctx != c[CTX_W-1:0])) begin
          eoj_done_reg[c] <= 1'b0;
          inband_reg[c]   <= 1'b0;
        end else begin
          if (eoj_push) begin
            eoj_done_reg[c] <= 1'b1;
          end
          if (head_pop && head_elem_last && head_job_last) begin
            inband_reg[c] <= 1'b1;
          end
        end
      end
    end
  end

  // Register the port
  wire [KEEP_W-1:0] head_keep;
  wire [USER_W-1:0] data_user;
  wire [USER_W-1:0] eoj_user;
  wire [PORT_W-1:0] port_in;
  wire [PORT_W-1:0] port_out;
  wire              port_valid;

  genvar byte_index;

  generate
    for (byte_index = 0; byte_index < KEEP_W; byte_index = byte_index + 1) begin : g_keep
      assign head_keep[byte_index] = byte_index < head_bytes;
    end
  endgenerate

  assign data_user = {
    {(USER_W - `HMD_U_STATUS_LSB) {1'b0}}, head_ns, 1'b0, head_symbol, head_group, head_tag
  };
  assign eoj_user = {
    {(USER_W - `HMD_U_EOJ_BIT - 1) {1'b0}},
    1'b1,
    {(`HMD_U_EOJ_BIT - TAG_W) {1'b0}},
    ctx_tag[llr_head_ctx*TAG_W+:TAG_W]
  };

  assign port_in = eoj_push ? {{(BEAT_W + KEEP_W) {1'b0}}, eoj_user, 1'b1, llr_head_ctx}
                            : {head_data, head_keep, data_user, head_group_last, head_ctx};

  hmd_skid #(
      .WIDTH(PORT_W)
  ) u_llr_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(eoj_push || head_pop),
      .s_ready(out_ready),
      .s_data (port_in),
      .m_valid(port_valid),
      .m_ready(m_axis_llr_tready),
      .m_data (port_out)
  );

  // Fill in the status
  // STATUS is the context's status in the cycle the beat is first offered,
  // and is held from then on until the beat is taken.
  wire [   CTX_W-1:0] port_ctx;
  wire [  USER_W-1:0] port_user;
  wire                port_eoj;
  reg                 port_stall_reg;
  reg  [STATUS_W-1:0] status_hold_reg;
  wire [STATUS_W-1:0] port_status;

  assign port_ctx = port_out[CTX_W-1:0];
  assign port_user = port_out[CTX_W+1+:USER_W];
  assign port_eoj = port_user[`HMD_U_EOJ_BIT];
  assign port_status = !port_eoj ? {STATUS_W{1'b0}}
                     : port_stall_reg ? status_hold_reg
                     : ctx_status[port_ctx*STATUS_W+:STATUS_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      port_stall_reg <= 1'b0;
    end else begin
      port_stall_reg <= port_valid && !m_axis_llr_tready;
    end
  end

  always @(posedge clk) begin
    status_hold_reg <= port_status;
  end

  assign m_axis_llr_tvalid = rst_n && port_valid;
  assign m_axis_llr_tdata = port_out[PORT_W-1-:BEAT_W];
  assign m_axis_llr_tkeep = port_out[CTX_W+1+USER_W+:KEEP_W];
  assign m_axis_llr_tuser = {
    port_user[USER_W-1:`HMD_U_STATUS_LSB+STATUS_W], port_status, port_user[`HMD_U_STATUS_LSB-1:0]
  };
  assign m_axis_llr_tlast = port_out[CTX_W];

  assign eoj_formed = m_axis_llr_tvalid && port_eoj && !port_stall_reg;
  assign eoj_formed_ctx = port_ctx;
  assign eoj_sent = m_axis_llr_tvalid && m_axis_llr_tready && port_eoj;
  assign eoj_ctx = port_ctx;

  // Report elements and statistics
  reg             credit_reg;
  reg             elem_done_reg;
  reg [CTX_W-1:0] elem_ctx_reg;
  reg             elem_entry_reg;
  reg             sat_valid_reg;
  reg [      7:0] sat_count_reg;
  reg             ns_group_reg;
  reg             group_out_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg    <= 1'b0;
      elem_done_reg <= 1'b0;
      sat_valid_reg <= 1'b0;
      ns_group_reg  <= 1'b0;
      group_out_reg <= 1'b0;
    end else begin
      credit_reg    <= head_pop;
      elem_done_reg <= head_pop && head_elem_last;
      sat_valid_reg <= head_pop && head_elem_last;
      ns_group_reg  <= head_pop && head_group_last && head_ns;
      group_out_reg <= head_pop && head_group_last;
    end
  end

  always @(posedge clk) begin
    elem_ctx_reg   <= head_ctx;
    elem_entry_reg <= head_entry;
    sat_count_reg  <= head_sat;
  end

  assign out_credit       = credit_reg;
  assign out_elem_done    = elem_done_reg;
  assign out_elem_ctx     = elem_ctx_reg;
  assign out_elem_entry   = elem_entry_reg;
  assign sat_valid        = sat_valid_reg;
  assign sat_ctx          = elem_ctx_reg;
  assign sat_count        = sat_count_reg;
  assign ns_group         = ns_group_reg;
  assign ns_ctx           = elem_ctx_reg;
  assign group_out        = group_out_reg;
  assign group_out_ctx    = elem_ctx_reg;

  // Tie off the transmit port
  // The downlink is not built in this release, so the port stays idle.
  assign m_axis_tx_tvalid = 1'b0;
  assign m_axis_tx_tdata  = {BEAT_W{1'b0}};
  assign m_axis_tx_tkeep  = {KEEP_W{1'b0}};
  assign m_axis_tx_tuser  = {USER_W{1'b0}};
  assign m_axis_tx_tlast  = 1'b0;

  wire unused_tx;
  assign unused_tx = ^{m_axis_tx_tready, tx_head_valid, tx_head_ctx,
                       port_user[`HMD_U_STATUS_LSB+:STATUS_W]};

endmodule
