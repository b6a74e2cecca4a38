// Job statistics

`include "hmd_defs.vh"

module hmd_stats (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         admit_valid,
    input  wire [       `HMD_CTX_W-1:0] admit_ctx,
    input  wire                         sat_valid,
    input  wire [       `HMD_CTX_W-1:0] sat_ctx,
    input  wire [  `HMD_BEAT_SAT_W-1:0] sat_count,
    input  wire                         ns_group,
    input  wire [       `HMD_CTX_W-1:0] ns_ctx,
    input  wire                         group_out,
    input  wire [       `HMD_CTX_W-1:0] group_out_ctx,
    input  wire                         ce_err_valid,
    input  wire [       `HMD_CTX_W-1:0] ce_err_ctx,
    input  wire                         rx_err_valid,
    input  wire [       `HMD_CTX_W-1:0] rx_err_ctx,
    input  wire                         sym_err_valid,
    input  wire [       `HMD_CTX_W-1:0] sym_err_ctx,
    input  wire                         ce_stray,
    input  wire [       `HMD_CTX_W-1:0] ce_stray_ctx,
    input  wire                         ce_stray_ctx_valid,
    input  wire                         rx_stray,
    input  wire [       `HMD_CTX_W-1:0] rx_stray_ctx,
    input  wire                         rx_stray_ctx_valid,
    input  wire                         sym_stray,
    input  wire [       `HMD_CTX_W-1:0] sym_stray_ctx,
    input  wire                         sym_stray_ctx_valid,
    input  wire                         eoj_sent,
    input  wire [       `HMD_CTX_W-1:0] eoj_ctx,
    input  wire [   `HMD_NUM_CTX*8-1:0] ctx_tag,
    input  wire [   `HMD_NUM_CTX*4-1:0] ctx_status,
    input  wire [     `HMD_NUM_CTX-1:0] ctx_dir,
    output wire                         cmp_valid,
    output wire [     `HMD_U_TAG_W-1:0] cmp_tag,
    output wire [  `HMD_U_STATUS_W-1:0] cmp_status,
    output wire                         cmp_dir,
    output wire [  `HMD_CMP_WIDE_W-1:0] cmp_cycles,
    output wire [  `HMD_CMP_WIDE_W-1:0] cmp_sat,
    output wire [`HMD_CMP_NARROW_W-1:0] cmp_ns_groups,
    output wire [`HMD_CMP_NARROW_W-1:0] cmp_groups,
    output wire [`HMD_CMP_NARROW_W-1:0] cmp_port_errors,
    output wire [`HMD_CMP_NARROW_W-1:0] cmp_stray
);

  localparam NUM_CTX = `HMD_NUM_CTX;
  localparam CTX_WIDTH = `HMD_CTX_W;
  localparam NUM_PORTS = `HMD_NUM_PORTS;
  localparam WIDE = `HMD_CMP_WIDE_W;
  localparam NARROW = `HMD_CMP_NARROW_W;
  localparam SAT_W = `HMD_BEAT_SAT_W;
  localparam TAG_W = `HMD_U_TAG_W;
  localparam STATUS_W = `HMD_U_STATUS_W;
  localparam EVENT_W = 2;
  localparam [SAT_W-1:0] WIDE_ONE = 1;
  localparam [EVENT_W-1:0] EVENT_ONE = 1;

  // Registered events
  reg                           sat_valid_reg;
  reg [          CTX_WIDTH-1:0] sat_ctx_reg;
  reg [              SAT_W-1:0] sat_count_reg;
  reg                           ns_valid_reg;
  reg [          CTX_WIDTH-1:0] ns_ctx_reg;
  reg                           group_valid_reg;
  reg [          CTX_WIDTH-1:0] group_ctx_reg;
  reg [          NUM_PORTS-1:0] err_valid_reg;
  reg [NUM_PORTS*CTX_WIDTH-1:0] err_ctx_reg;
  reg [          NUM_PORTS-1:0] stray_valid_reg;
  reg [NUM_PORTS*CTX_WIDTH-1:0] stray_ctx_reg;

  // Counters
  reg [            NUM_CTX-1:0] running_reg;
  reg [       NUM_CTX*WIDE-1:0] cycles_reg;
  reg [       NUM_CTX*WIDE-1:0] sat_reg;
  reg [     NUM_CTX*NARROW-1:0] ns_reg;
  reg [     NUM_CTX*NARROW-1:0] groups_reg;
  reg [     NUM_CTX*NARROW-1:0] errors_reg;
  reg [     NUM_CTX*NARROW-1:0] stray_reg;

  // Record pipeline
  reg                           eoj1_valid_reg;
  reg [          CTX_WIDTH-1:0] eoj1_ctx_reg;
  reg [              TAG_W-1:0] eoj1_tag_reg;
  reg [           STATUS_W-1:0] eoj1_status_reg;
  reg                           eoj1_dir_reg;
  reg                           eoj2_valid_reg;
  reg [          CTX_WIDTH-1:0] eoj2_ctx_reg;
  reg [              TAG_W-1:0] eoj2_tag_reg;
  reg [           STATUS_W-1:0] eoj2_status_reg;
  reg                           eoj2_dir_reg;

  reg [    NUM_CTX*EVENT_W-1:0] err_events;
  reg [    NUM_CTX*EVENT_W-1:0] stray_events;


  // Add with saturation at full scale
  function [WIDE-1:0] add_wide;
    input [WIDE-1:0] value;
    input [SAT_W-1:0] step;
    reg [WIDE:0] sum;
    begin
      sum      = {1'b0, value} + {{(WIDE + 1 - SAT_W) {1'b0}}, step};
      add_wide = sum[WIDE] ? {WIDE{1'b1}} : sum[WIDE-1:0];
    end
  endfunction

  function [NARROW-1:0] add_narrow;
    input [NARROW-1:0] value;
    input [EVENT_W-1:0] step;
    reg [NARROW:0] sum;
    begin
      sum        = {1'b0, value} + {{(NARROW + 1 - EVENT_W) {1'b0}}, step};
      add_narrow = sum[NARROW] ? {NARROW{1'b1}} : sum[NARROW-1:0];
    end
  endfunction

  // Event registers
  always @(posedge clk) begin
    if (!rst_n) begin
      sat_valid_reg   <= 1'b0;
      ns_valid_reg    <= 1'b0;
      group_valid_reg <= 1'b0;
      err_valid_reg   <= {NUM_PORTS{1'b0}};
      stray_valid_reg <= {NUM_PORTS{1'b0}};
    end else begin
      sat_valid_reg <= sat_valid;
      ns_valid_reg <= ns_group;
      group_valid_reg <= group_out;
      err_valid_reg <= {sym_err_valid, rx_err_valid, ce_err_valid};
      stray_valid_reg <= {
        sym_stray && sym_stray_ctx_valid,
        rx_stray && rx_stray_ctx_valid,
        ce_stray && ce_stray_ctx_valid
      };
    end
  end

  always @(posedge clk) begin
    sat_ctx_reg   <= sat_ctx;
    sat_count_reg <= sat_count;
    ns_ctx_reg    <= ns_ctx;
    group_ctx_reg <= group_out_ctx;
    err_ctx_reg   <= {sym_err_ctx, rx_err_ctx, ce_err_ctx};
    stray_ctx_reg <= {sym_stray_ctx, rx_stray_ctx, ce_stray_ctx};
  end

  // Count the port events of each context
  always @(*) begin : port_events
    integer c;
    integer p;
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      err_events[c*EVENT_W+:EVENT_W]   = {EVENT_W{1'b0}};
      stray_events[c*EVENT_W+:EVENT_W] = {EVENT_W{1'b0}};
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (err_valid_reg[p] && (err_ctx_reg[p*CTX_WIDTH+:CTX_WIDTH] == c[CTX_WIDTH-1:0])) begin
          err_events[c*EVENT_W+:EVENT_W] = err_events[c*EVENT_W+:EVENT_W] + EVENT_ONE;
        end
        if (stray_valid_reg[p] && (stray_ctx_reg[p*CTX_WIDTH+:CTX_WIDTH] == c[CTX_WIDTH-1:0])) begin
          stray_events[c*EVENT_W+:EVENT_W] = stray_events[c*EVENT_W+:EVENT_W] + EVENT_ONE;
        end
      end
    end
  end

  // Counters
  // The cycle count runs from the admission cycle to the cycle the
  // end-of-job beat is accepted, and the other counters take events one
  // cycle late, so the record is read two cycles after that beat.
  always @(posedge clk) begin : counters
    integer c;
    if (!rst_n) begin
      running_reg <= {NUM_CTX{1'b0}};
      cycles_reg  <= {NUM_CTX * WIDE{1'b0}};
      sat_reg     <= {NUM_CTX * WIDE{1'b0}};
      ns_reg      <= {NUM_CTX * NARROW{1'b0}};
      groups_reg  <= {NUM_CTX * NARROW{1'b0}};
      errors_reg  <= {NUM_CTX * NARROW{1'b0}};
      stray_reg   <= {NUM_CTX * NARROW{1'b0}};
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (admit_valid && (admit_ctx == c[CTX_WIDTH-1:0])) begin
          // Start a new job
          running_reg[c]               <= 1'b1;
          cycles_reg[c*WIDE+:WIDE]     <= {WIDE{1'b0}};
          sat_reg[c*WIDE+:WIDE]        <= {WIDE{1'b0}};
          ns_reg[c*NARROW+:NARROW]     <= {NARROW{1'b0}};
          groups_reg[c*NARROW+:NARROW] <= {NARROW{1'b0}};
          errors_reg[c*NARROW+:NARROW] <= {NARROW{1'b0}};
          stray_reg[c*NARROW+:NARROW]  <= {NARROW{1'b0}};
        end else begin
          // Count this cycle and the events of the last one
          if (running_reg[c]) begin
            cycles_reg[c*WIDE+:WIDE] <= add_wide(cycles_reg[c*WIDE+:WIDE], WIDE_ONE);
          end
          if (eoj_sent && (eoj_ctx == c[CTX_WIDTH-1:0])) begin
            running_reg[c] <= 1'b0;
          end
          if (sat_valid_reg && (sat_ctx_reg == c[CTX_WIDTH-1:0])) begin
            sat_reg[c*WIDE+:WIDE] <= add_wide(sat_reg[c*WIDE+:WIDE], sat_count_reg);
          end
          if (ns_valid_reg && (ns_ctx_reg == c[CTX_WIDTH-1:0])) begin
            ns_reg[c*NARROW+:NARROW] <= add_narrow(ns_reg[c*NARROW+:NARROW], EVENT_ONE);
          end
          if (group_valid_reg && (group_ctx_reg == c[CTX_WIDTH-1:0])) begin
            groups_reg[c*NARROW+:NARROW] <= add_narrow(groups_reg[c*NARROW+:NARROW], EVENT_ONE);
          end
          errors_reg[c*NARROW+:NARROW] <= add_narrow(
              errors_reg[c*NARROW+:NARROW], err_events[c*EVENT_W+:EVENT_W]
          );
          stray_reg[c*NARROW+:NARROW] <= add_narrow(
              stray_reg[c*NARROW+:NARROW], stray_events[c*EVENT_W+:EVENT_W]
          );
        end
      end
    end
  end

  // Record pipeline
  // The tag, status and direction are taken in the cycle of the end-of-job
  // beat, while the context is certain to still hold the job.
  always @(posedge clk) begin
    if (!rst_n) begin
      eoj1_valid_reg <= 1'b0;
      eoj2_valid_reg <= 1'b0;
    end else begin
      eoj1_valid_reg <= eoj_sent;
      eoj2_valid_reg <= eoj1_valid_reg;
    end
  end

  always @(posedge clk) begin
    eoj1_ctx_reg    <= eoj_ctx;
    eoj1_tag_reg    <= ctx_tag[eoj_ctx*8+:8];
    eoj1_status_reg <= ctx_status[eoj_ctx*4+:4];
    eoj1_dir_reg    <= ctx_dir[eoj_ctx];
    eoj2_ctx_reg    <= eoj1_ctx_reg;
    eoj2_tag_reg    <= eoj1_tag_reg;
    eoj2_status_reg <= eoj1_status_reg;
    eoj2_dir_reg    <= eoj1_dir_reg;
  end

  assign cmp_valid       = eoj2_valid_reg;
  assign cmp_tag         = eoj2_tag_reg;
  assign cmp_status      = eoj2_status_reg;
  assign cmp_dir         = eoj2_dir_reg;
  assign cmp_cycles      = cycles_reg[eoj2_ctx_reg*WIDE+:WIDE];
  assign cmp_sat         = sat_reg[eoj2_ctx_reg*WIDE+:WIDE];
  assign cmp_ns_groups   = ns_reg[eoj2_ctx_reg*NARROW+:NARROW];
  assign cmp_groups      = groups_reg[eoj2_ctx_reg*NARROW+:NARROW];
  assign cmp_port_errors = errors_reg[eoj2_ctx_reg*NARROW+:NARROW];
  assign cmp_stray       = stray_reg[eoj2_ctx_reg*NARROW+:NARROW];

endmodule
