// Sample buffer

`include "hmd_defs.vh"

module hmd_sample_buf (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       wr_valid,
    output wire                       wr_ready,
    input  wire [    `HMD_BEAT_W-1:0] wr_data,
    input  wire [     `HMD_CTX_W-1:0] wr_ctx,
    input  wire [ `HMD_U_GROUP_W-1:0] wr_group,
    input  wire [`HMD_U_SYMBOL_W-1:0] wr_symbol,
    input  wire [   `HMD_BLOCK_W-1:0] wr_block,
    input  wire                       wr_re_first,
    input  wire                       wr_re_last,
    input  wire                       wr_group_last,
    input  wire                       wr_job_first,
    input  wire                       wr_job_last,
    input  wire [   `HMD_NUM_CTX-1:0] wr_ended,
    input  wire [   `HMD_NUM_CTX-1:0] kill,
    output wire                       m_samp_valid,
    input  wire                       m_samp_ready,
    output wire [    `HMD_BEAT_W-1:0] m_samp_data,
    output wire [     `HMD_CTX_W-1:0] m_samp_ctx,
    output wire [ `HMD_U_GROUP_W-1:0] m_samp_group,
    output wire [`HMD_U_SYMBOL_W-1:0] m_samp_symbol,
    output wire [   `HMD_BLOCK_W-1:0] m_samp_block,
    output wire                       m_samp_re_first,
    output wire                       m_samp_re_last,
    output wire                       m_samp_group_last,
    output wire                       m_samp_job_last
);

  localparam BEAT_W = `HMD_BEAT_W;
  localparam CTX_W = `HMD_CTX_W;
  localparam GROUP_W = `HMD_U_GROUP_W;
  localparam SYMBOL_W = `HMD_U_SYMBOL_W;
  localparam BLOCK_W = `HMD_BLOCK_W;
  localparam BEATS = `HMD_SAMPLE_BEATS;
  localparam HALVES = 2;
  localparam HALF_COUNT_W = 2;
  localparam WORDS = BEATS / HALVES;
  localparam ADDR_W = $clog2(WORDS);
  localparam PTR_W = $clog2(2 * BEATS);
  localparam WORD_PTR_W = PTR_W - 1;
  localparam [PTR_W:0] PTR_SPAN = 2 * BEATS;
  localparam [WORD_PTR_W-1:0] WORD_LAP = BEATS;
  localparam [WORD_PTR_W-1:0] WORD_COUNT = WORDS;
  localparam ENTRIES = 4;
  localparam ENTRY_W = 2;
  localparam OUT_SLOTS = 2;
  localparam OUT_COUNT_W = 2;
  localparam [HALF_COUNT_W-1:0] ONE_HALF = 1;
  localparam [HALF_COUNT_W-1:0] TWO_HALVES = 2;
  localparam [OUT_COUNT_W:0] OUT_FULL = OUT_SLOTS;

  // Meta fields stored with each beat
  localparam META_CTX = 0;
  localparam META_GROUP = META_CTX + CTX_W;
  localparam META_SYMBOL = META_GROUP + GROUP_W;
  localparam META_BLOCK = META_SYMBOL + SYMBOL_W;
  localparam META_RE_FIRST = META_BLOCK + BLOCK_W;
  localparam META_RE_LAST = META_RE_FIRST + 1;
  localparam META_GROUP_LAST = META_RE_LAST + 1;
  localparam META_JOB_LAST = META_GROUP_LAST + 1;
  localparam META_W = META_JOB_LAST + 1;
  localparam ITEM_W = BEAT_W + META_W;
  localparam WORD_W = HALVES * ITEM_W;

  // Writer
  reg     [       PTR_W-1:0] accept_ptr_reg;
  reg     [       PTR_W-1:0] accept_ptr_next;
  reg     [      ITEM_W-1:0] half_reg;
  reg     [      ITEM_W-1:0] half_next;
  reg                        pending_valid_reg;
  reg                        pending_valid_next;
  reg     [      WORD_W-1:0] pending_word_reg;
  reg     [      WORD_W-1:0] pending_word_next;
  reg     [      ADDR_W-1:0] pending_addr_reg;
  reg     [      ADDR_W-1:0] pending_addr_next;
  reg     [HALF_COUNT_W-1:0] uncommitted_reg;
  reg     [HALF_COUNT_W-1:0] uncommitted_next;
  reg                        entry_open_reg;
  reg                        entry_open_next;
  reg                        closing_reg;
  reg                        closing_next;
  reg                        flush_half_reg;
  reg                        flush_half_next;
  reg     [       PTR_W-1:0] close_end_reg;
  reg     [       PTR_W-1:0] close_end_next;
  reg     [     ENTRY_W-1:0] wr_entry_reg;
  reg                        open_entry;
  reg                        close_entry;
  reg     [       PTR_W-1:0] published_reg;
  reg                        published_ok_reg;

  // Jobs held in the buffer
  reg     [     ENTRIES-1:0] entry_valid_reg;
  reg     [     ENTRIES-1:0] entry_closed_reg;
  reg     [     ENTRIES-1:0] entry_dead_reg;
  reg     [       CTX_W-1:0] entry_ctx_reg      [  0:ENTRIES-1];
  reg     [       PTR_W-1:0] entry_end_reg      [  0:ENTRIES-1];

  // Reader
  reg     [       PTR_W-1:0] rd_ptr_reg;
  reg     [     ENTRY_W-1:0] rd_entry_reg;
  reg                        rd_boundary_reg;
  reg                        fetch_pending_reg;
  reg     [      HALVES-1:0] fetch_halves_reg;
  reg                        fetch_dead_reg;
  reg     [       CTX_W-1:0] fetch_ctx_reg;
  reg                        favor_read_reg;

  // Output words
  reg     [      WORD_W-1:0] out_word_reg       [0:OUT_SLOTS-1];
  reg     [      HALVES-1:0] out_halves_reg     [0:OUT_SLOTS-1];
  reg     [   OUT_SLOTS-1:0] out_dead_reg;
  reg     [       CTX_W-1:0] out_ctx_reg        [0:OUT_SLOTS-1];
  reg                        out_head_reg;
  reg     [ OUT_COUNT_W-1:0] out_count_reg;
  reg                        element_open_reg;

  wire                       half_valid;
  wire    [HALF_COUNT_W-1:0] staged;
  wire    [HALF_COUNT_W-1:0] held_back;
  wire    [       PTR_W-1:0] commit_ptr;
  reg     [       PTR_W-1:0] rd_ptr_next;
  reg                        word_room_reg;
  wire    [       PTR_W-1:0] accept_idle;
  wire    [       PTR_W-1:0] accept_taken;
  wire    [  WORD_PTR_W-1:0] used_idle_next;
  wire    [  WORD_PTR_W-1:0] used_taken_next;
  wire                       word_room;
  wire                       pending_room;
  wire                       entry_room;
  wire                       wr_fire;
  wire    [      ITEM_W-1:0] wr_item;
  wire                       close_start;
  wire                       keep_pending;
  wire                       close_done;

  wire                       rd_entry_valid;
  wire                       rd_closed;
  wire                       rd_dead;
  wire    [       PTR_W-1:0] rd_end;
  wire    [       PTR_W-1:0] rd_limit;
  wire    [       PTR_W-1:0] rd_ptr_plus1;
  wire                       rd_avail;
  wire                       rd_room;
  wire                       rd_retire;
  wire                       rd_pair;
  wire                       read_want;
  wire                       read_grant;
  wire                       write_grant;
  wire    [      ADDR_W-1:0] ram_addr;
  wire    [      WORD_W-1:0] ram_rdata;
  wire    [      ITEM_W-1:0] fetch_last_item;

  wire                       out_slot;
  wire    [      HALVES-1:0] head_halves;
  wire                       head_sel;
  wire    [      ITEM_W-1:0] head_item;
  wire                       out_nonempty;
  wire                       out_killed;
  wire                       present;
  wire                       drop;
  wire                       consume;
  wire                       pop;
  wire                       push;

  integer                    entry_index;
  integer                    slot_index;

  function automatic [PTR_W-1:0] ptr_add;
    input [PTR_W-1:0] ptr;
    input [HALF_COUNT_W-1:0] step;
    reg [PTR_W:0] sum;
    begin
      sum     = {1'b0, ptr} + {{(PTR_W + 1 - HALF_COUNT_W) {1'b0}}, step};
      sum     = (sum >= PTR_SPAN) ? (sum - PTR_SPAN) : sum;
      ptr_add = sum[PTR_W-1:0];
    end
  endfunction

  function automatic [PTR_W-1:0] ptr_back;
    input [PTR_W-1:0] ptr;
    input [HALF_COUNT_W-1:0] step;
    reg [PTR_W:0] diff;
    begin
      diff = ({1'b0, ptr} < {{(PTR_W + 1 - HALF_COUNT_W) {1'b0}}, step}) ? ({1'b0, ptr} + PTR_SPAN) : {1'b0, ptr};
      diff = diff - {{(PTR_W + 1 - HALF_COUNT_W) {1'b0}}, step};
      ptr_back = diff[PTR_W-1:0];
    end
  endfunction

  // Words claimed between the accept pointer and the read word
  function automatic [WORD_PTR_W-1:0] used_of;
    input [PTR_W-1:0] accept_ptr;
    input [WORD_PTR_W-1:0] read_word;
    reg [WORD_PTR_W-1:0] claimed;
    begin
      claimed = !accept_ptr[0] ? accept_ptr[PTR_W-1:1] :
          (accept_ptr[PTR_W-1:1] == WORD_LAP - 1'b1) ? {WORD_PTR_W{1'b0}} :
          accept_ptr[PTR_W-1:1] + 1'b1;
      used_of = (claimed >= read_word) ? (claimed - read_word) : (claimed + WORD_LAP - read_word);
    end
  endfunction

  function automatic [PTR_W-1:0] round_even;
    input [PTR_W-1:0] ptr;
    begin
      round_even = ptr[0] ? ptr_add(ptr, ONE_HALF) : ptr;
    end
  endfunction

  // Subtract the second lap in ADDR_W bits, which is exact because the
  // result lies below WORDS.
  function automatic [ADDR_W-1:0] word_addr;
    input [WORD_PTR_W-1:0] word_ptr;
    begin
      word_addr = (word_ptr >= WORD_COUNT) ? word_ptr[ADDR_W-1:0] - WORD_COUNT[ADDR_W-1:0] : word_ptr[ADDR_W-1:0];
    end
  endfunction

  // Occupancy
  // Pointers run over two laps of the buffer, so that full and empty differ.
  assign half_valid = accept_ptr_reg[0];
  assign staged = {pending_valid_reg, half_valid};
  assign held_back = (staged > uncommitted_reg) ? staged : uncommitted_reg;
  assign commit_ptr = ptr_back(accept_ptr_reg, uncommitted_reg);

  // Keep the word room in a register
  // The room is formed from the pointers of the next cycle, so that the
  // pointer arithmetic stays off the input ports' TREADY.
  always @(*) begin
    if (read_grant) begin
      rd_ptr_next = rd_pair ? ptr_add(rd_ptr_reg, TWO_HALVES) : rd_ptr_plus1;
    end else if (rd_retire) begin
      rd_ptr_next = round_even(rd_end);
    end else begin
      rd_ptr_next = rd_ptr_reg;
    end
  end

  // Form both outcomes of the beat offered in this cycle, so that the late
  // write fire only selects between them.
  assign accept_idle = close_done ? round_even(close_end_reg) : accept_ptr_reg;
  assign accept_taken = ptr_add(accept_ptr_reg, ONE_HALF);
  assign used_idle_next = used_of(accept_idle, rd_ptr_next[PTR_W-1:1]);
  assign used_taken_next = used_of(accept_taken, rd_ptr_next[PTR_W-1:1]);

  always @(posedge clk) begin
    if (!rst_n) begin
      word_room_reg <= 1'b1;
    end else if (wr_fire) begin
      word_room_reg <= (used_taken_next < WORD_COUNT);
    end else begin
      word_room_reg <= (used_idle_next < WORD_COUNT);
    end
  end

  // Accept a beat
  // A beat that completes a word needs the pending word to leave in this
  // cycle at the latest. The first beat of a job also needs a free entry.
  assign word_room = word_room_reg;
  assign pending_room = !pending_valid_reg || write_grant;
  assign entry_room = wr_job_first ? (!entry_open_reg && !entry_valid_reg[wr_entry_reg]) : entry_open_reg;
  assign wr_ready = rst_n && !closing_reg && entry_room && (half_valid ? pending_room : word_room);
  assign wr_fire = wr_valid && wr_ready;
  assign wr_item = {
    wr_job_last,
    wr_group_last,
    wr_re_last,
    wr_re_first,
    wr_block,
    wr_symbol,
    wr_group,
    wr_ctx,
    wr_data
  };

  // Close a job
  // A job closes once it has ended on its writing port. Beats after its last
  // whole resource element are dropped, and a committed beat that is still
  // staged goes out as a half word, so that the next job starts a new word.
  assign close_start = entry_open_reg && !closing_reg && wr_ended[entry_ctx_reg[wr_entry_reg]];
  assign keep_pending = pending_valid_reg &&
      ({1'b0, uncommitted_reg} < ({1'b0, TWO_HALVES} + {{HALF_COUNT_W{1'b0}}, half_valid}));
  assign close_done = closing_reg && !pending_valid_reg && !flush_half_reg;

  always @(*) begin
    accept_ptr_next    = accept_ptr_reg;
    half_next          = half_reg;
    pending_valid_next = pending_valid_reg && !write_grant;
    pending_word_next  = pending_word_reg;
    pending_addr_next  = pending_addr_reg;
    uncommitted_next   = uncommitted_reg;
    entry_open_next    = entry_open_reg;
    closing_next       = closing_reg;
    flush_half_next    = flush_half_reg;
    close_end_next     = close_end_reg;
    open_entry         = 1'b0;
    close_entry        = 1'b0;

    if (wr_fire) begin
      accept_ptr_next  = ptr_add(accept_ptr_reg, ONE_HALF);
      uncommitted_next = wr_re_last ? {HALF_COUNT_W{1'b0}} : uncommitted_reg + 1'b1;
      if (half_valid) begin
        pending_valid_next = 1'b1;
        pending_word_next  = {wr_item, half_reg};
        pending_addr_next  = word_addr(accept_ptr_reg[PTR_W-1:1]);
      end else begin
        half_next = wr_item;
      end
      if (wr_job_first) begin
        entry_open_next = 1'b1;
        open_entry      = 1'b1;
      end
    end

    if (close_start) begin
      closing_next    = 1'b1;
      close_end_next  = commit_ptr;
      flush_half_next = half_valid && (uncommitted_reg == {HALF_COUNT_W{1'b0}});
      if (!keep_pending) begin
        pending_valid_next = 1'b0;
      end
    end else if (closing_reg && !pending_valid_reg && flush_half_reg) begin
      pending_valid_next = 1'b1;
      pending_word_next = {half_reg, half_reg};
      pending_addr_next = word_addr(accept_ptr_reg[PTR_W-1:1]);
      flush_half_next = 1'b0;
    end else if (close_done) begin
      close_entry      = 1'b1;
      closing_next     = 1'b0;
      entry_open_next  = 1'b0;
      accept_ptr_next  = round_even(close_end_reg);
      uncommitted_next = {HALF_COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_ptr_reg    <= {PTR_W{1'b0}};
      pending_valid_reg <= 1'b0;
      uncommitted_reg   <= {HALF_COUNT_W{1'b0}};
      entry_open_reg    <= 1'b0;
      closing_reg       <= 1'b0;
      flush_half_reg    <= 1'b0;
      close_end_reg     <= {PTR_W{1'b0}};
      wr_entry_reg      <= {ENTRY_W{1'b0}};
      published_reg     <= {PTR_W{1'b0}};
      published_ok_reg  <= 1'b0;
    end else begin
      accept_ptr_reg    <= accept_ptr_next;
      pending_valid_reg <= pending_valid_next;
      uncommitted_reg   <= uncommitted_next;
      entry_open_reg    <= entry_open_next;
      closing_reg       <= closing_next;
      flush_half_reg    <= flush_half_next;
      close_end_reg     <= close_end_next;
      published_reg     <= ptr_back(accept_ptr_reg, held_back);
      published_ok_reg  <= entry_open_reg && !closing_reg;
      if (close_entry) begin
        wr_entry_reg <= wr_entry_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    half_reg         <= half_next;
    pending_word_reg <= pending_word_next;
    pending_addr_reg <= pending_addr_next;
  end

  // Job entries
  // An entry is marked dead as soon as its context is killed and stays so,
  // even after the context is freed and given to another job.
  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg  <= {ENTRIES{1'b0}};
      entry_closed_reg <= {ENTRIES{1'b0}};
      entry_dead_reg   <= {ENTRIES{1'b0}};
    end else begin
      for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
        if (entry_valid_reg[entry_index] && kill[entry_ctx_reg[entry_index]]) begin
          entry_dead_reg[entry_index] <= 1'b1;
        end
      end

      if (open_entry) begin
        entry_valid_reg[wr_entry_reg]  <= 1'b1;
        entry_closed_reg[wr_entry_reg] <= 1'b0;
        entry_dead_reg[wr_entry_reg]   <= 1'b0;
      end

      if (close_entry) begin
        entry_closed_reg[wr_entry_reg] <= 1'b1;
      end

      if (rd_retire) begin
        entry_valid_reg[rd_entry_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (open_entry) begin
      entry_ctx_reg[wr_entry_reg] <= wr_ctx;
    end
    if (close_entry) begin
      entry_end_reg[wr_entry_reg] <= close_end_reg;
    end
  end

  // Fetch words
  // The reader stops at the published pointer of an open job, which trails
  // both the RAM and the last whole resource element, so that an element is
  // presented only when all its beats are in the buffer.
  assign rd_entry_valid = entry_valid_reg[rd_entry_reg];
  assign rd_closed = entry_closed_reg[rd_entry_reg];
  assign rd_dead = entry_dead_reg[rd_entry_reg];
  assign rd_end = entry_end_reg[rd_entry_reg];
  assign rd_limit = rd_closed ? rd_end : published_reg;
  assign rd_ptr_plus1 = ptr_add(rd_ptr_reg, ONE_HALF);
  assign rd_avail = rd_entry_valid && (rd_closed || published_ok_reg) && (rd_ptr_reg != rd_limit);
  assign rd_room = ({1'b0, out_count_reg} + {{OUT_COUNT_W{1'b0}}, fetch_pending_reg}) < OUT_FULL;
  assign rd_pair = !rd_ptr_reg[0] && (rd_ptr_plus1 != rd_limit);

  // Skip a killed job
  // The reader leaves a dead job only at an element boundary, so an element
  // already under way is fetched whole.
  assign rd_retire = rd_entry_valid && rd_closed && !fetch_pending_reg &&
      ((rd_ptr_reg == rd_end) || (rd_dead && rd_boundary_reg));
  assign read_want = rd_avail && rd_room && !(rd_dead && rd_boundary_reg);

  // Share the RAM port
  assign write_grant = pending_valid_reg && (!read_want || !favor_read_reg);
  assign read_grant = read_want && !write_grant;
  assign ram_addr = write_grant ? pending_addr_reg : word_addr(rd_ptr_reg[PTR_W-1:1]);

  hmd_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (write_grant || read_grant),
      .we   (write_grant),
      .addr (ram_addr),
      .wdata(pending_word_reg),
      .rdata(ram_rdata)
  );

  assign fetch_last_item = fetch_halves_reg[1] ? ram_rdata[WORD_W-1:ITEM_W] : ram_rdata[ITEM_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg        <= {PTR_W{1'b0}};
      rd_entry_reg      <= {ENTRY_W{1'b0}};
      rd_boundary_reg   <= 1'b1;
      fetch_pending_reg <= 1'b0;
      favor_read_reg    <= 1'b0;
    end else begin
      fetch_pending_reg <= read_grant;

      if (read_want && pending_valid_reg) begin
        favor_read_reg <= !favor_read_reg;
      end

      rd_ptr_reg <= rd_ptr_next;
      if (!read_grant && rd_retire) begin
        rd_entry_reg    <= rd_entry_reg + 1'b1;
        rd_boundary_reg <= 1'b1;
      end

      if (fetch_pending_reg) begin
        rd_boundary_reg <= fetch_last_item[BEAT_W+META_RE_LAST];
      end
    end
  end

  always @(posedge clk) begin
    if (read_grant) begin
      fetch_halves_reg <= {rd_ptr_reg[0] || rd_pair, !rd_ptr_reg[0]};
      fetch_dead_reg   <= rd_dead || kill[entry_ctx_reg[rd_entry_reg]];
      fetch_ctx_reg    <= entry_ctx_reg[rd_entry_reg];
    end
  end

  // Present beats
  // A beat of a killed job is dropped unless it continues an element that
  // has already been presented.
  assign out_nonempty = (out_count_reg != {OUT_COUNT_W{1'b0}});
  assign head_halves = out_halves_reg[out_head_reg];
  assign head_sel = !head_halves[0];
  assign head_item    = head_sel ? out_word_reg[out_head_reg][WORD_W-1:ITEM_W] :
      out_word_reg[out_head_reg][ITEM_W-1:0];
  assign out_killed = out_dead_reg[out_head_reg] || kill[out_ctx_reg[out_head_reg]];
  assign present = out_nonempty && (element_open_reg || !out_killed);
  assign drop = out_nonempty && !element_open_reg && out_killed;
  assign consume = drop || (present && m_samp_ready);
  assign pop = consume && (head_sel || !head_halves[1]);
  assign push = fetch_pending_reg;
  assign out_slot = out_head_reg ^ out_nonempty;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_head_reg <= 1'b0;
      out_count_reg <= {OUT_COUNT_W{1'b0}};
      element_open_reg <= 1'b0;
      out_halves_reg[0] <= {HALVES{1'b0}};
      out_halves_reg[1] <= {HALVES{1'b0}};
      out_dead_reg <= {OUT_SLOTS{1'b0}};
    end else begin
      for (slot_index = 0; slot_index < OUT_SLOTS; slot_index = slot_index + 1) begin
        if (kill[out_ctx_reg[slot_index]]) begin
          out_dead_reg[slot_index] <= 1'b1;
        end
      end

      if (consume) begin
        out_halves_reg[out_head_reg][head_sel] <= 1'b0;
      end

      if (pop) begin
        out_head_reg <= !out_head_reg;
      end

      if (push) begin
        out_halves_reg[out_slot] <= fetch_halves_reg;
        out_dead_reg[out_slot]   <= fetch_dead_reg || kill[fetch_ctx_reg];
      end

      out_count_reg <= out_count_reg + {{(OUT_COUNT_W - 1) {1'b0}}, push} - {{(OUT_COUNT_W - 1) {1'b0}}, pop};

      if (present && m_samp_ready) begin
        element_open_reg <= !head_item[BEAT_W+META_RE_LAST];
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      out_word_reg[out_slot] <= ram_rdata;
      out_ctx_reg[out_slot]  <= fetch_ctx_reg;
    end
  end

  assign m_samp_valid      = rst_n && present;
  assign m_samp_data       = head_item[BEAT_W-1:0];
  assign m_samp_ctx        = head_item[BEAT_W+META_CTX+:CTX_W];
  assign m_samp_group      = head_item[BEAT_W+META_GROUP+:GROUP_W];
  assign m_samp_symbol     = head_item[BEAT_W+META_SYMBOL+:SYMBOL_W];
  assign m_samp_block      = head_item[BEAT_W+META_BLOCK+:2];
  assign m_samp_re_first   = head_item[BEAT_W+META_RE_FIRST];
  assign m_samp_re_last    = head_item[BEAT_W+META_RE_LAST];
  assign m_samp_group_last = head_item[BEAT_W+META_GROUP_LAST];
  assign m_samp_job_last   = head_item[BEAT_W+META_JOB_LAST];

endmodule
