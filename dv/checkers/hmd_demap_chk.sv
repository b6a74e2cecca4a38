// Demapper checker

module hmd_demap_chk #(
    parameter int SIDE_STAGES = 12
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            3:0] kill,
    input logic                   demap_req_valid,
    input logic                   demap_req_ready,
    input logic [           31:0] demap_req_value,
    input logic [            7:0] demap_req_tag,
    input logic                   demap_rsp_valid,
    input logic                   prm_we,
    input logic                   prm_done,
    input logic                   s_xa_valid,
    input logic                   s_grp_load,
    input logic                   s_grp_entry,
    input logic                   issue_valid_reg,
    input logic                   issue_last,
    input logic                   hold_entry,
    input logic [SIDE_STAGES-1:0] valid_pipe_reg,
    input logic [SIDE_STAGES-1:0] entry_pipe_reg,
    input logic                   valid_pack_reg,
    input logic                   entry_pack_reg,
    input logic                   complete,
    input logic                   two,
    input logic                   pending_valid_reg,
    input logic                   group_live,
    input logic                   group_last,
    input logic [            1:0] group_ctx,
    input logic [            4:0] layers_in,
    input logic [            4:0] layers_out,
    input logic                   request_push,
    input logic                   request_room,
    input logic [            7:0] rsp_tag,
    input logic                   noise_rsp_valid,
    input logic [            7:0] noise_tag
);

  // Reciprocal requests are held until taken
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      demap_req_valid && !demap_req_ready |=> demap_req_valid && $stable(
      demap_req_value
  ) && $stable(
      demap_req_tag
  ));

  // Results only come back for the group in progress
  a_response_live :
  assert property (@(posedge clk) disable iff (!rst_n) demap_rsp_valid |-> group_live);

  // Both results of a layer come back in the same cycle
  a_results_together :
  assert property (@(posedge clk) disable iff (!rst_n) demap_rsp_valid == noise_rsp_valid);

  a_results_same_layer :
  assert property (@(posedge clk) disable iff (!rst_n) demap_rsp_valid |-> rsp_tag == noise_tag);

  // The request FIFO never refuses the front pipeline
  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n) request_push |-> request_room);

  // Nothing is written for a killed context
  a_write_live :
  assert property (@(posedge clk) disable iff (!rst_n) prm_we |-> group_live && !kill[group_ctx]);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      prm_done |-> group_last && layers_in == layers_out && !kill[group_ctx]);

  // apply never sends an element while the previous one still has passes
  a_element_paced :
  assert property (@(posedge clk) disable iff (!rst_n) s_xa_valid |-> !issue_valid_reg || issue_last);

  // A group entry is never reloaded under an element that uses it
  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_grp_load |-> !(issue_valid_reg && hold_entry == s_grp_entry)
                     && (valid_pipe_reg & ~(entry_pipe_reg ^ {SIDE_STAGES{s_grp_entry}})) == '0
                     && !(valid_pack_reg && entry_pack_reg == s_grp_entry));

  // At most one beat waits for the output
  a_one_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) complete && pending_valid_reg |-> !two);

endmodule

bind hmd_demap hmd_demap_chk #(
    .SIDE_STAGES(SIDE_STAGES)
) u_demap_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .kill             (kill),
    .demap_req_valid  (demap_req_valid),
    .demap_req_ready  (demap_req_ready),
    .demap_req_value  (demap_req_value),
    .demap_req_tag    (demap_req_tag),
    .demap_rsp_valid  (demap_rsp_valid),
    .prm_we           (prm_we),
    .prm_done         (prm_done),
    .s_xa_valid       (s_xa_valid),
    .s_grp_load       (s_grp_load),
    .s_grp_entry      (s_grp_entry),
    .issue_valid_reg  (issue_valid_reg),
    .issue_last       (issue_last),
    .hold_entry       (hold_entry),
    .valid_pipe_reg   (valid_pipe_reg),
    .entry_pipe_reg   (entry_pipe_reg),
    .valid_pack_reg   (valid_pack_reg),
    .entry_pack_reg   (entry_pack_reg),
    .complete         (complete),
    .two              (two),
    .pending_valid_reg(pending_valid_reg),
    .group_live       (u_param.group_live_reg),
    .group_last       (u_param.group_last_reg),
    .group_ctx        (u_param.group_ctx_reg),
    .layers_in        (u_param.layers_in_reg),
    .layers_out       (u_param.layers_out_reg),
    .request_push     (u_param.request_push),
    .request_room     (u_param.fifo_in_ready),
    .rsp_tag          (rsp_tag),
    .noise_rsp_valid  (u_param.noise_rsp_valid),
    .noise_tag        (u_param.noise_tag)
);
