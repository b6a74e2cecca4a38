// Job statistics checker

`include "hmd_defs.vh"

module hmd_stats_chk #(
    parameter int NUM_CTX = 4,
    parameter int CTX_W = 2,
    parameter int WIDE = 32,
    parameter int NARROW = 16,
    parameter int SAT_W = 8,
    parameter int TAG_W = 8,
    parameter int STATUS_W = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      admit_valid,
    input logic [         CTX_W-1:0] admit_ctx,
    input logic                      sat_valid,
    input logic [         CTX_W-1:0] sat_ctx,
    input logic [         SAT_W-1:0] sat_count,
    input logic                      ns_group,
    input logic [         CTX_W-1:0] ns_ctx,
    input logic                      group_out,
    input logic [         CTX_W-1:0] group_out_ctx,
    input logic                      ce_err_valid,
    input logic [         CTX_W-1:0] ce_err_ctx,
    input logic                      rx_err_valid,
    input logic [         CTX_W-1:0] rx_err_ctx,
    input logic                      sym_err_valid,
    input logic [         CTX_W-1:0] sym_err_ctx,
    input logic                      ce_stray,
    input logic [         CTX_W-1:0] ce_stray_ctx,
    input logic                      ce_stray_ctx_valid,
    input logic                      rx_stray,
    input logic [         CTX_W-1:0] rx_stray_ctx,
    input logic                      rx_stray_ctx_valid,
    input logic                      sym_stray,
    input logic [         CTX_W-1:0] sym_stray_ctx,
    input logic                      sym_stray_ctx_valid,
    input logic                      eoj_sent,
    input logic [         CTX_W-1:0] eoj_ctx,
    input logic [   NUM_CTX*TAG_W-1:0] ctx_tag,
    input logic [NUM_CTX*STATUS_W-1:0] ctx_status,
    input logic [         NUM_CTX-1:0] ctx_dir,
    input logic                      cmp_valid,
    input logic [         TAG_W-1:0] cmp_tag,
    input logic [      STATUS_W-1:0] cmp_status,
    input logic                      cmp_dir,
    input logic [          WIDE-1:0] cmp_cycles,
    input logic [          WIDE-1:0] cmp_sat,
    input logic [        NARROW-1:0] cmp_ns_groups,
    input logic [        NARROW-1:0] cmp_groups,
    input logic [        NARROW-1:0] cmp_port_errors,
    input logic [        NARROW-1:0] cmp_stray,
    input logic [  NUM_CTX*WIDE-1:0] cycles_state,
    input logic [  NUM_CTX*WIDE-1:0] sat_state,
    input logic [NUM_CTX*NARROW-1:0] ns_state,
    input logic [NUM_CTX*NARROW-1:0] groups_state,
    input logic [NUM_CTX*NARROW-1:0] errors_state,
    input logic [NUM_CTX*NARROW-1:0] stray_state
);

  localparam int COUNT_W = 48;
  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int AGE_W = 4;
  localparam logic [AGE_W-1:0] RECORD_WINDOW = 4'd8;
  localparam logic [STATUS_W-1:0] STATUS_OK = `HMD_ST_OK;
  localparam logic [STATUS_W-1:0] STATUS_TAG = `HMD_ST_TAG;
  localparam logic [STATUS_W-1:0] STATUS_LONG = `HMD_ST_LONG;
  localparam logic [NARROW-1:0] ERRORS_PER_JOB = 16'd2;

  typedef struct packed {
    logic [CTX_W-1:0]    ctx;
    logic [TAG_W-1:0]    tag;
    logic [STATUS_W-1:0] status;
    logic                dir;
    logic [WIDE-1:0]     cycles;
    logic [WIDE-1:0]     sat;
    logic [NARROW-1:0]   groups;
    logic [NARROW-1:0]   ns_groups;
    logic [NARROW-1:0]   errors_low;
    logic [NARROW-1:0]   errors_high;
    logic [NARROW-1:0]   stray_low;
    logic [NARROW-1:0]   stray_high;
    logic [AGE_W-1:0]    age;
  } record_t;

  // Saturate a model count at a field's full scale
  function automatic logic [WIDE-1:0] full_wide(input logic [COUNT_W-1:0] count);
    return count > COUNT_W'({WIDE{1'b1}}) ? {WIDE{1'b1}} : count[WIDE-1:0];
  endfunction

  function automatic logic [NARROW-1:0] full_narrow(input logic [COUNT_W-1:0] count);
    return count > COUNT_W'({NARROW{1'b1}}) ? {NARROW{1'b1}} : count[NARROW-1:0];
  endfunction

  function automatic logic [NARROW-1:0] add_narrow(input logic [NARROW-1:0] value,
                                                   input logic [1:0] step);
    return full_narrow(COUNT_W'(value) + COUNT_W'(step));
  endfunction

  // Events of this cycle by context
  logic [NUM_CTX-1:0] admit_now;
  logic [        1:0] errors_now[NUM_CTX];
  logic [        1:0] stray_now [NUM_CTX];

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      admit_now[c] = admit_valid && admit_ctx == CTX_W'(c);
      errors_now[c] = 2'(ce_err_valid && ce_err_ctx == CTX_W'(c)) +
          2'(rx_err_valid && rx_err_ctx == CTX_W'(c)) +
          2'(sym_err_valid && sym_err_ctx == CTX_W'(c));
      stray_now[c] = 2'(ce_stray && ce_stray_ctx_valid && ce_stray_ctx == CTX_W'(c)) +
          2'(rx_stray && rx_stray_ctx_valid && rx_stray_ctx == CTX_W'(c)) +
          2'(sym_stray && sym_stray_ctx_valid && sym_stray_ctx == CTX_W'(c));
    end
  end

  // Count each job from its admission
  // The model counts every event after the admission cycle without a limit,
  // and a record takes the full-scale value of its field where the count
  // has passed it.
  logic [COUNT_W-1:0] cycle_count;
  logic [COUNT_W-1:0] admit_time[NUM_CTX];
  logic [  NUM_CTX-1:0] running;
  logic [COUNT_W-1:0] sat_sum   [NUM_CTX];
  logic [COUNT_W-1:0] group_sum [NUM_CTX];
  logic [COUNT_W-1:0] ns_sum    [NUM_CTX];
  logic [COUNT_W-1:0] error_sum [NUM_CTX];
  logic [COUNT_W-1:0] stray_sum [NUM_CTX];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= '0;
      running     <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        admit_time[c] <= '0;
        sat_sum[c]    <= '0;
        group_sum[c]  <= '0;
        ns_sum[c]     <= '0;
        error_sum[c]  <= '0;
        stray_sum[c]  <= '0;
      end
    end else begin
      cycle_count <= cycle_count + 1'b1;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (admit_now[c]) begin
          admit_time[c] <= cycle_count;
          running[c]    <= 1'b1;
          sat_sum[c]    <= '0;
          group_sum[c]  <= '0;
          ns_sum[c]     <= '0;
          error_sum[c]  <= '0;
          stray_sum[c]  <= '0;
        end else begin
          if (eoj_sent && eoj_ctx == CTX_W'(c)) running[c] <= 1'b0;
          if (sat_valid && sat_ctx == CTX_W'(c)) sat_sum[c] <= sat_sum[c] + COUNT_W'(sat_count);
          if (group_out && group_out_ctx == CTX_W'(c)) group_sum[c] <= group_sum[c] + 1'b1;
          if (ns_group && ns_ctx == CTX_W'(c)) ns_sum[c] <= ns_sum[c] + 1'b1;
          error_sum[c] <= error_sum[c] + COUNT_W'(errors_now[c]);
          stray_sum[c] <= stray_sum[c] + COUNT_W'(stray_now[c]);
        end
      end
    end
  end

  // Record owed for the end-of-job beat of this cycle
  // The interface leaves open whether a port error or stray beat judged in
  // the cycle of the end-of-job beat still counts, and the input ports report
  // a beat one cycle after judging it. The upper bounds therefore take the
  // events of that cycle and the next, and the lower bounds neither.
  record_t beat_record;

  always_comb begin
    beat_record.ctx         = eoj_ctx;
    beat_record.tag         = ctx_tag[eoj_ctx*TAG_W+:TAG_W];
    beat_record.status      = ctx_status[eoj_ctx*STATUS_W+:STATUS_W];
    beat_record.dir         = ctx_dir[eoj_ctx];
    beat_record.cycles      = full_wide(cycle_count - admit_time[eoj_ctx]);
    beat_record.sat         = full_wide(sat_sum[eoj_ctx]);
    beat_record.groups      = full_narrow(group_sum[eoj_ctx]);
    beat_record.ns_groups   = full_narrow(ns_sum[eoj_ctx]);
    beat_record.errors_low  = full_narrow(error_sum[eoj_ctx]);
    beat_record.errors_high = full_narrow(error_sum[eoj_ctx] + COUNT_W'(errors_now[eoj_ctx]));
    beat_record.stray_low   = full_narrow(stray_sum[eoj_ctx]);
    beat_record.stray_high  = full_narrow(stray_sum[eoj_ctx] + COUNT_W'(stray_now[eoj_ctx]));
    beat_record.age         = '0;
  end

  // Queue the owed records in end-of-job order
  record_t                 owed      [QUEUE_DEPTH];
  logic    [  QUEUE_W-1:0] owed_head;
  logic    [  QUEUE_W-1:0] owed_tail;
  logic    [    QUEUE_W:0] owed_level;
  logic                    record_owed;
  record_t                 expected;
  logic                    owed_push;
  logic                    owed_pop;
  logic                    unused_fields;

  // Add the events of the cycle after the beat to its upper bounds
  function automatic record_t with_late_events(input record_t entry, input logic [1:0] errors,
                                               input logic [1:0] stray);
    record_t late = entry;
    if (entry.age == 4'd1) begin
      late.errors_high = add_narrow(entry.errors_high, errors);
      late.stray_high  = add_narrow(entry.stray_high, stray);
    end
    return late;
  endfunction

  always_comb begin
    record_owed = owed_level != '0 || eoj_sent;
    if (owed_level != '0) begin
      expected = with_late_events(owed[owed_head], errors_now[owed[owed_head].ctx],
                                  stray_now[owed[owed_head].ctx]);
    end else begin
      expected = beat_record;
    end
    owed_pop  = cmp_valid && owed_level != '0;
    owed_push = eoj_sent && !(cmp_valid && owed_level == '0);
  end

  assign unused_fields = ^{expected.ctx, expected.age};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_head  <= '0;
      owed_tail  <= '0;
      owed_level <= '0;
    end else begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        owed[e] <= with_late_events(owed[e], errors_now[owed[e].ctx], stray_now[owed[e].ctx]);
        if (owed[e].age != '1) owed[e].age <= owed[e].age + 1'b1;
      end
      if (owed_push) begin
        owed[owed_tail]     <= beat_record;
        owed[owed_tail].age <= 4'd1;
        owed_tail           <= owed_tail + 1'b1;
      end
      if (owed_pop) owed_head <= owed_head + 1'b1;
      owed_level <= owed_level + (QUEUE_W + 1)'(owed_push) - (QUEUE_W + 1)'(owed_pop);
    end
  end

  // Output events of a job that is not running
  logic ended_output;

  always_comb begin
    ended_output = (sat_valid && !(running[sat_ctx] && !(eoj_sent && eoj_ctx == sat_ctx))) ||
        (group_out && !(running[group_out_ctx] && !(eoj_sent && eoj_ctx == group_out_ctx)));
  end

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // One record per end-of-job beat
  a_record_owed :
  assert property (cmp_valid |-> record_owed);

  a_record_in_time :
  assert property (owed_level != '0 |-> owed[owed_head].age <= RECORD_WINDOW);

  // Record fields
  a_record_job :
  assert property (cmp_valid && record_owed |->
      cmp_tag == expected.tag && cmp_status == expected.status && cmp_dir == expected.dir);

  a_record_cycles :
  assert property (cmp_valid && record_owed |-> cmp_cycles == expected.cycles);

  a_record_sat :
  assert property (cmp_valid && record_owed |-> cmp_sat == expected.sat);

  a_record_groups :
  assert property (cmp_valid && record_owed |->
      cmp_groups == expected.groups && cmp_ns_groups == expected.ns_groups);

  a_record_errors :
  assert property (cmp_valid && record_owed |->
      cmp_port_errors >= expected.errors_low && cmp_port_errors <= expected.errors_high);

  a_record_stray :
  assert property (cmp_valid && record_owed |->
      cmp_stray >= expected.stray_low && cmp_stray <= expected.stray_high);

  // Errors against the status
  a_ok_no_errors :
  assert property (cmp_valid && cmp_status == STATUS_OK |-> cmp_port_errors == '0);

  a_error_end_counted :
  assert property (cmp_valid && cmp_status >= STATUS_TAG && cmp_status <= STATUS_LONG
                   |-> cmp_port_errors != '0);

  // A job uses the CE port and one of RX and SYM
  a_errors_per_port :
  assert property (cmp_valid |-> cmp_port_errors <= ERRORS_PER_JOB);

  // Output events
  a_ns_group_counted :
  assert property (ns_group |-> group_out && group_out_ctx == ns_ctx);

  a_output_running :
  assert property (!ended_output);

  // Counts only rise, and only a new job clears them
  logic [  NUM_CTX*WIDE-1:0] cycles_last;
  logic [  NUM_CTX*WIDE-1:0] sat_last;
  logic [NUM_CTX*NARROW-1:0] ns_last;
  logic [NUM_CTX*NARROW-1:0] groups_last;
  logic [NUM_CTX*NARROW-1:0] errors_last;
  logic [NUM_CTX*NARROW-1:0] stray_last;
  logic [       NUM_CTX-1:0] kept_last;

  always_ff @(posedge clk) begin
    kept_last   <= rst_n ? ~admit_now : '0;
    cycles_last <= cycles_state;
    sat_last    <= sat_state;
    ns_last     <= ns_state;
    groups_last <= groups_state;
    errors_last <= errors_state;
    stray_last  <= stray_state;
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    a_counts_rise :
    assert property (kept_last[c] |->
        cycles_state[c*WIDE+:WIDE] >= cycles_last[c*WIDE+:WIDE] &&
        sat_state[c*WIDE+:WIDE] >= sat_last[c*WIDE+:WIDE] &&
        ns_state[c*NARROW+:NARROW] >= ns_last[c*NARROW+:NARROW] &&
        groups_state[c*NARROW+:NARROW] >= groups_last[c*NARROW+:NARROW] &&
        errors_state[c*NARROW+:NARROW] >= errors_last[c*NARROW+:NARROW] &&
        stray_state[c*NARROW+:NARROW] >= stray_last[c*NARROW+:NARROW]);
  end

endmodule

bind hmd_stats hmd_stats_chk #(
    .NUM_CTX (NUM_CTX),
    .CTX_W   (CTX_WIDTH),
    .WIDE    (WIDE),
    .NARROW  (NARROW),
    .SAT_W   (SAT_W),
    .TAG_W   (TAG_W),
    .STATUS_W(STATUS_W)
) u_stats_chk (
    .cycles_state(cycles_reg),
    .sat_state   (sat_reg),
    .ns_state    (ns_reg),
    .groups_state(groups_reg),
    .errors_state(errors_reg),
    .stray_state (stray_reg),
    .*
);
