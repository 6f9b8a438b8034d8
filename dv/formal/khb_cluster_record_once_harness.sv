module khb_cluster_record_once_harness
  import khb_pkg::*;
  import khb_cluster_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fill_valid,
    input fill_op_e fill_op,
    input logic [WORD_W-1:0] fill_word,
    input cluster_record_t fill_record,
    input logic fill_last,
    input logic fill_error,
    input logic fill_overflow,
    input logic overflow_valid,
    input logic overflow_close,
    input cluster_record_t overflow_record,
    input logic field_ready
);

  localparam logic [1:0] CONTEXT_FREE = 2'd0;
  localparam logic [1:0] CONTEXT_FILLING = 2'd1;
  localparam logic [1:0] CONTEXT_DRAINING = 2'd3;
  localparam logic [FIELD_COUNT_W-1:0] CAPACITY = FIELD_COUNT_W'(CONTEXT_RECORDS);

  khb_cluster_fill_if fill_bus ();
  khb_cluster_context_if context_bus ();
  khb_cluster_overflow_if overflow_bus ();
  khb_cluster_field_if field_bus ();

  logic contexts_empty;
  logic finder_disagree;
  logic emitter_idle;
  logic cluster_field;
  logic raw_field;
  logic empty_field;
  logic parity_error;
  logic emitter_disagree;

  assign fill_bus.valid = fill_valid;
  assign fill_bus.op = fill_op;
  assign fill_bus.word = fill_word;
  assign fill_bus.record = fill_record;
  assign fill_bus.last = fill_last;
  assign fill_bus.error = fill_error;
  assign fill_bus.overflow = fill_overflow;
  assign overflow_bus.valid = overflow_valid;
  assign overflow_bus.close = overflow_close;
  assign overflow_bus.record = overflow_record;
  assign field_bus.ready = field_ready;

  khb_cluster_finder #(
      .TRIPLICATE(1'b1)
  ) u_finder (
      .clk(clk),
      .rst_n(rst_n),
      .fill_bus(fill_bus),
      .context_bus(context_bus),
      .contexts_empty(contexts_empty),
      .vote_disagree(finder_disagree)
  );

  khb_cluster_emitter #(
      .TRIPLICATE(1'b1)
  ) u_emitter (
      .clk(clk),
      .rst_n(rst_n),
      .context_bus(context_bus),
      .overflow_bus(overflow_bus),
      .field_bus(field_bus),
      .idle(emitter_idle),
      .cluster_field(cluster_field),
      .raw_field(raw_field),
      .empty_field(empty_field),
      .parity_error(parity_error),
      .vote_disagree(emitter_disagree)
  );

  logic check;

  khb_cluster_proof_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .check(check)
  );

  // the parser's requests: one event at a time, its summary before its records, no more
  // records than the summary announces or a context holds, and the last flag where the parser
  // sets it
  logic fill_taken;
  logic event_open;
  logic summary_seen;
  logic [FIELD_COUNT_W-1:0] announced;
  logic [FIELD_COUNT_W-1:0] taken;
  summary_word_t fill_summary;

  assign fill_taken   = fill_bus.valid && fill_bus.ready;
  assign fill_summary = fill_word;

  always_comb begin
    if (rst_n && fill_valid) begin
      unique case (fill_op)
        FILL_HEADER: assume (!event_open && !fill_last);
        FILL_SUMMARY: begin
          assume (event_open && !summary_seen);
          assume (fill_last == (fill_summary.record_count == '0));
        end
        FILL_RECORD: begin
          assume (event_open && summary_seen && taken < announced && taken < CAPACITY);
          assume (fill_last == (taken + 1'b1 == announced || taken + 1'b1 == CAPACITY));
        end
        default: assume (event_open && fill_last);
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_open <= 1'b0;
      summary_seen <= 1'b0;
      announced <= '0;
      taken <= '0;
    end else if (fill_taken) begin
      if (fill_op == FILL_HEADER) begin
        event_open <= 1'b1;
        summary_seen <= 1'b0;
        announced <= '0;
        taken <= '0;
      end else begin
        if (fill_last) begin
          event_open <= 1'b0;
        end
        if (fill_op == FILL_SUMMARY) begin
          summary_seen <= 1'b1;
          announced <= fill_summary.record_count;
        end
        if (fill_op == FILL_RECORD) begin
          taken <= taken + 1'b1;
        end
      end
    end
  end

  // every record taken is written to the store two cycles later
  logic [1:0] write_due;
  logic store_write;
  logic [STORE_ADDRESS_W-1:0] write_address;
  store_word_t write_word;

  assign store_write = u_finder.u_store.write_enable;
  assign write_address = u_finder.u_store.write_address;
  assign write_word = u_finder.u_store.write_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_due <= '0;
    end else begin
      write_due <= {write_due[0], fill_taken && fill_op == FILL_RECORD};
    end
  end

  always_comb begin
    if (check) begin
      assert (store_write == write_due[1]);
    end
  end

  // followed store entry, any one of the store for the whole trace
  logic [STORE_ADDRESS_W-1:0] followed;
  logic followed_context;
  logic [STORE_ADDRESS_W-1:0] place;
  logic followed_raw;
  logic [RECORD_INDEX_W-1:0] followed_seed;
  logic [POSITION_W-1:0] followed_position;
  logic [RECORD_INDEX_W-1:0] followed_raw_index;

  always_ff @(posedge clk) begin
    followed <= followed;
  end

  always_comb begin
    assume (followed < STORE_ADDRESS_W'(STORE_DEPTH));
  end

  assign followed_context = followed >= STORE_ADDRESS_W'(CONTEXT_SLOTS);
  assign place = followed_context ? followed - STORE_ADDRESS_W'(CONTEXT_SLOTS) : followed;
  assign followed_raw = place >= STORE_ADDRESS_W'(RAW_BASE);
  assign followed_seed = RECORD_INDEX_W'(place / POSITIONS);
  assign followed_position = POSITION_W'(place % POSITIONS);
  assign followed_raw_index = RECORD_INDEX_W'(place - STORE_ADDRESS_W'(RAW_BASE));

  // the entry holds a record of the event in its context, and has been read in the drain
  logic held;
  logic read;
  store_word_t held_word;
  logic followed_write;
  logic followed_read;
  logic read_back;
  logic drained;

  assign followed_write = store_write && write_address == followed;
  assign followed_read = context_bus.store_read && context_bus.store_address == followed;
  assign drained = context_bus.done && u_emitter.walk.context_index == followed_context;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      read <= 1'b0;
      read_back <= 1'b0;
    end else begin
      read_back <= followed_read;
      if (drained) begin
        held <= 1'b0;
        read <= 1'b0;
      end else begin
        if (followed_write) begin
          held <= 1'b1;
        end
        if (followed_read) begin
          read <= 1'b1;
        end
      end
    end
    if (followed_write) begin
      held_word <= write_word;
    end
  end

  // A record is written to an entry that holds none, the entry is read only while its context is
  // drained and only once, it gives back the word written to the head, member or raw field that
  // the emitter forms from it, and the drain ends only after it.
  always_comb begin
    if (check) begin
      if (followed_write) begin
        assert (!held);
        assert (u_finder.ownership.state[followed_context] != CONTEXT_DRAINING);
      end
      if (followed_read) begin
        assert (held && !read);
        assert (u_finder.ownership.state[followed_context] == CONTEXT_DRAINING);
      end
      if (read_back) begin
        assert (context_bus.store_word == held_word);
        assert (u_emitter.stage.valid && u_emitter.stage.item inside {3'd0, 3'd1, 3'd2});
      end
      if (drained && held) begin
        assert (read || followed_read);
      end
    end
  end

  // finder state for the induction
  logic [CONTEXTS-1:0][RECORD_COUNT_W+3:0] listed;
  logic occupied;
  logic [1:0] followed_state;
  logic [CONTEXTS-1:0][FIELD_COUNT_W-1:0] finder_announced;

  assign finder_announced = u_finder.announced;

  always_comb begin
    for (int index = 0; index < CONTEXTS; index++) begin
      listed[index] = (RECORD_COUNT_W + 4)'(u_finder.counts[index].seeds) +
          (RECORD_COUNT_W + 4)'(u_finder.counts[index].raws);
      for (int seed = 0; seed < CONTEXT_RECORDS; seed++) begin
        if (RECORD_COUNT_W'(seed) < u_finder.counts[index].seeds) begin
          listed[index] = listed[index] +
              (RECORD_COUNT_W + 4)'($countones(u_finder.seed_table[index][seed].mask));
        end
      end
    end
  end

  assign followed_state = u_finder.ownership.state[followed_context];

  always_comb begin
    if (followed_raw) begin
      occupied = RECORD_COUNT_W'(followed_raw_index) < u_finder.counts[followed_context].raws;
    end else begin
      occupied = RECORD_COUNT_W'(followed_seed) < u_finder.counts[followed_context].seeds &&
          (followed_position == POSITION_W'(SEED_POSITION) ||
           u_finder.seed_table[followed_context][followed_seed].mask[followed_position[2:0]]);
    end
  end

  always_comb begin
    if (check) begin
      for (int index = 0; index < CONTEXTS; index++) begin
        if (u_finder.ownership.state[index] != CONTEXT_FREE) begin
          assert (listed[index] == (RECORD_COUNT_W + 4)'(u_finder.counts[index].records));
          assert (u_finder.counts[index].records <= RECORD_COUNT_W'(CONTEXT_RECORDS));
          assert (u_finder.flags[index].summary_seen ?
              FIELD_COUNT_W'(u_finder.counts[index].records) <=
              finder_announced[index] :
              u_finder.counts[index].records == '0);
        end
      end
      if (followed_state == CONTEXT_FREE) begin
        assert (!held);
      end else begin
        assert (occupied == (held || followed_write));
      end
      if (held && !followed_write) begin
        assert (u_finder.u_store.memory[followed] == held_word);
      end
      assert (!read || held);
    end
  end

  // fill requests against the context being filled, for the induction
  logic fill_context;
  logic filling;
  logic [FIELD_COUNT_W-1:0] filled;

  assign filling = u_finder.ownership.state[0] == CONTEXT_FILLING ||
      u_finder.ownership.state[1] == CONTEXT_FILLING;
  assign fill_context = u_finder.ownership.state[1] == CONTEXT_FILLING;
  assign filled = FIELD_COUNT_W'(u_finder.counts[fill_context].records) +
      FIELD_COUNT_W'(u_finder.pick_valid && u_finder.pick_context == fill_context);

  always_comb begin
    if (check) begin
      assert (event_open == filling);
      assert (!(u_finder.ownership.state[0] == CONTEXT_FILLING &&
                u_finder.ownership.state[1] == CONTEXT_FILLING));
      if (event_open) begin
        assert (summary_seen == u_finder.flags[fill_context].summary_seen);
        assert (!summary_seen || announced == finder_announced[fill_context]);
        assert (summary_seen || taken == '0);
        assert (taken == filled);
      end
      if (u_finder.pick_valid) begin
        assert (u_finder.ownership.state[u_finder.pick_context] inside {CONTEXT_FILLING, 2'd2});
        assert (u_finder.counts[u_finder.pick_context].records < RECORD_COUNT_W'(CONTEXT_RECORDS));
      end
    end
  end

  // emitter walk against the entries read, for the induction
  logic walk_context;
  logic [NEIGHBOURS-1:0] remaining_now;
  logic [NEIGHBOURS-1:0] current_mask;
  logic [RECORD_COUNT_W+3:0] reads_done;
  logic passed;

  assign walk_context  = u_emitter.walk.context_index;
  assign remaining_now = u_emitter.remaining_now;
  assign current_mask  = u_finder.seed_table[walk_context][u_emitter.walk.seed_current].mask;

  always_comb begin
    reads_done = (RECORD_COUNT_W + 4)'(u_emitter.walk.seed_next) +
        (RECORD_COUNT_W + 4)'(u_emitter.walk.raw_next);
    for (int seed = 0; seed < CONTEXT_RECORDS; seed++) begin
      if (RECORD_INDEX_W'(seed) < u_emitter.walk.seed_current) begin
        reads_done = reads_done +
            (RECORD_COUNT_W + 4)'($countones(u_finder.seed_table[walk_context][seed].mask));
      end
    end
    if (u_emitter.walk.seed_next != '0) begin
      reads_done = reads_done + (RECORD_COUNT_W + 4)'($countones(current_mask & ~remaining_now));
    end
  end

  always_comb begin
    if (followed_raw) begin
      passed = RECORD_COUNT_W'(followed_raw_index) < u_emitter.walk.raw_next;
    end else if (followed_position == POSITION_W'(SEED_POSITION)) begin
      passed = RECORD_COUNT_W'(followed_seed) < u_emitter.walk.seed_next;
    end else begin
      passed = followed_seed < u_emitter.walk.seed_current ||
          (followed_seed == u_emitter.walk.seed_current && u_emitter.walk.seed_next != '0 &&
           !remaining_now[followed_position[2:0]]);
    end
  end

  always_comb begin
    if (check) begin
      if (u_emitter.walk.reading) begin
        assert (u_finder.ownership.state[walk_context] == CONTEXT_DRAINING);
        assert (u_finder.ownership.state[!walk_context] != CONTEXT_DRAINING);
        assert (u_emitter.tally.records == u_finder.counts[walk_context].records);
        assert (u_emitter.tally.seeds == u_finder.counts[walk_context].seeds);
        assert (u_emitter.tally.raws == u_finder.counts[walk_context].raws);
        assert (u_emitter.tally.announced == (u_finder.flags[walk_context].summary_seen ?
            finder_announced[walk_context] : '0));
        assert (u_emitter.walk.seed_next <= u_emitter.tally.seeds);
        assert (u_emitter.walk.raw_next <= u_emitter.tally.raws);
        assert ((u_emitter.walk.seed_next == '0) ? u_emitter.walk.seed_current == '0 :
                RECORD_COUNT_W'(u_emitter.walk.seed_current) + 1'b1 == u_emitter.walk.seed_next);
        assert ((remaining_now & ~current_mask) == '0);
        assert (u_emitter.walk.in_members || remaining_now == '0);
        assert (u_emitter.walk.raw_next == '0 ||
                (u_emitter.walk.seed_next == u_emitter.tally.seeds && remaining_now == '0));
        assert (!u_emitter.walk.in_members || u_emitter.walk.seed_next != '0);
        if (u_emitter.walk.fresh) begin
          assert (context_bus.seed.mask == current_mask);
        end
        assert (reads_done <= (RECORD_COUNT_W + 4)'(u_emitter.tally.records));
        assert (FIELD_COUNT_W'(reads_done) == u_emitter.tally.context_fields);
        if (reads_done != (RECORD_COUNT_W + 4)'(u_emitter.tally.records)) begin
          assert (u_emitter.walk.phase inside {2'd1, 2'd2});
          assert (u_emitter.tally.sent == u_emitter.tally.context_fields);
        end
        if (u_emitter.walk.phase == 2'd1) begin
          assert (u_emitter.walk.seed_next == '0 && u_emitter.walk.raw_next == '0 &&
                  !u_emitter.walk.in_members && !u_emitter.walk.fresh);
          assert (u_emitter.tally.sent == '0 && u_emitter.tally.context_fields == '0);
        end
        if (walk_context == followed_context && held) begin
          assert (read == passed);
        end
      end else begin
        assert (u_finder.ownership.state[0] != CONTEXT_DRAINING &&
                u_finder.ownership.state[1] != CONTEXT_DRAINING);
      end
      if (followed_state != CONTEXT_DRAINING) begin
        assert (!read);
      end
    end
  end

  always_comb begin
    if (check) begin
      cover (drained && held && followed_position == 3'd4);
    end
  end

endmodule
