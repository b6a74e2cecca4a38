// Sample buffer checker

module hmd_sample_buf_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [10:0] used_idle_next,
    input logic [10:0] used_taken_next,
    input logic        wr_fire,
    input logic        half_valid,
    input logic        read_grant,
    input logic        write_grant,
    input logic [11:0] rd_ptr_reg,
    input logic [11:0] rd_limit,
    input logic [ 1:0] out_count_reg,
    input logic        push,
    input logic        pop,
    input logic        close_start,
    input logic        m_samp_valid,
    input logic        m_samp_re_first,
    input logic [ 1:0] m_samp_ctx,
    input logic [ 3:0] kill,
    input logic        element_open_reg
);

  localparam logic [10:0] WORDS = 11'd672;

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // Never overflow
  // The buffer forms the occupancy of the next cycle for both outcomes of
  // the offered beat.
  logic [10:0] used_words_next;

  assign used_words_next = wr_fire ? used_taken_next : used_idle_next;

  a_used_range :
  assert property (used_words_next <= WORDS);

  a_no_overflow :
  assert property (wr_fire && !half_valid |-> !$past(rst_n) || $past(used_words_next) < WORDS);

  // Never read unpublished beats
  a_no_underflow :
  assert property (read_grant |-> rd_ptr_reg != rd_limit);

  a_one_access :
  assert property (!(read_grant && write_grant));

  // Output words
  a_out_range :
  assert property (out_count_reg <= 2'd2);

  a_out_room :
  assert property (push |-> out_count_reg < 2'd2);

  a_out_pop :
  assert property (pop |-> out_count_reg != 2'd0);

  // A job closes between beats
  a_close_quiet :
  assert property (close_start |-> !wr_fire);

  // Elements
  // An element starts only when none is open, and a killed one never starts.
  a_element_start :
  assert property (m_samp_valid |-> m_samp_re_first == !element_open_reg);

  a_element_not_killed :
  assert property (m_samp_valid && m_samp_re_first |-> !kill[m_samp_ctx]);

endmodule

bind hmd_sample_buf hmd_sample_buf_chk u_sample_buf_chk (.*);
