// K-best child selection

module hmd_kbest_sel #(
    parameter BATCH  = 8,
    parameter KEEP   = 10,
    // Most valid children of a later batch, or 0 for a single batch
    parameter MERGE  = 6,
    parameter KEY_W  = 40,
    parameter WORD_W = 120
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_valid,
    input  wire                    s_first,
    input  wire                    s_ordered,
    input  wire [ BATCH*KEY_W-1:0] s_key,
    input  wire [       BATCH-1:0] s_key_valid,
    input  wire [BATCH*WORD_W-1:0] s_word,
    output wire [ KEEP*WORD_W-1:0] m_word
);

  localparam PAIRS = BATCH * (BATCH - 1) / 2;
  localparam RANK_W = $clog2(BATCH);
  localparam SORTED = (BATCH < KEEP) ? BATCH : KEEP;

  genvar first;
  genvar second;
  genvar slot;
  genvar rank;
  genvar row;
  genvar column;

  // Index of the pair first < second
  function automatic integer pair_index;
    input integer low;
    input integer high;
    begin
      pair_index = low * BATCH - (low * (low + 1)) / 2 + (high - low - 1);
    end
  endfunction

  // Compare every pair
  // The lower slot has the lower child number, so it wins a tie.
  wire [PAIRS-1:0] order_bus;
  reg  [BATCH-1:0] slot_valid_reg;
  reg              first_reg;
  reg              ordered_reg;

  generate
    for (first = 0; first < BATCH; first = first + 1) begin : g_first
      for (second = first + 1; second < BATCH; second = second + 1) begin : g_second
        reg order_reg;

        always @(posedge clk) begin
          order_reg <= s_ordered ||
              ($signed(s_key[first*KEY_W+:KEY_W]) <= $signed(s_key[second*KEY_W+:KEY_W]));
        end

        assign order_bus[pair_index(first, second)] = order_reg;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {BATCH{1'b0}};
      first_reg      <= 1'b0;
      ordered_reg    <= 1'b0;
    end else begin
      slot_valid_reg <= s_valid ? s_key_valid : {BATCH{1'b0}};
      first_reg      <= s_valid && s_first;
      ordered_reg    <= s_ordered;
    end
  end

  // Rank the valid slots
  wire [BATCH*RANK_W-1:0] rank_bus;

  generate
    for (slot = 0; slot < BATCH; slot = slot + 1) begin : g_rank
      reg [RANK_W-1:0] count;
      integer other;

      always @(*) begin
        count = {RANK_W{1'b0}};
        for (other = 0; other < BATCH; other = other + 1) begin
          if (other < slot) begin
            count = count + {{(RANK_W - 1) {1'b0}},
                             slot_valid_reg[other] && order_bus[pair_index(other, slot)]};
          end else if (other > slot) begin
            count = count + {{(RANK_W - 1) {1'b0}},
                             slot_valid_reg[other] && !order_bus[pair_index(slot, other)]};
          end
        end
      end

      assign rank_bus[slot*RANK_W+:RANK_W] = count;
    end
  endgenerate

  // Sort the batch
  // The words arrive a cycle after their keys, the key in the low KEY_W bits.
  // A rank with no valid slot is an all-zero word.
  wire [SORTED*WORD_W-1:0] sorted_word;
  wire [       SORTED-1:0] sorted_valid;
  reg                      sorted_first_reg;
  reg                      sorted_ordered_reg;

  generate
    for (rank = 0; rank < SORTED; rank = rank + 1) begin : g_sort
      localparam [RANK_W-1:0] RANK_VALUE = rank;

      reg     [WORD_W-1:0] word;
      reg                  valid;
      reg     [WORD_W-1:0] word_reg;
      reg                  valid_reg;
      integer              source;

      always @(*) begin
        word  = {WORD_W{1'b0}};
        valid = 1'b0;
        for (source = 0; source < BATCH; source = source + 1) begin
          if (slot_valid_reg[source] && rank_bus[source*RANK_W+:RANK_W] == RANK_VALUE) begin
            word  = word | s_word[source*WORD_W+:WORD_W];
            valid = 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= valid;
        end
      end

      always @(posedge clk) begin
        word_reg <= word;
      end

      assign sorted_word[rank*WORD_W+:WORD_W] = word_reg;
      assign sorted_valid[rank] = valid_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      sorted_first_reg <= 1'b0;
    end else begin
      sorted_first_reg <= first_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sorted_ordered_reg <= 1'b0;
    end else begin
      sorted_ordered_reg <= ordered_reg;
    end
  end

  // Keep the list
  wire [KEEP*WORD_W-1:0] list_word;
  wire [       KEEP-1:0] list_valid;

  generate
    if (MERGE == 0) begin : g_single
      wire unused_single;

      assign list_word = sorted_word;
      assign list_valid = sorted_valid;
      assign unused_single = ^{sorted_first_reg, sorted_ordered_reg};
    end else begin : g_merge
      reg  [KEEP*WORD_W-1:0] list_word_reg;
      reg  [       KEEP-1:0] list_valid_reg;
      wire [ KEEP*MERGE-1:0] ahead_bus;

      // Compare kept and batch words
      // A kept word wins a tie, because every kept word has a lower child
      // number than the batch.
      for (row = 0; row < KEEP; row = row + 1) begin : g_row
        for (column = 0; column < MERGE; column = column + 1) begin : g_column
          wire signed [KEY_W-1:0] kept_key;
          wire signed [KEY_W-1:0] batch_key;

          assign kept_key = list_word_reg[row*WORD_W+:KEY_W];
          assign batch_key = sorted_word[column*WORD_W+:KEY_W];
          assign ahead_bus[row*MERGE+column] = !sorted_valid[column]
              || (list_valid_reg[row] && (sorted_ordered_reg || kept_key <= batch_key));
        end
      end

      // Merge the batch
      // Place p takes kept word i when p - i batch words are ahead of it, and
      // batch word j when p - j kept words are.
      for (rank = 0; rank < KEEP; rank = rank + 1) begin : g_place
        reg     [WORD_W-1:0] word;
        reg                  valid;
        reg                  lower_ok;
        reg                  upper_ok;
        integer              kept;
        integer              batch;
        integer              ahead;
        integer              low;
        integer              high;

        always @(*) begin
          word  = {WORD_W{1'b0}};
          valid = 1'b0;
          for (kept = 0; kept <= rank; kept = kept + 1) begin
            ahead = rank - kept;
            low   = (ahead > 0) ? ahead - 1 : 0;
            high  = (ahead < MERGE) ? ahead : 0;
            if (ahead <= MERGE) begin
              lower_ok = (ahead == 0) || !ahead_bus[kept*MERGE+low];
              upper_ok = (ahead == MERGE) || ahead_bus[kept*MERGE+high];
              if (lower_ok && upper_ok) begin
                word  = word | list_word_reg[kept*WORD_W+:WORD_W];
                valid = valid | list_valid_reg[kept];
              end
            end
          end
          for (batch = 0; batch < MERGE; batch = batch + 1) begin
            ahead = rank - batch;
            low   = (ahead > 0) ? ahead - 1 : 0;
            if (ahead >= 0) begin
              lower_ok = (ahead == 0) || ahead_bus[low*MERGE+batch];
              upper_ok = !ahead_bus[ahead*MERGE+batch];
              if (lower_ok && upper_ok) begin
                word  = word | sorted_word[batch*WORD_W+:WORD_W];
                valid = valid | sorted_valid[batch];
              end
            end
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            list_valid_reg[rank] <= 1'b0;
          end else if (sorted_first_reg) begin
            list_valid_reg[rank] <= (rank < SORTED) ? sorted_valid[rank%SORTED] : 1'b0;
          end else begin
            list_valid_reg[rank] <= valid;
          end
        end

        always @(posedge clk) begin
          if (sorted_first_reg) begin
            list_word_reg[rank*WORD_W+:WORD_W] <= (rank < SORTED) ? sorted_word[(rank%SORTED)*WORD_W+:WORD_W]
                                                                 : {WORD_W{1'b0}};
          end else begin
            list_word_reg[rank*WORD_W+:WORD_W] <= word;
          end
        end
      end

      assign list_word  = list_word_reg;
      assign list_valid = list_valid_reg;

      wire unused_merge;
      assign unused_merge = ^ahead_bus;
    end
  endgenerate

  assign m_word = list_word;

  wire unused_list;
  assign unused_list = ^list_valid;

endmodule
