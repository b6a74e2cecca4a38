// Apply array idle monitor

`include "hmd_defs.vh"

module hmd_apply_mon (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  array_issue,
    input logic                  app_take,
    input logic [`HMD_REC_W-1:0] app_rec
);

  import "DPI-C" function void hmd_apply_mon_group(
    input int     tag,
    input int     ctx,
    input int     group,
    input int     layers,
    input int     blocks,
    input int     gsize,
    input int     modulation,
    input int     flags,
    input longint issues,
    input longint first_issue,
    input longint last_issue,
    input longint taken
  );

  logic [          63:0] cycle_reg;
  logic                  open_reg;
  logic [`HMD_REC_W-1:0] rec_reg;
  logic [          63:0] issues_reg;
  logic [          63:0] first_reg;
  logic [          63:0] last_reg;
  logic [          63:0] taken_reg;
  logic [          63:0] issues_now;
  logic [          63:0] first_now;
  logic [          63:0] last_now;
  logic [           6:0] flags;
  logic                  unused_jacobi_fields;

  assign unused_jacobi_fields = ^rec_reg[`HMD_REC_W-1:`HMD_R_ITER_LSB];

  // Count cycles from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg <= '0;
    end else begin
      cycle_reg <= cycle_reg + 64'd1;
    end
  end

  // Count this cycle's issue with the open group. The first beat of a group
  // can enter the array in the cycle its record is taken, so an issue in the
  // cycle of a take belongs to the new group.
  assign issues_now = issues_reg + {63'd0, array_issue};
  assign first_now  = array_issue && issues_reg == '0 ? cycle_reg : first_reg;
  assign last_now   = array_issue ? cycle_reg : last_reg;
  assign flags = {
    rec_reg[`HMD_R_KBEST_BIT],
    rec_reg[`HMD_R_NS_BIT],
    rec_reg[`HMD_R_OUTSEL_BIT],
    rec_reg[`HMD_R_MODE_BIT],
    rec_reg[`HMD_R_DIR_BIT],
    rec_reg[`HMD_R_LAST_BIT],
    rec_reg[`HMD_R_FIRST_BIT]
  };

  // Report the open group when apply takes the next W slot record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg   <= 1'b0;
      rec_reg    <= '0;
      issues_reg <= '0;
      first_reg  <= '0;
      last_reg   <= '0;
      taken_reg  <= '0;
    end else if (app_take) begin
      if (open_reg) begin
        hmd_apply_mon_group(
            int'(rec_reg[`HMD_R_TAG_LSB+:8]), int'(rec_reg[`HMD_R_CTX_LSB+:2]),
            int'(rec_reg[`HMD_R_GROUP_LSB+:10]), int'(rec_reg[`HMD_R_LAYERS_LSB+:5]),
            int'(rec_reg[`HMD_R_BLOCKS_LSB+:4]), int'(rec_reg[`HMD_R_GSIZE_LSB+:2]),
            int'(rec_reg[`HMD_R_MOD_LSB+:32]), int'(flags), longint'(issues_reg), longint'(first_reg),
            longint'(last_reg), longint'(taken_reg));
      end
      open_reg   <= 1'b1;
      rec_reg    <= app_rec;
      issues_reg <= {63'd0, array_issue};
      first_reg  <= array_issue ? cycle_reg : '0;
      last_reg   <= array_issue ? cycle_reg : '0;
      taken_reg  <= cycle_reg;
    end else begin
      issues_reg <= issues_now;
      first_reg  <= first_now;
      last_reg   <= last_now;
    end
  end

endmodule

bind hmd_apply hmd_apply_mon u_apply_mon (
    .clk        (clk),
    .rst_n      (rst_n),
    .array_issue(array_issue),
    .app_take   (take),
    .app_rec    (app_rec)
);
