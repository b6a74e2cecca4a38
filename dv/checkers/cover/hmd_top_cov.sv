// Top-level cover points

`include "hmd_defs.vh"

module hmd_top_cov #(
    parameter int NUM_CTX = 4,
    parameter int CTX_W = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        admit_valid,
    input logic [           CTX_W-1:0] admit_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [     `HMD_DESC_W-1:0] queue_head_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        queue_head_dead,
    input logic [         NUM_CTX-1:0] kill,
    input logic [NUM_CTX*`HMD_U_STATUS_W-1:0] ctx_status,
    input logic [         NUM_CTX-1:0] chol_busy_ctx,
    input logic                        bld_group_done,
    input logic [           CTX_W-1:0] bld_group_ctx,
    input logic                        group_out,
    input logic [           CTX_W-1:0] group_out_ctx,
    input logic                        ns_group,
    input logic [           CTX_W-1:0] ns_ctx,
    input logic                        sat_valid,
    input logic [           CTX_W-1:0] sat_ctx,
    input logic [                 7:0] sat_count,
    input logic                        m_axis_llr_tvalid,
    input logic                        m_axis_llr_tready,
    input logic                        m_axis_tx_tvalid,
    input logic                        m_axis_tx_tready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [     `HMD_UOUT_W-1:0] m_axis_llr_tuser,
    input logic [     `HMD_UOUT_W-1:0] m_axis_tx_tuser
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int ST_W = `HMD_U_STATUS_W;
  localparam int MAX_LAYERS = `HMD_MAX_LAYERS;

  // Fields of each context's job, kept from its admission
  logic [NUM_CTX-1:0] dir_reg;
  logic [NUM_CTX-1:0] jacobi_reg;
  logic [NUM_CTX-1:0] symbols_reg;
  logic [NUM_CTX-1:0] reg_zero_reg;
  logic [NUM_CTX-1:0] all_256_reg;
  logic [        4:0] layers_reg      [NUM_CTX];
  logic [        1:0] iter_reg        [NUM_CTX];
  logic [        1:0] gsize_reg       [NUM_CTX];
  logic [        3:0] mods_reg        [NUM_CTX];
  logic [        7:0] built_reg       [NUM_CTX];

  logic [        4:0] head_layers;
  logic [       31:0] head_mod;
  logic [        3:0] head_mods;
  logic               head_all_256;
  logic [        6:0] head_ant;
  logic               head_dir;
  logic               admit_live;

  // Last live job admitted, for the alternation of sizes and directions
  logic               last_valid_reg;
  logic               last_dir_reg;
  logic [        6:0] last_ant_reg;

  logic [NUM_CTX-1:0] kill_old_reg;
  logic [NUM_CTX-1:0] abort_rise;
  logic [NUM_CTX-1:0] built_any;

  logic               llr_eoj;
  logic               tx_eoj;
  logic [   ST_W-1:0] llr_status;
  logic [   ST_W-1:0] tx_status;

  // Decode the queue head
  assign head_layers = queue_head_desc[`HMD_D_LAYERS_LSB+:`HMD_D_LAYERS_W];
  assign head_mod    = queue_head_desc[`HMD_D_MOD_LSB+:`HMD_D_MOD_W];
  assign head_ant    = 7'($countones(queue_head_desc[`HMD_D_MASK_LSB+:`HMD_D_MASK_W]));
  assign head_dir    = queue_head_desc[`HMD_D_DIR_BIT];
  assign admit_live  = admit_valid && !queue_head_dead;

  always_comb begin
    head_mods    = '0;
    head_all_256 = 1'b1;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (5'(l) < head_layers) begin
        head_mods[head_mod[2*l+:2]] = 1'b1;
        if (head_mod[2*l+:2] != `HMD_MOD_QAM256) begin
          head_all_256 = 1'b0;
        end
      end
    end
  end

  // Keep the fields of each admitted job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
      last_dir_reg   <= 1'b0;
      last_ant_reg   <= '0;
      dir_reg        <= '0;
      jacobi_reg     <= '0;
      symbols_reg    <= '0;
      reg_zero_reg   <= '0;
      all_256_reg    <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        layers_reg[c] <= '0;
        iter_reg[c]   <= '0;
        gsize_reg[c]  <= '0;
        mods_reg[c]   <= '0;
        built_reg[c]  <= '0;
      end
    end else begin
      if (admit_valid) begin
        dir_reg[admit_ctx]      <= head_dir;
        jacobi_reg[admit_ctx]   <= queue_head_desc[`HMD_D_MODE_BIT];
        symbols_reg[admit_ctx]  <= queue_head_desc[`HMD_D_OUTSEL_BIT];
        reg_zero_reg[admit_ctx] <= queue_head_desc[`HMD_D_REG_LSB+:`HMD_D_REG_W] == '0;
        all_256_reg[admit_ctx]  <= head_all_256;
        layers_reg[admit_ctx]   <= head_layers;
        iter_reg[admit_ctx]     <= queue_head_desc[`HMD_D_ITER_LSB+:`HMD_D_ITER_W];
        gsize_reg[admit_ctx]    <= queue_head_desc[`HMD_D_GSIZE_LSB+:`HMD_D_GSIZE_W];
        mods_reg[admit_ctx]     <= head_mods;
      end
      if (admit_live) begin
        last_valid_reg <= 1'b1;
        last_dir_reg   <= head_dir;
        last_ant_reg   <= head_ant;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (admit_valid && admit_ctx == CTX_W'(c)) begin
          built_reg[c] <= '0;
        end else if (bld_group_done && bld_group_ctx == CTX_W'(c) && built_reg[c] != '1) begin
          built_reg[c] <= built_reg[c] + 8'd1;
        end
      end
    end
  end

  // Aborts as they reach each context
  always_ff @(posedge clk) begin
    kill_old_reg <= kill;
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      abort_rise[c] = kill[c] && !kill_old_reg[c] && ctx_status[c*ST_W+:ST_W] == `HMD_ST_ABORT;
      built_any[c]  = built_reg[c] != '0;
    end
  end

  // End-of-job beats
  assign llr_eoj    = m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tuser[`HMD_U_EOJ_BIT];
  assign tx_eoj     = m_axis_tx_tvalid && m_axis_tx_tready && m_axis_tx_tuser[`HMD_U_EOJ_BIT];
  assign llr_status = m_axis_llr_tuser[`HMD_U_STATUS_LSB+:ST_W];
  assign tx_status  = m_axis_tx_tuser[`HMD_U_STATUS_LSB+:ST_W];

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Corner cases of the requirements
  c_single_layer :
  cover property (group_out && layers_reg[group_out_ctx] == 5'd1);

  c_rank_zero_reg_uplink :
  cover property (ns_group && reg_zero_reg[ns_ctx] && dir_reg[ns_ctx] == `HMD_DIR_UL);

  c_rank_zero_reg_downlink :
  cover property (ns_group && reg_zero_reg[ns_ctx] && dir_reg[ns_ctx] == `HMD_DIR_DL);

  c_llr_saturated_256qam :
  cover property (sat_valid && sat_count != 8'd0 && dir_reg[sat_ctx] == `HMD_DIR_UL &&
                  !symbols_reg[sat_ctx] && all_256_reg[sat_ctx]);

  // An abort reaching a job while a later group's weights are being built,
  // after an earlier group's weights were done
  c_abort_mid_build :
  cover property (|(abort_rise & chol_busy_ctx & built_any));

  // 64- and 8-antenna jobs admitted one after the other in opposite directions
  c_alternate_64_up_8_down :
  cover property (admit_live && last_valid_reg && last_ant_reg == 7'd64 && head_ant == 7'd8 &&
                  last_dir_reg == `HMD_DIR_UL && head_dir == `HMD_DIR_DL);

  c_alternate_8_down_64_up :
  cover property (admit_live && last_valid_reg && last_ant_reg == 7'd8 && head_ant == 7'd64 &&
                  last_dir_reg == `HMD_DIR_DL && head_dir == `HMD_DIR_UL);

  c_alternate_64_down_8_up :
  cover property (admit_live && last_valid_reg && last_ant_reg == 7'd64 && head_ant == 7'd8 &&
                  last_dir_reg == `HMD_DIR_DL && head_dir == `HMD_DIR_UL);

  c_alternate_8_up_64_down :
  cover property (admit_live && last_valid_reg && last_ant_reg == 7'd8 && head_ant == 7'd64 &&
                  last_dir_reg == `HMD_DIR_UL && head_dir == `HMD_DIR_DL);

  // End-of-job status on each output port
  c_llr_eoj_ok :
  cover property (llr_eoj && llr_status == `HMD_ST_OK);

  c_llr_eoj_abort :
  cover property (llr_eoj && llr_status == `HMD_ST_ABORT);

  c_llr_eoj_tag :
  cover property (llr_eoj && llr_status == `HMD_ST_TAG);

  c_llr_eoj_index :
  cover property (llr_eoj && llr_status == `HMD_ST_INDEX);

  c_llr_eoj_short :
  cover property (llr_eoj && llr_status == `HMD_ST_SHORT);

  c_llr_eoj_long :
  cover property (llr_eoj && llr_status == `HMD_ST_LONG);

  c_tx_eoj_ok :
  cover property (tx_eoj && tx_status == `HMD_ST_OK);

  c_tx_eoj_abort :
  cover property (tx_eoj && tx_status == `HMD_ST_ABORT);

  c_tx_eoj_tag :
  cover property (tx_eoj && tx_status == `HMD_ST_TAG);

  c_tx_eoj_index :
  cover property (tx_eoj && tx_status == `HMD_ST_INDEX);

  c_tx_eoj_short :
  cover property (tx_eoj && tx_status == `HMD_ST_SHORT);

  c_tx_eoj_long :
  cover property (tx_eoj && tx_status == `HMD_ST_LONG);

  // Group sizes, modulations and Jacobi iteration counts of output groups
  c_group_size_12 :
  cover property (group_out && gsize_reg[group_out_ctx] == `HMD_GS_12);

  c_group_size_24 :
  cover property (group_out && gsize_reg[group_out_ctx] == `HMD_GS_24);

  c_group_size_48 :
  cover property (group_out && gsize_reg[group_out_ctx] == `HMD_GS_48);

  c_mod_qpsk :
  cover property (group_out && dir_reg[group_out_ctx] == `HMD_DIR_UL && !symbols_reg[group_out_ctx] &&
                  mods_reg[group_out_ctx][`HMD_MOD_QPSK]);

  c_mod_16qam :
  cover property (group_out && dir_reg[group_out_ctx] == `HMD_DIR_UL && !symbols_reg[group_out_ctx] &&
                  mods_reg[group_out_ctx][`HMD_MOD_QAM16]);

  c_mod_64qam :
  cover property (group_out && dir_reg[group_out_ctx] == `HMD_DIR_UL && !symbols_reg[group_out_ctx] &&
                  mods_reg[group_out_ctx][`HMD_MOD_QAM64]);

  c_mod_256qam :
  cover property (group_out && dir_reg[group_out_ctx] == `HMD_DIR_UL && !symbols_reg[group_out_ctx] &&
                  mods_reg[group_out_ctx][`HMD_MOD_QAM256]);

  c_jacobi_k1 :
  cover property (group_out && jacobi_reg[group_out_ctx] && iter_reg[group_out_ctx] == 2'd0);

  c_jacobi_k2 :
  cover property (group_out && jacobi_reg[group_out_ctx] && iter_reg[group_out_ctx] == 2'd1);

  c_jacobi_k3 :
  cover property (group_out && jacobi_reg[group_out_ctx] && iter_reg[group_out_ctx] == 2'd2);

  c_jacobi_k4 :
  cover property (group_out && jacobi_reg[group_out_ctx] && iter_reg[group_out_ctx] == 2'd3);

endmodule

bind hmd_top hmd_top_cov #(
    .NUM_CTX(`HMD_NUM_CTX),
    .CTX_W  (`HMD_CTX_W)
) u_top_cov (
    .*
);
