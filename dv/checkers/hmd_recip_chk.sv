// Reciprocal unit checker

module hmd_recip_chk #(
    parameter int LATENCY = 9
) (
    input logic        clk,
    input logic        rst_n,
    input logic        chol_req_valid,
    input logic        chol_req_ready,
    input logic [31:0] chol_req_value,
    input logic [ 7:0] chol_req_tag,
    input logic        demap_req_valid,
    input logic        demap_req_ready,
    input logic [31:0] demap_req_value,
    input logic [ 7:0] demap_req_tag,
    input logic        chol_rsp_valid,
    input logic        demap_rsp_valid,
    input logic [ 7:0] rsp_tag,
    input logic [ 4:0] rsp_exp,
    input logic [23:0] rsp_recip,
    input logic [23:0] rsp_isqrt,
    input logic        rsp_zero
);

  // Arbitration
  // A demap request taken in a cycle with a Cholesky request waits, and goes
  // into the pipeline in the first cycle without one. Its ready is low
  // exactly while it waits.
  logic       demap_waiting;
  logic [7:0] demap_waiting_tag;
  logic       demap_accept;
  logic       demap_issue;

  assign demap_accept = demap_req_valid && demap_req_ready;
  assign demap_issue  = !chol_req_valid && (demap_waiting || demap_accept);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      demap_waiting <= 1'b0;
    end else begin
      demap_waiting <= chol_req_valid && (demap_waiting || demap_accept);
    end
  end

  always_ff @(posedge clk) begin
    if (demap_accept) begin
      demap_waiting_tag <= demap_req_tag;
    end
  end

  a_chol_ready :
  assert property (@(posedge clk) disable iff (!rst_n) chol_req_ready);

  a_demap_ready :
  assert property (@(posedge clk) disable iff (!rst_n) demap_req_ready == !demap_waiting);

  // Fixed latency, tag returned
  // The requests that enter the pipeline are delayed by LATENCY here and must
  // meet their responses exactly.
  logic [LATENCY-1:0] chol_pipe;
  logic [LATENCY-1:0] demap_pipe;
  logic [        7:0] tag_pipe   [LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chol_pipe  <= '0;
      demap_pipe <= '0;
    end else begin
      chol_pipe  <= {chol_pipe[LATENCY-2:0], chol_req_valid};
      demap_pipe <= {demap_pipe[LATENCY-2:0], demap_issue};
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[0] <= chol_req_valid ? chol_req_tag : demap_waiting ? demap_waiting_tag : demap_req_tag;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_pipe[stage] <= tag_pipe[stage-1];
    end
  end

  a_chol_response :
  assert property (@(posedge clk) disable iff (!rst_n) chol_rsp_valid == chol_pipe[LATENCY-1]);

  a_demap_response :
  assert property (@(posedge clk) disable iff (!rst_n) demap_rsp_valid == demap_pipe[LATENCY-1]);

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      chol_rsp_valid || demap_rsp_valid |-> rsp_tag == tag_pipe[LATENCY-1]);

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(chol_rsp_valid && demap_rsp_valid));

  // Results
  a_exp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      chol_rsp_valid || demap_rsp_valid |-> rsp_exp <= 5'd16);

  a_zero_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chol_rsp_valid || demap_rsp_valid) && rsp_zero
      |-> rsp_exp == '0 && rsp_recip == '1 && rsp_isqrt == '1);

  logic unused_values;
  assign unused_values = ^{chol_req_value, demap_req_value};

endmodule

bind hmd_recip hmd_recip_chk #(.LATENCY(LATENCY)) u_recip_chk (.*);
