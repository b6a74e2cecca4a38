// Input port cover points

`include "hmd_defs.vh"

module hmd_ingest_port_cov #(
    parameter logic [1:0] PORT = `HMD_PORT_CE
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     front_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                   `HMD_UIN_W-1:0] front_tuser,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     job_valid,
    input logic [                   `HMD_CTX_W-1:0] job_ctx,
    input logic [                 `HMD_NUM_CTX-1:0] kill,
    input logic [    `HMD_NUM_CTX*`HMD_U_TAG_W-1:0] ctx_tag,
    input logic                                     win_open,
    input logic [                 `HMD_U_TAG_W-1:0] win_tag,
    input logic                                     win_close
);

  localparam int TAG_W = `HMD_U_TAG_W;

  logic                    job_valid_old_reg;
  logic [`HMD_NUM_CTX-1:0] kill_old_reg;
  logic [       TAG_W-1:0] front_tag;
  logic [       TAG_W-1:0] head_tag;
  logic                    head_beat;
  logic                    close_meets_beat;
  logic                    abort_meets_beat;
  logic                    admit_meets_beat;

  always_ff @(posedge clk) begin
    job_valid_old_reg <= job_valid;
    kill_old_reg      <= kill;
  end

  // Events at the beat at the front of the port
  assign front_tag = front_tuser[`HMD_U_TAG_LSB+:TAG_W];
  assign head_tag  = ctx_tag[job_ctx*TAG_W+:TAG_W];
  assign head_beat = front_valid && job_valid && front_tag == head_tag;

  assign close_meets_beat = win_close && win_open && front_valid && front_tag == win_tag;
  assign abort_meets_beat = head_beat && kill[job_ctx] && !kill_old_reg[job_ctx];
  assign admit_meets_beat = head_beat && !job_valid_old_reg;

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // A window close, an abort and an admission each meeting a waiting beat
  generate
    if (PORT == `HMD_PORT_CE) begin : g_ce
      c_ce_close_meets_beat :
      cover property (close_meets_beat);

      c_ce_abort_meets_beat :
      cover property (abort_meets_beat);

      c_ce_admit_meets_beat :
      cover property (admit_meets_beat);
    end else if (PORT == `HMD_PORT_RX) begin : g_rx
      c_rx_close_meets_beat :
      cover property (close_meets_beat);

      c_rx_abort_meets_beat :
      cover property (abort_meets_beat);

      c_rx_admit_meets_beat :
      cover property (admit_meets_beat);
    end else begin : g_sym
      c_sym_close_meets_beat :
      cover property (close_meets_beat);

      c_sym_abort_meets_beat :
      cover property (abort_meets_beat);

      c_sym_admit_meets_beat :
      cover property (admit_meets_beat);
    end
  endgenerate

endmodule

bind hmd_ingest_port hmd_ingest_port_cov #(
    .PORT(PORT)
) u_port_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .front_valid(s_tvalid),
    .front_tuser(s_tuser),
    .job_valid  (job_valid),
    .job_ctx    (job_ctx),
    .kill       (kill),
    .ctx_tag    (ctx_tag),
    .win_open   (win_open),
    .win_tag    (win_tag),
    .win_close  (win_close)
);
