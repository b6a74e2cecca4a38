// Output ports

`include "hmd_defs.vh"

module hmd_egress #(
    parameter DEPTH    = `HMD_OUT_DEPTH,
    parameter KB_DEPTH = `HMD_KB_STORE_DEPTH,
    // Derived, leave at default
    parameter BYTES_W  = $clog2(`HMD_KEEP_W + 1),
    parameter SAT_W    = 8
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [                `HMD_NUM_CTX-1:0] kill,
    input  wire                                    s_beat_valid,
    input  wire                                    s_beat_tx,
    input  wire [                 `HMD_BEAT_W-1:0] s_beat_data,
    input  wire [                     BYTES_W-1:0] s_beat_bytes,
    input  wire [                  `HMD_CTX_W-1:0] s_beat_ctx,
    input  wire                                    s_beat_entry,
    input  wire [                `HMD_U_TAG_W-1:0] s_beat_tag,
    input  wire [              `HMD_U_GROUP_W-1:0] s_beat_group,
    input  wire [             `HMD_U_SYMBOL_W-1:0] s_beat_symbol,
    input  wire                                    s_beat_ns,
    input  wire                                    s_beat_elem_last,
    input  wire                                    s_beat_group_last,
    input  wire                                    s_beat_job_last,
    input  wire [                       SAT_W-1:0] s_beat_sat,
    input  wire                                    s_kb_valid,
    input  wire [                 `HMD_BEAT_W-1:0] s_kb_data,
    input  wire [                     BYTES_W-1:0] s_kb_bytes,
    input  wire [                  `HMD_CTX_W-1:0] s_kb_ctx,
    input  wire                                    s_kb_entry,
    input  wire [                `HMD_U_TAG_W-1:0] s_kb_tag,
    input  wire [              `HMD_U_GROUP_W-1:0] s_kb_group,
    input  wire [             `HMD_U_SYMBOL_W-1:0] s_kb_symbol,
    input  wire                                    s_kb_ns,
    input  wire                                    s_kb_group_last,
    input  wire                                    s_kb_job_last,
    input  wire [                       SAT_W-1:0] s_kb_sat,
    input  wire                                    s_xa_valid,
    input  wire                                    s_xa_elem_last,
    input  wire                                    s_xa_kbest,
    input  wire [                `HMD_NUM_CTX-1:0] out_busy_ctx,
    output wire                                    out_credit,
    output wire                                    kb_credit,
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
    output wire [                       SAT_W-1:0] sat_count,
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
  localparam ENTRY_W = BEAT_W + 1 + BYTES_W + CTX_W + 1 + TAG_W + `HMD_U_GROUP_W + `HMD_U_SYMBOL_W + 4 + SAT_W;
  localparam KB_ENTRY_W = ENTRY_W - 2;
  localparam KB_ADDR_W = $clog2(KB_DEPTH);
  localparam KB_LEVEL_W = $clog2(KB_DEPTH + 1);
  localparam ORDER_DEPTH = DEPTH + KB_DEPTH;
  localparam ORDER_ADDR_W = $clog2(ORDER_DEPTH);
  localparam ORDER_LEVEL_W = $clog2(ORDER_DEPTH + 1);
  localparam PORT_W = BEAT_W + KEEP_W + USER_W + 1 + CTX_W;
  localparam PORTS = 2;
  localparam PORT_LLR = 0;
  localparam PORT_TX = 1;

  localparam integer LAST = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST[ADDR_W-1:0];
  localparam integer KB_LAST = KB_DEPTH - 1;
  localparam [KB_ADDR_W-1:0] KB_LAST_ADDR = KB_LAST[KB_ADDR_W-1:0];
  localparam integer ORDER_LAST = ORDER_DEPTH - 1;
  localparam [ORDER_ADDR_W-1:0] ORDER_LAST_ADDR = ORDER_LAST[ORDER_ADDR_W-1:0];

  // Buffer the beats
  // hmd_apply reserves a beat here for every beat it issues, so a write
  // always finds room. The head beat is the RAM's read data, which is valid
  // only in the cycle after a read, so the head address is read again in
  // every cycle that the head waits. Its entry is not written meanwhile,
  // because its credit returns only when it is taken. A beat is written one
  // cycle after it arrives, from registers placed by the macros, because
  // the macro clock arrives later than that of the registers driving the
  // ports, and the write pins would otherwise fail hold.
  reg                write_valid_reg;
  reg  [ENTRY_W-1:0] write_data_reg;
  reg  [ ADDR_W-1:0] write_addr_reg;
  reg  [ ADDR_W-1:0] read_addr_reg;
  reg  [ ADDR_W-1:0] head_addr_reg;
  reg  [LEVEL_W-1:0] unread_reg;
  reg                head_valid_reg;
  wire               read;
  wire               exact_hold;
  wire               exact_pop;
  wire               head_pop;
  wire [ENTRY_W-1:0] exact_head;

  assign read = (unread_reg != {LEVEL_W{1'b0}}) && (!head_valid_reg || exact_pop);
  assign exact_hold = head_valid_reg && !exact_pop;

  hmd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_buffer (
      .clk(clk),
      .we(write_valid_reg),
      .waddr(write_addr_reg),
      .wdata(write_data_reg),
      .re(read || exact_hold),
      .raddr(exact_hold ? head_addr_reg : read_addr_reg),
      .rdata(exact_head)
  );

  always @(posedge clk) begin
    if (s_beat_valid) begin
      write_data_reg <= {
        s_beat_tx,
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
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
      write_addr_reg  <= {ADDR_W{1'b0}};
      read_addr_reg   <= {ADDR_W{1'b0}};
      head_addr_reg   <= {ADDR_W{1'b0}};
      unread_reg      <= {LEVEL_W{1'b0}};
      head_valid_reg  <= 1'b0;
    end else begin
      write_valid_reg <= s_beat_valid;
      if (write_valid_reg) begin
        write_addr_reg <= (write_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : write_addr_reg + 1'b1;
      end
      if (read) begin
        read_addr_reg <= (read_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : read_addr_reg + 1'b1;
        head_addr_reg <= read_addr_reg;
      end
      case ({
        write_valid_reg, read
      })
        2'b10:   unread_reg <= unread_reg + 1'b1;
        2'b01:   unread_reg <= unread_reg - 1'b1;
        default: unread_reg <= unread_reg;
      endcase
      head_valid_reg <= read || (head_valid_reg && !exact_pop);
    end
  end

  // Buffer the K-best beats
  // hmd_apply holds a K-best credit for every K-best element it starts, so
  // this store never fills either. Each beat is a whole LLR element. A
  // waiting head is read again, and a beat is written a cycle after it
  // arrives, as in the beat buffer.
  reg                   kb_write_valid_reg;
  reg  [KB_ENTRY_W-1:0] kb_write_data_reg;
  reg  [ KB_ADDR_W-1:0] kb_write_addr_reg;
  reg  [ KB_ADDR_W-1:0] kb_read_addr_reg;
  reg  [ KB_ADDR_W-1:0] kb_head_addr_reg;
  reg  [KB_LEVEL_W-1:0] kb_unread_reg;
  reg                   kb_head_valid_reg;
  wire                  kb_read;
  wire                  kb_hold;
  wire                  kb_pop;
  wire [KB_ENTRY_W-1:0] kb_head;

  assign kb_read = (kb_unread_reg != {KB_LEVEL_W{1'b0}}) && (!kb_head_valid_reg || kb_pop);
  assign kb_hold = kb_head_valid_reg && !kb_pop;

  hmd_ram_1r1w #(
      .DEPTH(KB_DEPTH),
      .WIDTH(KB_ENTRY_W)
  ) u_kb_store (
      .clk(clk),
      .we(kb_write_valid_reg),
      .waddr(kb_write_addr_reg),
      .wdata(kb_write_data_reg),
      .re(kb_read || kb_hold),
      .raddr(kb_hold ? kb_head_addr_reg : kb_read_addr_reg),
      .rdata(kb_head)
  );

  always @(posedge clk) begin
    if (s_kb_valid) begin
      kb_write_data_reg <= {
        s_kb_data,
        s_kb_bytes,
        s_kb_ctx,
        s_kb_entry,
        s_kb_tag,
        s_kb_group,
        s_kb_symbol,
        s_kb_ns,
        s_kb_group_last,
        s_kb_job_last,
        s_kb_sat
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      kb_write_valid_reg <= 1'b0;
      kb_write_addr_reg  <= {KB_ADDR_W{1'b0}};
      kb_read_addr_reg   <= {KB_ADDR_W{1'b0}};
      kb_head_addr_reg   <= {KB_ADDR_W{1'b0}};
      kb_unread_reg      <= {KB_LEVEL_W{1'b0}};
      kb_head_valid_reg  <= 1'b0;
    end else begin
      kb_write_valid_reg <= s_kb_valid;
      if (kb_write_valid_reg) begin
        kb_write_addr_reg <= (kb_write_addr_reg == KB_LAST_ADDR) ? {KB_ADDR_W{1'b0}} :
            kb_write_addr_reg + 1'b1;
      end
      if (kb_read) begin
        kb_read_addr_reg <= (kb_read_addr_reg == KB_LAST_ADDR) ? {KB_ADDR_W{1'b0}} :
            kb_read_addr_reg + 1'b1;
        kb_head_addr_reg <= kb_read_addr_reg;
      end
      case ({
        kb_write_valid_reg, kb_read
      })
        2'b10:   kb_unread_reg <= kb_unread_reg + 1'b1;
        2'b01:   kb_unread_reg <= kb_unread_reg - 1'b1;
        default: kb_unread_reg <= kb_unread_reg;
      endcase
      kb_head_valid_reg <= kb_read || (kb_head_valid_reg && !kb_pop);
    end
  end

  // Record the order of the elements
  // Each element's last result leaves apply in issue order, whichever path
  // it takes, so one bit per element names the store that holds the next
  // element. Every element in the record holds a credit of one of the two
  // stores, so the record never overflows. The front bit is registered
  // because it selects the whole head beat.
  reg  [  ORDER_DEPTH-1:0] order_bits_reg;
  reg  [ ORDER_ADDR_W-1:0] order_write_addr_reg;
  reg  [ ORDER_ADDR_W-1:0] order_read_addr_reg;
  reg  [ORDER_LEVEL_W-1:0] order_stored_reg;
  reg                      order_valid_reg;
  reg                      order_kbest_reg;
  wire                     order_push;
  wire                     order_load;
  wire                     order_pop;

  assign order_push = s_xa_valid && s_xa_elem_last;
  assign order_load = (order_stored_reg != {ORDER_LEVEL_W{1'b0}}) && (!order_valid_reg || order_pop);

  always @(posedge clk) begin
    if (order_push) begin
      order_bits_reg[order_write_addr_reg] <= s_xa_kbest;
    end
    if (order_load) begin
      order_kbest_reg <= order_bits_reg[order_read_addr_reg];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      order_write_addr_reg <= {ORDER_ADDR_W{1'b0}};
      order_read_addr_reg  <= {ORDER_ADDR_W{1'b0}};
      order_stored_reg     <= {ORDER_LEVEL_W{1'b0}};
      order_valid_reg      <= 1'b0;
    end else begin
      if (order_push) begin
        order_write_addr_reg <= (order_write_addr_reg == ORDER_LAST_ADDR) ? {ORDER_ADDR_W{1'b0}} :
            order_write_addr_reg + 1'b1;
      end
      if (order_load) begin
        order_read_addr_reg <= (order_read_addr_reg == ORDER_LAST_ADDR) ? {ORDER_ADDR_W{1'b0}} :
            order_read_addr_reg + 1'b1;
      end
      case ({
        order_push, order_load
      })
        2'b10:   order_stored_reg <= order_stored_reg + 1'b1;
        2'b01:   order_stored_reg <= order_stored_reg - 1'b1;
        default: order_stored_reg <= order_stored_reg;
      endcase
      order_valid_reg <= order_load || (order_valid_reg && !order_pop);
    end
  end

  // Take the head from the store the record names
  // A beat waits in its store until the record reaches its element, so an
  // exact element issued behind a K-best element waits for the search.
  wire               head_valid;
  wire [ENTRY_W-1:0] head;

  assign head_valid = order_valid_reg && (order_kbest_reg ? kb_head_valid_reg : head_valid_reg);
  assign head = order_kbest_reg ? {
    1'b0,
    kb_head[KB_ENTRY_W-1:SAT_W+2],
    1'b1,
    kb_head[SAT_W+1:0]
  } : exact_head;
  assign exact_pop = head_pop && !order_kbest_reg;
  assign kb_pop = head_pop && order_kbest_reg;

  wire                       head_tx;
  wire [         BEAT_W-1:0] head_data;
  wire [        BYTES_W-1:0] head_bytes;
  wire [          CTX_W-1:0] head_ctx;
  wire                       head_entry;
  wire [          TAG_W-1:0] head_tag;
  wire [ `HMD_U_GROUP_W-1:0] head_group;
  wire [`HMD_U_SYMBOL_W-1:0] head_symbol;
  wire                       head_ns;
  wire                       head_elem_last;
  wire                       head_group_last;
  wire                       head_job_last;
  wire [          SAT_W-1:0] head_sat;
  wire                       head_group_end;
  wire                       head_job_end;

  assign {head_tx, head_data, head_bytes, head_ctx, head_entry, head_tag, head_group, head_symbol,
          head_ns, head_elem_last, head_group_last, head_job_last, head_sat} = head;

  assign head_group_end = head_elem_last && head_group_last;
  assign head_job_end = head_elem_last && head_job_last;
  assign order_pop = head_pop && head_elem_last;

  // Route the head beat
  // Both ports drain the one buffer in job order, because jobs leave apply
  // in order. A stalled LLR consumer therefore delays the TX beats of later
  // jobs, and a stalled TX consumer the LLR beats, but no beat is dropped,
  // reordered or sent on the other port.
  wire [      PORTS-1:0] order_valid;
  wire [PORTS*CTX_W-1:0] order_ctx;
  wire [      PORTS-1:0] slot_ready;
  wire [      PORTS-1:0] eoj_due;
  wire [      PORTS-1:0] eoj_push;
  wire [      PORTS-1:0] data_push;
  reg                    eoj_pending_reg;

  assign order_valid = {tx_head_valid, llr_head_valid};
  assign order_ctx   = {tx_head_ctx, llr_head_ctx};

  // Insert end-of-job beats
  // The end-of-job beat of a port's head job goes after its last element, or
  // once a killed job has nothing left in the output path. Only one
  // end-of-job beat is out at a time across both ports, so that the
  // sequencer and the statistics never see two in one cycle. The flags of a
  // context clear when its end-of-job beat leaves, because the sequencer
  // moves the head on in that cycle and may give the context to the next
  // job of the same port.
  reg [NUM_CTX-1:0] eoj_done_reg;
  reg [NUM_CTX-1:0] inband_reg;

  genvar port;

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_route
      wire [CTX_W-1:0] job_ctx;

      assign job_ctx = order_ctx[port*CTX_W+:CTX_W];
      assign eoj_due[port] = order_valid[port] && !eoj_done_reg[job_ctx] &&
          (inband_reg[job_ctx] || (kill[job_ctx] && !out_busy_ctx[job_ctx]));
      assign data_push[port] = head_valid && (head_tx == (port == PORT_TX)) &&
          order_valid[port] && (head_ctx == job_ctx) && !eoj_due[port] && slot_ready[port];
    end
  endgenerate

  assign eoj_push[PORT_LLR] = eoj_due[PORT_LLR] && slot_ready[PORT_LLR] && !eoj_pending_reg;
  assign eoj_push[PORT_TX] = eoj_due[PORT_TX] && slot_ready[PORT_TX] && !eoj_pending_reg &&
      !eoj_push[PORT_LLR];
  assign head_pop = |data_push;

  always @(posedge clk) begin : b_flags
    integer c;

    if (!rst_n) begin
      eoj_done_reg <= {NUM_CTX{1'b0}};
      inband_reg   <= {NUM_CTX{1'b0}};
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if ((eoj_sent && (eoj_ctx == c[CTX_W-1:0])) ||
            (!(llr_head_valid && (llr_head_ctx == c[CTX_W-1:0])) &&
             !(tx_head_valid && (tx_head_ctx == c[CTX_W-1:0])))) begin
          eoj_done_reg[c] <= 1'b0;
          inband_reg[c]   <= 1'b0;
        end else begin
          if ((eoj_push[PORT_LLR] && (llr_head_ctx == c[CTX_W-1:0])) ||
              (eoj_push[PORT_TX] && (tx_head_ctx == c[CTX_W-1:0]))) begin
            eoj_done_reg[c] <= 1'b1;
          end
          if (head_pop && head_job_end && (head_ctx == c[CTX_W-1:0])) begin
            inband_reg[c] <= 1'b1;
          end
        end
      end
    end
  end

  // Form the port beats
  wire [KEEP_W-1:0] head_keep;
  wire [USER_W-1:0] data_user;
  wire [PORT_W-1:0] data_beat;

  genvar byte_index;

  generate
    for (byte_index = 0; byte_index < KEEP_W; byte_index = byte_index + 1) begin : g_keep
      assign head_keep[byte_index] = head_tx || (byte_index < head_bytes);
    end
  endgenerate

  assign data_user = {
    {(USER_W - `HMD_U_STATUS_LSB) {1'b0}}, head_ns, 1'b0, head_symbol, head_group, head_tag
  };
  assign data_beat = {head_data, head_keep, data_user, head_group_end, head_ctx};

  // Register each port
  // STATUS of an end-of-job beat is the context's status in the cycle the
  // beat is first offered, and is held from then on until the beat is taken.
  wire [         PORTS-1:0] tready;
  wire [         PORTS-1:0] port_valid;
  wire [  PORTS*PORT_W-1:0] port_out;
  wire [         PORTS-1:0] port_eoj;
  wire [   PORTS*CTX_W-1:0] port_ctx;
  wire [PORTS*STATUS_W-1:0] port_status;
  wire [         PORTS-1:0] port_formed;
  wire [         PORTS-1:0] port_sent;
  reg  [         PORTS-1:0] port_stall_reg;
  reg  [PORTS*STATUS_W-1:0] status_hold_reg;

  assign tready = {m_axis_tx_tready, m_axis_llr_tready};

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      wire [ CTX_W-1:0] job_ctx;
      wire [USER_W-1:0] eoj_user;
      wire [PORT_W-1:0] port_in;
      wire [PORT_W-1:0] beat;
      wire [ CTX_W-1:0] beat_ctx;

      assign job_ctx = order_ctx[port*CTX_W+:CTX_W];
      assign eoj_user = {
        {(USER_W - `HMD_U_EOJ_BIT - 1) {1'b0}},
        1'b1,
        {(`HMD_U_EOJ_BIT - TAG_W) {1'b0}},
        ctx_tag[job_ctx*TAG_W+:TAG_W]
      };
      assign port_in = eoj_push[port] ? {{(BEAT_W + KEEP_W) {1'b0}}, eoj_user, 1'b1, job_ctx} :
          data_beat;

      hmd_skid #(
          .WIDTH(PORT_W)
      ) u_skid (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(eoj_push[port] || data_push[port]),
          .s_ready(slot_ready[port]),
          .s_data (port_in),
          .m_valid(port_valid[port]),
          .m_ready(tready[port]),
          .m_data (beat)
      );

      assign port_out[port*PORT_W+:PORT_W] = beat;
      assign beat_ctx = beat[CTX_W-1:0];
      assign port_ctx[port*CTX_W+:CTX_W] = beat_ctx;
      assign port_eoj[port] = beat[CTX_W+1+`HMD_U_EOJ_BIT];
      assign port_status[port*STATUS_W+:STATUS_W] = !port_eoj[port] ? {STATUS_W{1'b0}} :
          port_stall_reg[port] ? status_hold_reg[port*STATUS_W+:STATUS_W] :
          ctx_status[beat_ctx*STATUS_W+:STATUS_W];
      assign port_formed[port] = rst_n && port_valid[port] && port_eoj[port] &&
          !port_stall_reg[port];
      assign port_sent[port] = rst_n && port_valid[port] && tready[port] && port_eoj[port];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      port_stall_reg  <= {PORTS{1'b0}};
      eoj_pending_reg <= 1'b0;
    end else begin
      port_stall_reg <= port_valid & ~tready;
      if (|eoj_push) begin
        eoj_pending_reg <= 1'b1;
      end else if (eoj_sent) begin
        eoj_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    status_hold_reg <= port_status;
  end

  // Drive the ports
  wire [PORT_W-1:0] llr_out;
  wire [PORT_W-1:0] tx_out;
  wire [USER_W-1:0] llr_user;
  wire [USER_W-1:0] tx_user;

  assign llr_out = port_out[PORT_LLR*PORT_W+:PORT_W];
  assign tx_out = port_out[PORT_TX*PORT_W+:PORT_W];
  assign llr_user = llr_out[CTX_W+1+:USER_W];
  assign tx_user = tx_out[CTX_W+1+:USER_W];

  assign m_axis_llr_tvalid = rst_n && port_valid[PORT_LLR];
  assign m_axis_llr_tdata = llr_out[PORT_W-1-:BEAT_W];
  assign m_axis_llr_tkeep = llr_out[CTX_W+1+USER_W+:KEEP_W];
  assign m_axis_llr_tuser = {
    llr_user[USER_W-1:`HMD_U_STATUS_LSB+STATUS_W],
    port_status[PORT_LLR*STATUS_W+:STATUS_W],
    llr_user[`HMD_U_STATUS_LSB-1:0]
  };
  assign m_axis_llr_tlast = llr_out[CTX_W];

  assign m_axis_tx_tvalid = rst_n && port_valid[PORT_TX];
  assign m_axis_tx_tdata = tx_out[PORT_W-1-:BEAT_W];
  assign m_axis_tx_tkeep = tx_out[CTX_W+1+USER_W+:KEEP_W];
  assign m_axis_tx_tuser = {
    tx_user[USER_W-1:`HMD_U_STATUS_LSB+STATUS_W],
    port_status[PORT_TX*STATUS_W+:STATUS_W],
    tx_user[`HMD_U_STATUS_LSB-1:0]
  };
  assign m_axis_tx_tlast = tx_out[CTX_W];

  assign eoj_formed = |port_formed;
  assign eoj_formed_ctx = port_formed[PORT_TX] ? port_ctx[PORT_TX*CTX_W+:CTX_W] :
      port_ctx[PORT_LLR*CTX_W+:CTX_W];
  assign eoj_sent = |port_sent;
  assign eoj_ctx = port_sent[PORT_TX] ? port_ctx[PORT_TX*CTX_W+:CTX_W] :
      port_ctx[PORT_LLR*CTX_W+:CTX_W];

  // Report elements and statistics
  // An LLR element reports its saturations on its last beat, and every TX
  // beat reports its own.
  reg             credit_reg;
  reg             kb_credit_reg;
  reg             elem_done_reg;
  reg [CTX_W-1:0] elem_ctx_reg;
  reg             elem_entry_reg;
  reg             sat_valid_reg;
  reg [SAT_W-1:0] sat_count_reg;
  reg             ns_group_reg;
  reg             group_out_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg    <= 1'b0;
      kb_credit_reg <= 1'b0;
      elem_done_reg <= 1'b0;
      sat_valid_reg <= 1'b0;
      ns_group_reg  <= 1'b0;
      group_out_reg <= 1'b0;
    end else begin
      credit_reg    <= exact_pop;
      kb_credit_reg <= kb_pop;
      elem_done_reg <= head_pop && head_elem_last;
      sat_valid_reg <= head_pop && (head_elem_last || head_tx);
      ns_group_reg  <= head_pop && head_group_end && head_ns;
      group_out_reg <= head_pop && head_group_end;
    end
  end

  always @(posedge clk) begin
    elem_ctx_reg   <= head_ctx;
    elem_entry_reg <= head_entry;
    sat_count_reg  <= head_sat;
  end

  assign out_credit     = credit_reg;
  assign kb_credit      = kb_credit_reg;
  assign out_elem_done  = elem_done_reg;
  assign out_elem_ctx   = elem_ctx_reg;
  assign out_elem_entry = elem_entry_reg;
  assign sat_valid      = sat_valid_reg;
  assign sat_ctx        = elem_ctx_reg;
  assign sat_count      = sat_count_reg;
  assign ns_group       = ns_group_reg;
  assign ns_ctx         = elem_ctx_reg;
  assign group_out      = group_out_reg;
  assign group_out_ctx  = elem_ctx_reg;

  wire unused_status;
  assign unused_status = ^{
    llr_user[`HMD_U_STATUS_LSB+:STATUS_W], tx_user[`HMD_U_STATUS_LSB+:STATUS_W]
  };

endmodule
