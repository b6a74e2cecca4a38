// Register file cover points

`include "hmd_defs.vh"

module hmd_regs_cov (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_refuse,
    input logic [`HMD_RSN_W-1:0] push_reason,
    input logic [           3:0] queue_level,
    input logic [           3:0] irq_status_reg,
    input logic                  irq
);

  logic [3:0] irq_status_old_reg;
  logic [3:0] irq_raised;

  always_ff @(posedge clk) begin
    irq_status_old_reg <= irq_status_reg;
  end

  assign irq_raised = irq_status_reg & ~irq_status_old_reg;

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Every refusal reason
  c_refuse_queue_full :
  cover property (push_refuse && push_reason == `HMD_RSN_QUEUE_FULL);

  c_refuse_range :
  cover property (push_refuse && push_reason == `HMD_RSN_RANGE);

  c_refuse_dl_jacobi :
  cover property (push_refuse && push_reason == `HMD_RSN_DL_JACOBI);

  c_refuse_not_built :
  cover property (push_refuse && push_reason == `HMD_RSN_NOT_BUILT);

  c_refuse_few_ant :
  cover property (push_refuse && push_reason == `HMD_RSN_FEW_ANT);

  c_refuse_layers :
  cover property (push_refuse && push_reason == `HMD_RSN_LAYERS);

  c_refuse_power :
  cover property (push_refuse && push_reason == `HMD_RSN_POWER);

  c_refuse_tag_used :
  cover property (push_refuse && push_reason == `HMD_RSN_TAG_USED);

  c_refuse_tag_window :
  cover property (push_refuse && push_reason == `HMD_RSN_TAG_WINDOW);

  // Every interrupt cause, raised and seen on irq
  c_irq_done :
  cover property (irq_raised[`HMD_IRQ_DONE_BIT] ##1 irq);

  c_irq_refused :
  cover property (irq_raised[`HMD_IRQ_REFUSED_BIT] ##1 irq);

  c_irq_job_error :
  cover property (irq_raised[`HMD_IRQ_ERROR_BIT] ##1 irq);

  c_irq_lost :
  cover property (irq_raised[`HMD_IRQ_LOST_BIT] ##1 irq);

  // A full queue
  c_queue_full :
  cover property (queue_level == 4'(`HMD_QUEUE_DEPTH));

endmodule

bind hmd_regs hmd_regs_cov u_regs_cov (.*);
