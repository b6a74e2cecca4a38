// Control and status registers

`include "hmd_defs.vh"

module hmd_regs #(
    parameter NUM_ANT = 64,
    parameter NUM_LAYERS = 16,
    parameter JACOBI_BUILT = 1,
    parameter KBEST_BUILT = (`HMD_KBEST_BUILT == 1'b1) ? 1 : 0
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire [             `HMD_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [             `HMD_AXIL_PROT_W-1:0] s_axil_awprot,
    input  wire                                     s_axil_awvalid,
    output wire                                     s_axil_awready,
    input  wire [             `HMD_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [             `HMD_AXIL_STRB_W-1:0] s_axil_wstrb,
    input  wire                                     s_axil_wvalid,
    output wire                                     s_axil_wready,
    output wire [             `HMD_AXIL_RESP_W-1:0] s_axil_bresp,
    output wire                                     s_axil_bvalid,
    input  wire                                     s_axil_bready,
    input  wire [             `HMD_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [             `HMD_AXIL_PROT_W-1:0] s_axil_arprot,
    input  wire                                     s_axil_arvalid,
    output wire                                     s_axil_arready,
    output wire [             `HMD_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [             `HMD_AXIL_RESP_W-1:0] s_axil_rresp,
    output wire                                     s_axil_rvalid,
    input  wire                                     s_axil_rready,
    output wire                                     irq,
    output wire                                     ctrl_enable,
    output wire                                     queue_head_valid,
    output wire [                  `HMD_DESC_W-1:0] queue_head_desc,
    output wire                                     queue_head_dead,
    input  wire                                     queue_pop,
    output wire                                     abort_valid,
    output wire [                 `HMD_U_TAG_W-1:0] abort_tag,
    input  wire [                 `HMD_NUM_CTX-1:0] ctx_valid,
    input  wire [    `HMD_NUM_CTX*`HMD_U_TAG_W-1:0] ctx_tag,
    input  wire [               `HMD_NUM_BANKS-1:0] bank_busy,
    output wire [             `HMD_QUEUE_DEPTH-1:0] queue_valid,
    output wire [`HMD_QUEUE_DEPTH*`HMD_U_TAG_W-1:0] queue_tag,
    output wire [             `HMD_QUEUE_DEPTH-1:0] queue_dir,
    input  wire [               `HMD_NUM_PORTS-1:0] win_open,
    input  wire [  `HMD_NUM_PORTS*`HMD_U_TAG_W-1:0] win_tag,
    output wire [               `HMD_NUM_PORTS-1:0] win_close,
    input  wire                                     cmp_valid,
    input  wire [                 `HMD_U_TAG_W-1:0] cmp_tag,
    input  wire [              `HMD_U_STATUS_W-1:0] cmp_status,
    input  wire                                     cmp_dir,
    input  wire [              `HMD_CMP_WIDE_W-1:0] cmp_cycles,
    input  wire [              `HMD_CMP_WIDE_W-1:0] cmp_sat,
    input  wire [            `HMD_CMP_NARROW_W-1:0] cmp_ns_groups,
    input  wire [            `HMD_CMP_NARROW_W-1:0] cmp_groups,
    input  wire [            `HMD_CMP_NARROW_W-1:0] cmp_port_errors,
    input  wire [            `HMD_CMP_NARROW_W-1:0] cmp_stray
);

  localparam ADDR_WIDTH = `HMD_AXIL_ADDR_W;
  localparam DATA_W = `HMD_AXIL_DATA_W;
  localparam STRB_W = `HMD_AXIL_STRB_W;
  localparam BYTE_W = 8;
  localparam BYTE_ADDR_W = 2;
  localparam NUM_CTX = `HMD_NUM_CTX;
  localparam NUM_PORTS = `HMD_NUM_PORTS;
  localparam DEPTH = `HMD_QUEUE_DEPTH;
  localparam TAG_WIDTH = `HMD_U_TAG_W;
  localparam STATUS_W = `HMD_U_STATUS_W;
  localparam WIDE_W = `HMD_CMP_WIDE_W;
  localparam NARROW_W = `HMD_CMP_NARROW_W;
  localparam LEVEL_W = 4;
  localparam IRQ_W = 4;
  localparam CONTROL_W = 21;
  localparam GROUPS_W = `HMD_D_GROUPS_W;
  localparam MASK_W = `HMD_AXIL_DATA_W;
  localparam MOD_W = `HMD_D_MOD_W;
  localparam REG_W = `HMD_D_REG_W;
  localparam WEIGHT_W = `HMD_D_JW_W;
  localparam LLR_SCALE_W = `HMD_D_LLRS_W;
  localparam POWER_WORDS = `HMD_D_POWER_W / DATA_W;
  localparam POWER_INDEX_W = 3;
  localparam COUNT_FIELD_W = 8;
  localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH;
  localparam [ADDR_WIDTH-1:0] WORD_LAST_BYTE = STRB_W - 1;
  localparam [ADDR_WIDTH-1:0] POWER_LAST = `HMD_R_D_POWER0 + (POWER_WORDS - 1) * STRB_W;

  // Register fields
  localparam [CONTROL_W-1:0] CONTROL_BITS = 'h1F_FFFF;
  localparam CONTROL_KBEST_BIT = 15;
  localparam ERROR_RESERVED_W = 4;
  localparam ERROR_REFUSED_BIT = `HMD_RSN_W + ERROR_RESERVED_W;
  localparam ERROR_LOST_BIT = ERROR_REFUSED_BIT + 1;
  localparam PUSH_SEEN_BIT = `HMD_RSN_W + ERROR_RESERVED_W;
  localparam CONFIG_RESERVED_W = 4;
  localparam CONFIG_TOP_W = DATA_W - 2 * COUNT_FIELD_W - LEVEL_W - CONFIG_RESERVED_W - 4;
  localparam STATUS_LOW_RESERVED_W = 3;
  localparam STATUS_BANK_RESERVED_W = 2;
  localparam STATUS_TOP_W = DATA_W - NUM_CTX - STATUS_BANK_RESERVED_W - `HMD_NUM_BANKS - LEVEL_W -
      STATUS_LOW_RESERVED_W - 1;
  localparam WINDOW_TOP_W = DATA_W - NUM_PORTS - NUM_PORTS * TAG_WIDTH;
  localparam HEAD_RESERVED_W = DATA_W - 1 - 1 - STATUS_W - TAG_WIDTH;

  // Completion record fields
  localparam CMP_TAG_LSB = 0;
  localparam CMP_STATUS_LSB = CMP_TAG_LSB + TAG_WIDTH;
  localparam CMP_DIR_BIT = CMP_STATUS_LSB + STATUS_W;
  localparam CMP_CYCLES_LSB = CMP_DIR_BIT + 1;
  localparam CMP_SAT_LSB = CMP_CYCLES_LSB + WIDE_W;
  localparam CMP_NS_LSB = CMP_SAT_LSB + WIDE_W;
  localparam CMP_GROUPS_LSB = CMP_NS_LSB + NARROW_W;
  localparam CMP_ERRORS_LSB = CMP_GROUPS_LSB + NARROW_W;
  localparam CMP_STRAY_LSB = CMP_ERRORS_LSB + NARROW_W;
  localparam CMP_WIDTH = CMP_STRAY_LSB + NARROW_W;

  wire                          wr_valid;
  wire                          wr_ready;
  wire                          wr_error;
  wire [        ADDR_WIDTH-1:0] wr_addr;
  wire [            DATA_W-1:0] wr_data;
  wire [            STRB_W-1:0] wr_strb;
  wire                          wr_fire;
  wire                          wr_any;
  wire                          rd_valid;
  wire [        ADDR_WIDTH-1:0] rd_addr;
  reg  [            DATA_W-1:0] rd_data;
  reg                           rd_error;

  reg                           ctrl_enable_reg;
  reg  [             IRQ_W-1:0] irq_status_reg;
  reg  [             IRQ_W-1:0] irq_status_next;
  reg  [             IRQ_W-1:0] irq_enable_reg;
  reg                           error_refused_reg;
  reg                           error_lost_reg;
  reg  [        `HMD_RSN_W-1:0] error_reason_reg;
  reg  [        `HMD_RSN_W-1:0] push_reason_reg;
  reg                           push_seen_reg;
  reg                           push_busy_reg;
  reg  [         NUM_PORTS-1:0] win_close_reg;
  reg  [         NUM_PORTS-1:0] win_close_late_reg;

  // Staging registers
  reg  [         CONTROL_W-1:0] control_reg;
  reg  [          GROUPS_W-1:0] groups_reg;
  reg  [            MASK_W-1:0] mask_low_reg;
  reg  [            MASK_W-1:0] mask_high_reg;
  reg  [             MOD_W-1:0] modulation_reg;
  reg  [             REG_W-1:0] regularization_reg;
  reg  [          WEIGHT_W-1:0] jacobi_weight_reg;
  reg  [       LLR_SCALE_W-1:0] llr_scale_reg;
  reg  [            DATA_W-1:0] power_reg          [0:POWER_WORDS-1];

  wire [            DATA_W-1:0] control_merged;
  wire [            DATA_W-1:0] groups_merged;
  wire [            DATA_W-1:0] jacobi_merged;
  wire [            DATA_W-1:0] llr_scale_merged;
  wire [            DATA_W-1:0] power_merged;
  wire [        ADDR_WIDTH-1:0] wr_word;
  wire                          write_ctrl;
  wire                          write_irq_status;
  wire                          write_irq_enable;
  wire                          write_error;
  wire                          write_abort;
  wire                          write_win_close;
  wire                          write_cmp_pop;
  wire                          write_control;
  wire                          write_groups;
  wire                          write_mask_low;
  wire                          write_mask_high;
  wire                          write_modulation;
  wire                          write_reg_value;
  wire                          write_jacobi;
  wire                          write_llr_scale;
  wire                          write_power;

  wire [       `HMD_DESC_W-1:0] staged_desc;
  wire [DATA_W*POWER_WORDS-1:0] staged_power;
  wire [         TAG_WIDTH-1:0] staged_tag;

  wire                          push_write;
  wire                          push_start;
  wire                          push_done;
  wire [        `HMD_RSN_W-1:0] static_reason;
  wire [        `HMD_RSN_W-1:0] kbest_reason;
  reg  [        `HMD_RSN_W-1:0] push_reason;
  wire                          push_accept;
  wire                          push_refuse;
  reg                           tag_used;
  reg                           tag_window;

  wire [           LEVEL_W-1:0] queue_level;
  wire [             DEPTH-1:0] entry_valid;
  wire [             DEPTH-1:0] entry_dead;
  wire [   DEPTH*TAG_WIDTH-1:0] entry_tag;
  wire [             DEPTH-1:0] entry_dir;

  wire [         CMP_WIDTH-1:0] cmp_record;
  wire                          cmp_ready;
  wire                          cmp_head_valid;
  wire [         CMP_WIDTH-1:0] cmp_head_raw;
  wire [         CMP_WIDTH-1:0] cmp_head;
  wire                          cmp_pop;
  wire [           LEVEL_W-1:0] cmp_level;
  wire                          cmp_store;
  wire                          cmp_lost;
  wire                          cmp_error;

  wire [            DATA_W-1:0] config_value;
  wire [            DATA_W-1:0] status_value;
  wire [            DATA_W-1:0] window_value;

  genvar w;

  // Merge the enabled bytes of a write into a register value
  function [DATA_W-1:0] merge;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] new_value;
    input [STRB_W-1:0] strobe;
    integer b;
    begin
      merge = old_value;
      for (b = 0; b < STRB_W; b = b + 1) begin
        if (strobe[b]) begin
          merge[b*BYTE_W+:BYTE_W] = new_value[b*BYTE_W+:BYTE_W];
        end
      end
    end
  endfunction

  // Decide whether an address is in the register map
  function listed;
    input [ADDR_WIDTH-1:0] addr;
    begin
      case ({
        addr[ADDR_WIDTH-1:BYTE_ADDR_W], {BYTE_ADDR_W{1'b0}}
      })
        `HMD_R_ID, `HMD_R_CONFIG, `HMD_R_CTRL, `HMD_R_STATUS, `HMD_R_IRQ_STATUS,
        `HMD_R_IRQ_ENABLE, `HMD_R_ERROR, `HMD_R_PUSH, `HMD_R_QUEUE_LEVEL, `HMD_R_ABORT,
        `HMD_R_WIN_STATUS, `HMD_R_WIN_CLOSE, `HMD_R_CMP_LEVEL, `HMD_R_CMP_HEAD,
        `HMD_R_CMP_CYCLES, `HMD_R_CMP_SAT, `HMD_R_CMP_GROUPS, `HMD_R_CMP_ERRORS,
        `HMD_R_CMP_POP, `HMD_R_D_CONTROL, `HMD_R_D_GROUPS, `HMD_R_D_MASK_LO,
        `HMD_R_D_MASK_HI, `HMD_R_D_MOD, `HMD_R_D_REG, `HMD_R_D_JACOBI, `HMD_R_D_LLR_SCALE:
        listed = 1'b1;
        default: listed = (addr >= `HMD_R_D_POWER0) && (addr <= POWER_LAST + WORD_LAST_BYTE);
      endcase
    end
  endfunction

  // Bus slave
  hmd_axil #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .DATA_WIDTH(DATA_W)
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_wr_valid    (wr_valid),
      .m_wr_ready    (wr_ready),
      .m_wr_error    (wr_error),
      .m_wr_addr     (wr_addr),
      .m_wr_data     (wr_data),
      .m_wr_strb     (wr_strb),
      .m_rd_valid    (rd_valid),
      .m_rd_addr     (rd_addr),
      .m_rd_data     (rd_data),
      .m_rd_error    (rd_error)
  );

  // Write decode
  // A write is accepted at once, except a push, which waits for its decision
  // so that a read of PUSH after the response sees the outcome.
  assign wr_any = wr_strb != {STRB_W{1'b0}};
  assign push_write = wr_valid && ({wr_addr[ADDR_WIDTH-1:BYTE_ADDR_W], {BYTE_ADDR_W{1'b0}}} == `HMD_R_PUSH) && wr_any;
  assign push_start = push_write && !push_busy_reg;
  assign wr_ready = push_write ? push_done : 1'b1;
  assign wr_error = !listed(wr_addr);
  assign wr_fire = wr_valid && wr_ready;

  // Register write strobes
  assign wr_word = {wr_addr[ADDR_WIDTH-1:BYTE_ADDR_W], {BYTE_ADDR_W{1'b0}}};
  assign write_ctrl = wr_fire && (wr_word == `HMD_R_CTRL) && wr_strb[0];
  assign write_irq_status = wr_fire && (wr_word == `HMD_R_IRQ_STATUS) && wr_strb[0];
  assign write_irq_enable = wr_fire && (wr_word == `HMD_R_IRQ_ENABLE) && wr_strb[0];
  assign write_error = wr_fire && (wr_word == `HMD_R_ERROR) && wr_strb[1];
  assign write_abort = wr_fire && (wr_word == `HMD_R_ABORT) && wr_any;
  assign write_win_close = wr_fire && (wr_word == `HMD_R_WIN_CLOSE) && wr_any;
  assign write_cmp_pop = wr_fire && (wr_word == `HMD_R_CMP_POP) && wr_any;
  assign write_control = wr_fire && (wr_word == `HMD_R_D_CONTROL);
  assign write_groups = wr_fire && (wr_word == `HMD_R_D_GROUPS);
  assign write_mask_low = wr_fire && (wr_word == `HMD_R_D_MASK_LO);
  assign write_mask_high = wr_fire && (wr_word == `HMD_R_D_MASK_HI);
  assign write_modulation = wr_fire && (wr_word == `HMD_R_D_MOD);
  assign write_reg_value = wr_fire && (wr_word == `HMD_R_D_REG);
  assign write_jacobi = wr_fire && (wr_word == `HMD_R_D_JACOBI);
  assign write_llr_scale = wr_fire && (wr_word == `HMD_R_D_LLR_SCALE);
  assign write_power = wr_fire && (wr_addr >= `HMD_R_D_POWER0) && (wr_addr <= POWER_LAST + WORD_LAST_BYTE);

  // Staged descriptor
  generate
    for (w = 0; w < POWER_WORDS; w = w + 1) begin : g_power
      assign staged_power[w*DATA_W+:DATA_W] = power_reg[w];
    end
  endgenerate

  assign staged_tag = control_reg[TAG_WIDTH-1:0];
  assign staged_desc = {
    control_reg[CONTROL_KBEST_BIT],
    staged_power,
    llr_scale_reg,
    jacobi_weight_reg,
    regularization_reg,
    modulation_reg,
    mask_high_reg,
    mask_low_reg,
    groups_reg,
    control_reg[CONTROL_W-1:CONTROL_KBEST_BIT+1],
    control_reg[CONTROL_KBEST_BIT-1:0]
  };

  // Push checks on the staged fields
  hmd_push_check #(
      .NUM_ANT     (NUM_ANT),
      .NUM_LAYERS  (NUM_LAYERS),
      .JACOBI_BUILT(JACOBI_BUILT),
      .KBEST_BUILT (KBEST_BUILT)
  ) u_push_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (push_start),
      .desc       (staged_desc),
      .done       (push_done),
      .reason     (static_reason),
      .late_reason(kbest_reason)
  );

  // Push decision
  // The queue level, the contexts and the windows are taken as they stand at
  // the start of the deciding cycle.
  always @(*) begin : tag_compare
    integer i;
    tag_used   = 1'b0;
    tag_window = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (entry_valid[i] && (entry_tag[i*TAG_WIDTH+:TAG_WIDTH] == staged_tag)) begin
        tag_used = 1'b1;
      end
    end
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      if (ctx_valid[i] && (ctx_tag[i*TAG_WIDTH+:TAG_WIDTH] == staged_tag)) begin
        tag_used = 1'b1;
      end
    end
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (win_open[i] && (win_tag[i*TAG_WIDTH+:TAG_WIDTH] == staged_tag)) begin
        tag_window = 1'b1;
      end
    end

    if (queue_level == FULL_LEVEL) begin
      push_reason = `HMD_RSN_QUEUE_FULL;
    end else if (static_reason != `HMD_RSN_NONE) begin
      push_reason = static_reason;
    end else if (tag_used) begin
      push_reason = `HMD_RSN_TAG_USED;
    end else if (tag_window) begin
      push_reason = `HMD_RSN_TAG_WINDOW;
    end else if (kbest_reason != `HMD_RSN_NONE) begin
      push_reason = kbest_reason;
    end else begin
      push_reason = `HMD_RSN_NONE;
    end
  end

  assign push_accept = push_done && (push_reason == `HMD_RSN_NONE);
  assign push_refuse = push_done && (push_reason != `HMD_RSN_NONE);

  // Queue
  assign abort_valid = write_abort;
  assign abort_tag   = wr_data[TAG_WIDTH-1:0];

  hmd_queue u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push_accept),
      .push_desc  (staged_desc),
      .pop        (queue_pop),
      .abort_valid(abort_valid),
      .abort_tag  (abort_tag),
      .head_valid (queue_head_valid),
      .head_desc  (queue_head_desc),
      .head_dead  (queue_head_dead),
      .level      (queue_level),
      .entry_valid(entry_valid),
      .entry_dead (entry_dead),
      .entry_tag  (entry_tag),
      .entry_dir  (entry_dir)
  );

  assign queue_valid = entry_valid & ~entry_dead;
  assign queue_tag = entry_tag;
  assign queue_dir = entry_dir;

  // Completion records
  assign cmp_record = {
    cmp_stray,
    cmp_port_errors,
    cmp_groups,
    cmp_ns_groups,
    cmp_sat,
    cmp_cycles,
    cmp_dir,
    cmp_status,
    cmp_tag
  };
  assign cmp_pop = write_cmp_pop;

  hmd_fifo #(
      .DEPTH(`HMD_CMP_DEPTH),
      .WIDTH(CMP_WIDTH)
  ) u_cmp_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cmp_valid),
      .s_ready(cmp_ready),
      .s_data (cmp_record),
      .m_valid(cmp_head_valid),
      .m_ready(cmp_pop),
      .m_data (cmp_head_raw),
      .level  (cmp_level)
  );

  assign cmp_head  = cmp_head_valid ? cmp_head_raw : {CMP_WIDTH{1'b0}};
  assign cmp_store = cmp_valid && cmp_ready;
  assign cmp_lost  = cmp_valid && !cmp_ready;
  assign cmp_error = cmp_valid && (cmp_status != `HMD_ST_OK);

  // Interrupt causes
  // A cause raised in the cycle software clears it stays set.
  always @(*) begin
    irq_status_next = irq_status_reg;
    if (write_irq_status) begin
      irq_status_next = irq_status_next & ~wr_data[IRQ_W-1:0];
    end
    if (cmp_store) begin
      irq_status_next[`HMD_IRQ_DONE_BIT] = 1'b1;
    end
    if (push_refuse) begin
      irq_status_next[`HMD_IRQ_REFUSED_BIT] = 1'b1;
    end
    if (cmp_error) begin
      irq_status_next[`HMD_IRQ_ERROR_BIT] = 1'b1;
    end
    if (cmp_lost) begin
      irq_status_next[`HMD_IRQ_LOST_BIT] = 1'b1;
    end
  end

  // Control and status registers
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable_reg    <= 1'b0;
      irq_status_reg     <= {IRQ_W{1'b0}};
      irq_enable_reg     <= {IRQ_W{1'b0}};
      error_refused_reg  <= 1'b0;
      error_lost_reg     <= 1'b0;
      error_reason_reg   <= `HMD_RSN_NONE;
      push_reason_reg    <= `HMD_RSN_NONE;
      push_seen_reg      <= 1'b0;
      push_busy_reg      <= 1'b0;
      win_close_reg      <= {NUM_PORTS{1'b0}};
      win_close_late_reg <= {NUM_PORTS{1'b0}};
    end else begin
      irq_status_reg <= irq_status_next;

      if (write_ctrl) begin
        ctrl_enable_reg <= wr_data[0];
      end

      if (write_irq_enable) begin
        irq_enable_reg <= wr_data[IRQ_W-1:0];
      end

      // Clear the sticky errors
      if (write_error) begin
        if (wr_data[ERROR_REFUSED_BIT]) begin
          error_refused_reg <= 1'b0;
          error_reason_reg  <= `HMD_RSN_NONE;
        end
        if (wr_data[ERROR_LOST_BIT]) begin
          error_lost_reg <= 1'b0;
        end
      end

      // Record the outcome of a push
      if (push_start) begin
        push_busy_reg <= 1'b1;
      end else if (push_done) begin
        push_busy_reg <= 1'b0;
      end

      if (push_done) begin
        push_reason_reg <= push_reason;
        push_seen_reg   <= 1'b1;
      end

      if (push_refuse) begin
        error_refused_reg <= 1'b1;
        error_reason_reg  <= push_reason;
      end

      if (cmp_lost) begin
        error_lost_reg <= 1'b1;
      end

      // Delay the close by a second stage
      // The ports must keep their windows open through the third cycle
      // after the slave accepts the write, and one stage reaches them a
      // cycle before that.
      win_close_reg      <= write_win_close ? wr_data[NUM_PORTS-1:0] : {NUM_PORTS{1'b0}};
      win_close_late_reg <= win_close_reg;
    end
  end

  // Staging registers
  assign control_merged = merge({{(DATA_W - CONTROL_W) {1'b0}}, control_reg}, wr_data, wr_strb);
  assign groups_merged = merge({{(DATA_W - GROUPS_W) {1'b0}}, groups_reg}, wr_data, wr_strb);
  assign jacobi_merged = merge({{(DATA_W - WEIGHT_W) {1'b0}}, jacobi_weight_reg}, wr_data, wr_strb);
  assign llr_scale_merged = merge(
      {{(DATA_W - LLR_SCALE_W) {1'b0}}, llr_scale_reg}, wr_data, wr_strb
  );
  assign power_merged = merge(power_reg[wr_addr[BYTE_ADDR_W+:POWER_INDEX_W]], wr_data, wr_strb);

  always @(posedge clk) begin : staging
    integer i;
    if (!rst_n) begin
      control_reg        <= {CONTROL_W{1'b0}};
      groups_reg         <= {GROUPS_W{1'b0}};
      mask_low_reg       <= {MASK_W{1'b0}};
      mask_high_reg      <= {MASK_W{1'b0}};
      modulation_reg     <= {MOD_W{1'b0}};
      regularization_reg <= {REG_W{1'b0}};
      jacobi_weight_reg  <= {WEIGHT_W{1'b0}};
      llr_scale_reg      <= {LLR_SCALE_W{1'b0}};
      for (i = 0; i < POWER_WORDS; i = i + 1) begin
        power_reg[i] <= {DATA_W{1'b0}};
      end
    end else begin
      if (write_control) begin
        control_reg <= control_merged[CONTROL_W-1:0] & CONTROL_BITS;
      end
      if (write_groups) begin
        groups_reg <= groups_merged[GROUPS_W-1:0];
      end
      if (write_mask_low) begin
        mask_low_reg <= merge(mask_low_reg, wr_data, wr_strb);
      end
      if (write_mask_high) begin
        mask_high_reg <= merge(mask_high_reg, wr_data, wr_strb);
      end
      if (write_modulation) begin
        modulation_reg <= merge(modulation_reg, wr_data, wr_strb);
      end
      if (write_reg_value) begin
        regularization_reg <= merge(regularization_reg, wr_data, wr_strb);
      end
      if (write_jacobi) begin
        jacobi_weight_reg <= jacobi_merged[WEIGHT_W-1:0];
      end
      if (write_llr_scale) begin
        llr_scale_reg <= llr_scale_merged[LLR_SCALE_W-1:0];
      end
      if (write_power) begin
        power_reg[wr_addr[BYTE_ADDR_W+:POWER_INDEX_W]] <= power_merged;
      end
    end
  end

  // Read values
  // A closed window reads its tag as zero.
  reg [NUM_PORTS*TAG_WIDTH-1:0] window_tags;

  always @(*) begin : b_window_tags
    integer port;

    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      window_tags[port*TAG_WIDTH+:TAG_WIDTH] = win_open[port] ? win_tag[port*TAG_WIDTH+:TAG_WIDTH] :
          {TAG_WIDTH{1'b0}};
    end
  end

  assign config_value = {
    {CONFIG_TOP_W{1'b0}},
    (KBEST_BUILT != 0),
    (JACOBI_BUILT != 0),
    1'b1,
    1'b1,
    {CONFIG_RESERVED_W{1'b0}},
    FULL_LEVEL,
    NUM_LAYERS[COUNT_FIELD_W-1:0],
    NUM_ANT[COUNT_FIELD_W-1:0]
  };
  assign status_value = {
    {STATUS_TOP_W{1'b0}},
    ctx_valid,
    {STATUS_BANK_RESERVED_W{1'b0}},
    bank_busy,
    queue_level,
    {STATUS_LOW_RESERVED_W{1'b0}},
    (queue_level != {LEVEL_W{1'b0}}) || (ctx_valid != {NUM_CTX{1'b0}})
  };
  assign window_value = {{WINDOW_TOP_W{1'b0}}, win_open, window_tags};

  // Read mux
  always @(*) begin
    rd_error = !listed(rd_addr);
    rd_data  = {DATA_W{1'b0}};
    case ({
      rd_addr[ADDR_WIDTH-1:BYTE_ADDR_W], {BYTE_ADDR_W{1'b0}}
    })
      `HMD_R_ID: rd_data = `HMD_ID_VALUE;
      `HMD_R_CONFIG: rd_data = config_value;
      `HMD_R_CTRL: rd_data = {{(DATA_W - 1) {1'b0}}, ctrl_enable_reg};
      `HMD_R_STATUS: rd_data = status_value;
      `HMD_R_IRQ_STATUS: rd_data = {{(DATA_W - IRQ_W) {1'b0}}, irq_status_reg};
      `HMD_R_IRQ_ENABLE: rd_data = {{(DATA_W - IRQ_W) {1'b0}}, irq_enable_reg};
      `HMD_R_ERROR: begin
        rd_data = {
          {(DATA_W - ERROR_LOST_BIT - 1) {1'b0}},
          error_lost_reg,
          error_refused_reg,
          {ERROR_RESERVED_W{1'b0}},
          error_reason_reg
        };
      end
      `HMD_R_PUSH: begin
        rd_data = {
          {(DATA_W - PUSH_SEEN_BIT - 1) {1'b0}},
          push_seen_reg,
          {ERROR_RESERVED_W{1'b0}},
          push_reason_reg
        };
      end
      `HMD_R_QUEUE_LEVEL: rd_data = {{(DATA_W - LEVEL_W) {1'b0}}, queue_level};
      `HMD_R_WIN_STATUS: rd_data = window_value;
      `HMD_R_CMP_LEVEL: rd_data = {{(DATA_W - LEVEL_W) {1'b0}}, cmp_level};
      `HMD_R_CMP_HEAD: begin
        rd_data = {
          cmp_head_valid,
          {HEAD_RESERVED_W{1'b0}},
          cmp_head[CMP_DIR_BIT],
          cmp_head[CMP_STATUS_LSB+:STATUS_W],
          cmp_head[CMP_TAG_LSB+:TAG_WIDTH]
        };
      end
      `HMD_R_CMP_CYCLES: rd_data = cmp_head[CMP_CYCLES_LSB+:WIDE_W];
      `HMD_R_CMP_SAT: rd_data = cmp_head[CMP_SAT_LSB+:WIDE_W];
      `HMD_R_CMP_GROUPS:
      rd_data = {cmp_head[CMP_GROUPS_LSB+:NARROW_W], cmp_head[CMP_NS_LSB+:NARROW_W]};
      `HMD_R_CMP_ERRORS:
      rd_data = {cmp_head[CMP_STRAY_LSB+:NARROW_W], cmp_head[CMP_ERRORS_LSB+:NARROW_W]};
      `HMD_R_D_CONTROL: rd_data = {{(DATA_W - CONTROL_W) {1'b0}}, control_reg};
      `HMD_R_D_GROUPS: rd_data = {{(DATA_W - GROUPS_W) {1'b0}}, groups_reg};
      `HMD_R_D_MASK_LO: rd_data = mask_low_reg;
      `HMD_R_D_MASK_HI: rd_data = mask_high_reg;
      `HMD_R_D_MOD: rd_data = modulation_reg;
      `HMD_R_D_REG: rd_data = regularization_reg;
      `HMD_R_D_JACOBI: rd_data = {{(DATA_W - WEIGHT_W) {1'b0}}, jacobi_weight_reg};
      `HMD_R_D_LLR_SCALE: rd_data = {{(DATA_W - LLR_SCALE_W) {1'b0}}, llr_scale_reg};
      default: begin
        if (!rd_error && (rd_addr >= `HMD_R_D_POWER0)) begin
          rd_data = power_reg[rd_addr[BYTE_ADDR_W+:POWER_INDEX_W]];
        end
      end
    endcase
  end

  assign irq         = rst_n && ((irq_status_reg & irq_enable_reg) != {IRQ_W{1'b0}});
  assign ctrl_enable = ctrl_enable_reg;
  assign win_close   = win_close_late_reg;

  // Unused inputs
  wire unused_read;
  assign unused_read = ^{
    rd_valid,
    control_merged[DATA_W-1:CONTROL_W],
    groups_merged[DATA_W-1:GROUPS_W],
    jacobi_merged[DATA_W-1:WEIGHT_W],
    llr_scale_merged[DATA_W-1:LLR_SCALE_W]
  };

endmodule
