// Job descriptor queue

`include "hmd_defs.vh"

module hmd_queue (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     push,
    input  wire [                  `HMD_DESC_W-1:0] push_desc,
    input  wire                                     pop,
    input  wire                                     abort_valid,
    input  wire [                 `HMD_D_TAG_W-1:0] abort_tag,
    output wire                                     head_valid,
    output wire [                  `HMD_DESC_W-1:0] head_desc,
    output wire                                     head_dead,
    output wire [                              3:0] level,
    output wire [             `HMD_QUEUE_DEPTH-1:0] entry_valid,
    output wire [             `HMD_QUEUE_DEPTH-1:0] entry_dead,
    output wire [`HMD_QUEUE_DEPTH*`HMD_D_TAG_W-1:0] entry_tag,
    output wire [             `HMD_QUEUE_DEPTH-1:0] entry_dir
);

  localparam DEPTH = `HMD_QUEUE_DEPTH;
  localparam PTR_WIDTH = 3;
  localparam TAG_WIDTH = `HMD_D_TAG_W;
  localparam [3:0] FULL_LEVEL = DEPTH;

  reg     [`HMD_DESC_W-1:0] desc_reg      [0:DEPTH-1];
  reg     [      DEPTH-1:0] valid_reg;
  reg     [      DEPTH-1:0] valid_next;
  reg     [      DEPTH-1:0] dead_reg;
  reg     [      DEPTH-1:0] dead_next;
  reg     [  PTR_WIDTH-1:0] write_ptr_reg;
  reg     [  PTR_WIDTH-1:0] read_ptr_reg;
  reg     [            3:0] level_reg;

  wire                      push_fire;
  wire                      pop_fire;

  integer                   i;

  genvar e;

  // A push into a full queue or a pop of an empty one is refused here as
  // well as by the callers.
  assign push_fire = push && (level_reg != FULL_LEVEL);
  assign pop_fire  = pop && valid_reg[read_ptr_reg];

  // Entry flags
  // An abort marks every live entry whose tag matches. Tags are unique among
  // queued jobs, so at most one entry is marked.
  always @(*) begin
    valid_next = valid_reg;
    dead_next  = dead_reg;

    for (i = 0; i < DEPTH; i = i + 1) begin
      if (abort_valid && valid_reg[i] &&
          (desc_reg[i][`HMD_D_TAG_LSB+:TAG_WIDTH] == abort_tag)) begin
        dead_next[i] = 1'b1;
      end
    end

    if (pop_fire) begin
      valid_next[read_ptr_reg] = 1'b0;
      dead_next[read_ptr_reg]  = 1'b0;
    end

    if (push_fire) begin
      valid_next[write_ptr_reg] = 1'b1;
      dead_next[write_ptr_reg]  = 1'b0;
    end
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= {DEPTH{1'b0}};
      dead_reg      <= {DEPTH{1'b0}};
      write_ptr_reg <= {PTR_WIDTH{1'b0}};
      read_ptr_reg  <= {PTR_WIDTH{1'b0}};
      level_reg     <= 4'd0;
    end else begin
      valid_reg <= valid_next;
      dead_reg  <= dead_next;

      if (push_fire) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end

      if (pop_fire) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end

      if (push_fire && !pop_fire) begin
        level_reg <= level_reg + 1'b1;
      end else if (pop_fire && !push_fire) begin
        level_reg <= level_reg - 1'b1;
      end
    end
  end

  // Descriptor storage
  always @(posedge clk) begin
    if (push_fire) begin
      desc_reg[write_ptr_reg] <= push_desc;
    end
  end

  // Entry views
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      assign entry_tag[e*TAG_WIDTH+:TAG_WIDTH] = desc_reg[e][`HMD_D_TAG_LSB+:TAG_WIDTH];
      assign entry_dir[e]                      = desc_reg[e][`HMD_D_DIR_BIT];
    end
  endgenerate

  assign entry_valid = valid_reg;
  assign entry_dead  = dead_reg;
  assign head_valid  = valid_reg[read_ptr_reg];
  assign head_desc   = desc_reg[read_ptr_reg];
  assign head_dead   = dead_reg[read_ptr_reg];
  assign level       = level_reg;

endmodule
