// K-best selection checker

module hmd_kbest_sel_chk #(
    parameter int BATCH  = 8,
    parameter int KEEP   = 10,
    parameter int MERGE  = 6,
    parameter int KEY_W  = 40,
    parameter int WORD_W = 120,
    // Derived, leave at default
    parameter int SORTED = (BATCH < KEEP) ? BATCH : KEEP
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_valid,
    input logic                     s_first,
    input logic [        BATCH-1:0] s_key_valid,
    input logic [SORTED*WORD_W-1:0] sorted_word,
    input logic [       SORTED-1:0] sorted_valid,
    input logic                     sorted_first_reg,
    input logic                     sorted_ordered_reg,
    input logic [  KEEP*WORD_W-1:0] list_word,
    input logic [         KEEP-1:0] list_valid
);

  // Sort the batch at stage two, merge at stage three
  localparam int SORT_DELAY = 2;

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  function automatic int count_of(input logic [31:0] bits, input int width);
    count_of = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      count_of += int'(bits[bit_index]);
    end
  endfunction

  // Valid children of each batch, counted as they enter
  int batch_in;
  int batch_pipe[SORT_DELAY];

  assign batch_in = s_valid ? count_of(32'(s_key_valid), BATCH) : 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < SORT_DELAY; stage++) begin
        batch_pipe[stage] <= 0;
      end
    end else begin
      batch_pipe[0] <= batch_in;
      for (int stage = 1; stage < SORT_DELAY; stage++) begin
        batch_pipe[stage] <= batch_pipe[stage-1];
      end
    end
  end

  // The sorted batch holds every valid child, valid ones first
  int sorted_count;

  assign sorted_count = count_of(32'(sorted_valid), SORTED);

  a_sorted_count :
  assert property (sorted_count == batch_pipe[SORT_DELAY-1]);

  for (genvar place = 0; place + 1 < SORTED; place++) begin : g_sorted
    logic signed [KEY_W-1:0] key;
    logic signed [KEY_W-1:0] key_next;

    assign key      = sorted_word[place*WORD_W+:KEY_W];
    assign key_next = sorted_word[(place+1)*WORD_W+:KEY_W];

    a_sorted_prefix :
    assert property (!sorted_valid[place] |-> !sorted_valid[place+1]);

    a_sorted_order :
    assert property (sorted_valid[place+1] && !sorted_ordered_reg |-> key <= key_next);
  end

  // A later batch fits the merge and its invalid places are zero words
  // The words are not reset, so the zero check waits for the first batch.
  logic loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (sorted_first_reg) begin
      loaded <= 1'b1;
    end
  end

  a_merge_width :
  assert property (MERGE > 0 && !sorted_first_reg |-> sorted_count <= MERGE);

  for (genvar place = 0; place < SORTED; place++) begin : g_sorted_zero
    a_sorted_zero :
    assert property (loaded && !sorted_valid[place] |-> sorted_word[place*WORD_W+:WORD_W] == '0);
  end

  // Running list
  // The list after a merge holds the lesser of KEEP and the words before it
  // plus the batch, valid ones first, in key order unless the level keeps
  // its list order. Its invalid places are zero words, which the level
  // sends as the empty survivor rows.
  if (MERGE > 0) begin : g_running
    int   list_count;
    int   expected_count;
    logic list_ordered;

    assign list_count = count_of(32'(list_valid), KEEP);

    always_ff @(posedge clk) begin
      if (sorted_first_reg) begin
        expected_count <= sorted_count;
      end else begin
        expected_count <= (list_count + sorted_count > KEEP) ? KEEP : list_count + sorted_count;
      end
      list_ordered <= sorted_ordered_reg;
    end

    a_list_count :
    assert property (##1 list_count == expected_count);

    for (genvar place = 0; place + 1 < KEEP; place++) begin : g_list
      logic signed [KEY_W-1:0] key;
      logic signed [KEY_W-1:0] key_next;

      assign key      = list_word[place*WORD_W+:KEY_W];
      assign key_next = list_word[(place+1)*WORD_W+:KEY_W];

      a_list_prefix :
      assert property (!list_valid[place] |-> !list_valid[place+1]);

      a_list_order :
      assert property (list_valid[place+1] && !list_ordered |-> key <= key_next);
    end

    for (genvar place = 0; place < KEEP; place++) begin : g_list_zero
      a_list_zero :
      assert property (loaded && !list_valid[place] |-> list_word[place*WORD_W+:WORD_W] == '0);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{s_first, list_word, list_valid};

endmodule

bind hmd_kbest_sel hmd_kbest_sel_chk #(
    .BATCH (BATCH),
    .KEEP  (KEEP),
    .MERGE (MERGE),
    .KEY_W (KEY_W),
    .WORD_W(WORD_W)
) u_kbest_sel_chk (.*);
