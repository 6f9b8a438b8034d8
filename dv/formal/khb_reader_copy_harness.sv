module khb_reader_copy_harness
  import khb_pkg::*;
#(
    localparam int RUN_POINTER_W = RUN_INDEX_W + 1,
    localparam int BUFFER_POINTER_W = EVENT_INDEX_W + 1,
    localparam int EVENT_DATA_W = 1 + COLUMN_W + RECORD_W,
    localparam int EVENT_CODE_W = EVENT_DATA_W + secded_check_width(EVENT_DATA_W),
    localparam int RUN_DATA_W = EVENT_COUNT_W + NUM_COLUMNS + 1,
    localparam int RUN_CODE_W = RUN_DATA_W + secded_check_width(RUN_DATA_W),
    localparam int CAP_CODE_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic [CROSSING_W-1:0] expiry_ptr,
    input logic [CROSSING_W-1:0] closed_limit,
    input logic [RUN_POINTER_W-1:0] run_head,
    input logic [CROSSING_W-1:0] fetch_crossing,
    input logic [CAP_CODE_W-1:0] fetch_cap_code,
    input logic [CROSSING_W-1:0] stage_crossing,
    input logic [CAP_CODE_W-1:0] stage_cap_code,
    input logic [BUFFER_POINTER_W-1:0] buffer_tail,
    input logic index_read_grant,
    input slot_t index_read_data,
    input slot_select_t index_read_uncorrectable,
    input logic [NUM_BANKS-1:0] bank_read_ready,
    input record_t [NUM_BANKS-1:0] bank_response_record,
    input logic [NUM_BANKS-1:0] bank_response_record_error,
    input link_t [NUM_BANKS-1:0] bank_response_link,
    input logic [NUM_BANKS-1:0] bank_response_link_error,
    input logic finish_held,
    input logic held_ready,

    // choice of the followed run, and of the bank, list place and column of its record
    input logic follow_run,
    input logic [BANK_W-1:0] follow_bank,
    input logic [LIST_COUNT_W-1:0] follow_place,
    input logic [COLUMN_W-1:0] follow_column
);

  localparam int SLOT_READ_DELAY = 2;

  logic [RUN_POINTER_W-1:0] fetch_run;
  logic run_done;
  logic [BUFFER_POINTER_W-1:0] run_start;
  logic [BUFFER_POINTER_W-1:0] next_run_start;
  logic [BUFFER_POINTER_W-1:0] buffer_head;
  logic index_read_request;
  logic [CROSSING_W-1:0] index_read_slot;
  logic index_read_valid;
  logic [NUM_BANKS-1:0] bank_read_valid;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] bank_read_entry;
  logic [NUM_BANKS-1:0] bank_reader_quarantine;
  logic buffer_write;
  logic [EVENT_INDEX_W-1:0] buffer_write_address;
  logic [EVENT_CODE_W-1:0] buffer_write_codeword;
  logic run_write;
  logic [RUN_INDEX_W-1:0] run_write_address;
  logic [RUN_CODE_W-1:0] run_write_codeword;
  logic run_cap_drop;
  logic [RUN_INDEX_W-1:0] stage_index;
  logic held_valid;
  list_t [NUM_BANKS-1:0] held_list;
  logic [NUM_BANKS-1:0] held_list_bad;
  column_counts_t held_counts;
  logic held_counts_bad;
  logic store_corrected;
  logic store_uncorrectable;
  logic [RUN_POINTER_W-1:0] copy_run;

  khb_crossing_reader u_reader (
      .clk(clk),
      .rst_n(rst_n),
      .write_ptr(write_ptr),
      .expiry_ptr(expiry_ptr),
      .closed_limit(closed_limit),
      .run_head(run_head),
      .copy_index(copy_run[RUN_INDEX_W-1:0]),
      .fetch_run(fetch_run),
      .fetch_crossing(fetch_crossing),
      .fetch_cap_code(fetch_cap_code),
      .stage_index(stage_index),
      .stage_crossing(stage_crossing),
      .stage_cap_code(stage_cap_code),
      .run_done(run_done),
      .run_start(run_start),
      .next_run_start(next_run_start),
      .buffer_tail(buffer_tail),
      .buffer_head(buffer_head),
      .index_read_request(index_read_request),
      .index_read_slot(index_read_slot),
      .index_read_grant(index_read_grant),
      .index_read_valid(index_read_valid),
      .index_read_data(index_read_data),
      .index_read_uncorrectable(index_read_uncorrectable),
      .bank_read_valid(bank_read_valid),
      .bank_read_entry(bank_read_entry),
      .bank_read_ready(bank_read_ready),
      .bank_response_record(bank_response_record),
      .bank_response_record_error(bank_response_record_error),
      .bank_response_link(bank_response_link),
      .bank_response_link_error(bank_response_link_error),
      .bank_reader_quarantine(bank_reader_quarantine),
      .buffer_write(buffer_write),
      .buffer_write_address(buffer_write_address),
      .buffer_write_codeword(buffer_write_codeword),
      .run_write(run_write),
      .run_write_address(run_write_address),
      .run_write_codeword(run_write_codeword),
      .finish_held(finish_held),
      .held_valid(held_valid),
      .held_ready(held_ready),
      .held_list(held_list),
      .held_list_bad(held_list_bad),
      .held_counts(held_counts),
      .held_counts_bad(held_counts_bad),
      .run_cap_drop(run_cap_drop),
      .store_corrected(store_corrected),
      .store_uncorrectable(store_uncorrectable)
  );

  // reset in the first cycle
  logic initialized;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) begin
      assume (!rst_n);
    end
  end

  // the run table never holds more than NUM_RUNS runs, and its head is never behind a fetch
  always_comb begin
    if (initialized && rst_n) begin
      assume (RUN_POINTER_W'(fetch_run - copy_run) <= RUN_POINTER_W'(run_head - copy_run));
      assume (RUN_POINTER_W'(run_head - copy_run) <= RUN_POINTER_W'(NUM_RUNS));
    end
  end

  // index port, data two cycles after the grant
  logic [SLOT_READ_DELAY-1:0] slot_read_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_read_pipe <= '0;
    end else begin
      slot_read_pipe <= {slot_read_pipe[0], index_read_request && index_read_grant};
    end
  end

  assign index_read_valid = slot_read_pipe[SLOT_READ_DELAY-1];

  // run table, copy pointer moved on by every finished run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_run <= '0;
    end else if (run_done) begin
      copy_run <= copy_run + 1'b1;
    end
  end

  // followed run
  typedef enum logic [2:0] {
    FOLLOW_IDLE,
    FOLLOW_FETCHED,
    FOLLOW_ISSUING,
    FOLLOW_DRAINING,
    FOLLOW_DONE
  } follow_e;

  follow_e stage;
  logic fetch_taken;
  logic [RUN_POINTER_W-1:0] followed_run;
  logic followed_parity;
  logic [LIST_COUNT_W-1:0] followed_place;
  logic [BANK_W-1:0] followed_bank;
  logic [COLUMN_W-1:0] followed_column;
  logic [SLOT_COUNT_W-1:0] column_limit;
  logic counts_trusted;
  logic followed_listed;
  logic run_finishing;
  logic issue_mine;
  logic response_mine;
  logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] listed_count;
  logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] reads_done;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] expected_entry;
  logic [SLOT_COUNT_W:0] column_written;
  logic [RUN_POINTER_W-1:0] staged_run;
  logic followed_load;

  // the staged slot belongs to the run before stage_run
  assign staged_run = u_reader.stage_run - 1'b1;
  assign followed_load = stage == FOLLOW_FETCHED && u_reader.slot_load && staged_run == followed_run;

  assign fetch_taken = index_read_request && index_read_grant;
  assign issue_mine = stage == FOLLOW_ISSUING;
  assign response_mine = u_reader.pipe2.valid && u_reader.pipe2.parity == followed_parity &&
      (stage == FOLLOW_ISSUING || stage == FOLLOW_DRAINING);
  assign run_finishing = stage == FOLLOW_DRAINING && run_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= FOLLOW_IDLE;
    end else begin
      case (stage)
        FOLLOW_IDLE: begin
          if (fetch_taken && follow_run) begin
            stage <= FOLLOW_FETCHED;
          end
        end
        FOLLOW_FETCHED: begin
          if (followed_load) begin
            stage <= FOLLOW_ISSUING;
          end
        end
        FOLLOW_ISSUING: begin
          if (u_reader.issue_retire) begin
            stage <= FOLLOW_DRAINING;
          end
        end
        FOLLOW_DRAINING: begin
          if (run_done) begin
            stage <= FOLLOW_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (stage == FOLLOW_IDLE && fetch_taken && follow_run) begin
      followed_run <= fetch_run;
      followed_bank <= follow_bank;
      followed_place <= follow_place;
      followed_column <= follow_column;
    end
    if (followed_load) begin
      followed_parity <= !u_reader.issue_parity;
      column_limit <= u_reader.slot_data.column_count[followed_column];
      counts_trusted <= !u_reader.slot_info.counts_bad;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        listed_count[bank] <= u_reader.slot_data.list[bank].count;
      end
    end
  end

  assign followed_listed = followed_place < listed_count[followed_bank];

  // walk of the followed run
  always_ff @(posedge clk) begin
    if (followed_load) begin
      reads_done <= '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        expected_entry[bank] <= u_reader.slot_data.list[bank].head;
      end
    end else if (issue_mine) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_read_valid[bank]) begin
          reads_done[bank] <= reads_done[bank] + 1'b1;
        end
      end
    end
    if (response_mine && !followed_load) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (u_reader.pipe2.bank == BANK_W'(bank) && !bank_response_link_error[bank]) begin
          expected_entry[bank] <= bank_response_link[bank].next;
        end
      end
    end
  end

  // the followed record, its read and its response
  logic record_read;
  logic [1:0] record_pipe;
  logic record_response;
  logic record_written;
  logic record_capped;
  logic cap_pulse_due;
  logic [BUFFER_POINTER_W-1:0] record_place;
  logic [EVENT_DATA_W-1:0] response_word;

  assign record_read = issue_mine && followed_listed && bank_read_valid[followed_bank] &&
      reads_done[followed_bank] == followed_place;
  assign record_response = record_pipe[1];
  assign response_word = {
    bank_response_record_error[followed_bank],
    bank_response_link[followed_bank].column,
    bank_response_record[followed_bank]
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_pipe <= '0;
      cap_pulse_due <= 1'b0;
    end else begin
      record_pipe <= {record_pipe[0], record_read};
      cap_pulse_due <= record_response && !buffer_write &&
          !bank_response_link_error[followed_bank];
    end
  end

  always_ff @(posedge clk) begin
    if (followed_load) begin
      record_written <= 1'b0;
      record_capped <= 1'b0;
      column_written <= '0;
    end else begin
      if (record_response && buffer_write) begin
        record_written <= 1'b1;
        record_place <= buffer_head;
      end
      if (record_response && !buffer_write && !bank_response_link_error[followed_bank]) begin
        record_capped <= 1'b1;
      end
      if (response_mine && buffer_write &&
          bank_response_link[u_reader.pipe2.bank].column == followed_column) begin
        column_written <= column_written + 1'b1;
      end
    end
  end

  // Lists are consistent with the column counts of their slot: the followed record is of
  // its column, and the run copies no more records of that column than the slot counts.
  logic record_outstanding;

  assign record_outstanding = followed_listed && !record_written;

  always_comb begin
    if (initialized && rst_n) begin
      if (record_response && !bank_response_link_error[followed_bank]) begin
        assume (bank_response_link[followed_bank].column == followed_column);
      end
      if (stage == FOLLOW_ISSUING || stage == FOLLOW_DRAINING) begin
        if (counts_trusted && followed_listed) begin
          assume ((SLOT_COUNT_W + 2)'(column_written) + (SLOT_COUNT_W + 2)'(record_outstanding) <=
                  (SLOT_COUNT_W + 2)'(column_limit));
        end
      end
    end
  end

  // descriptor of the followed run
  logic [EVENT_COUNT_W-1:0] run_length;
  logic [NUM_COLUMNS-1:0] run_truncated;
  logic run_error;
  logic record_in_run;

  assign {run_length, run_truncated, run_error} = run_write_codeword[RUN_DATA_W-1:0];
  assign record_in_run = BUFFER_POINTER_W'(record_place - run_start) <
      BUFFER_POINTER_W'(run_length);

  always_comb begin
    if (initialized && rst_n) begin
      // nothing read past the list count, and every read follows the links
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (issue_mine && bank_read_valid[bank]) begin
          assert (reads_done[bank] < listed_count[bank]);
          assert (bank_read_entry[bank] == ((response_mine && !bank_response_link_error[bank] &&
                  u_reader.pipe2.bank == BANK_W'(bank)) ? bank_response_link[bank].next :
                  expected_entry[bank]));
        end
      end

      // the response of the followed record is written once, as it came from the bank
      if (record_response && buffer_write) begin
        assert (buffer_write_codeword[EVENT_DATA_W-1:0] == response_word);
        assert (buffer_write_address == buffer_head[EVENT_INDEX_W-1:0]);
      end
      if (cap_pulse_due) begin
        assert (run_cap_drop);
      end

      // the descriptor holds the record, or flags its column
      if (run_finishing) begin
        assert (run_write && run_write_address == followed_run[RUN_INDEX_W-1:0]);
        if (followed_listed) begin
          assert (record_written ? record_in_run : run_truncated[followed_column]);
        end
      end
    end
  end

  // reader state that makes the properties inductive
  logic [NUM_BANKS-1:0] link_error_seen;
  logic [NUM_BANKS-1:0] list_bad;
  logic [EVENT_COUNT_W-1:0] record_offset;
  logic [EVENT_COUNT_W-1:0] kept_issued;
  logic [1:0] kept_inflight;
  logic accumulating;
  logic [RUN_POINTER_W-1:0] runs_open;

  always_ff @(posedge clk) begin
    if (followed_load) begin
      link_error_seen <= '0;
      list_bad <= u_reader.slot_uncorrectable.list;
      kept_issued <= '0;
    end else begin
      if (response_mine && bank_response_link_error[u_reader.pipe2.bank]) begin
        link_error_seen[u_reader.pipe2.bank] <= 1'b1;
      end
      if (issue_mine && u_reader.issue && u_reader.keep) begin
        kept_issued <= kept_issued + 1'b1;
      end
    end
    if (record_response && buffer_write) begin
      record_offset <= u_reader.drain_finish ? '0 : u_reader.copied_length;
    end
  end

  assign kept_inflight = 2'(u_reader.pipe1.valid && u_reader.pipe1.keep &&
      u_reader.pipe1.parity == followed_parity) + 2'(u_reader.pipe2.valid &&
      u_reader.pipe2.keep && u_reader.pipe2.parity == followed_parity);
  assign accumulating = stage == FOLLOW_DRAINING || (stage == FOLLOW_ISSUING && !u_reader.drain_valid);
  assign runs_open = RUN_POINTER_W'(u_reader.slot_valid) + RUN_POINTER_W'(u_reader.store_pending) +
      RUN_POINTER_W'(u_reader.issue_valid) + RUN_POINTER_W'(u_reader.drain_valid);

  always_comb begin
    if (initialized && rst_n) begin
      assert (u_reader.fetch_waiting == (slot_read_pipe != '0) && slot_read_pipe != '1);
      assert (!(u_reader.slot_valid && u_reader.store_pending));
      assert (u_reader.stage_run - copy_run == runs_open);
      assert (RUN_POINTER_W'(fetch_run - u_reader.stage_run) >=
              RUN_POINTER_W'(u_reader.fetch_waiting));
      assert (RUN_POINTER_W'(fetch_run - u_reader.stage_run) <=
              RUN_POINTER_W'(fetch_run - copy_run));
      assert (buffer_head == next_run_start + BUFFER_POINTER_W'(u_reader.copied_length));
      assert (!u_reader.issue_paused || !u_reader.issue_valid ||
              !((u_reader.pipe1.valid && u_reader.pipe1.parity == u_reader.issue_parity) ||
              (u_reader.pipe2.valid && u_reader.pipe2.parity == u_reader.issue_parity)));
      assert (!(u_reader.drain_valid && u_reader.issue_valid &&
                u_reader.drain_parity == u_reader.issue_parity));
      assert (!u_reader.drain_valid || u_reader.issue_valid ||
              u_reader.drain_parity == u_reader.issue_parity);
      assert (!u_reader.pipe1.valid || (u_reader.issue_valid &&
              u_reader.pipe1.parity == u_reader.issue_parity) || (u_reader.drain_valid &&
              u_reader.pipe1.parity == u_reader.drain_parity));
      assert (!u_reader.pipe2.valid || (u_reader.issue_valid &&
              u_reader.pipe2.parity == u_reader.issue_parity) || (u_reader.drain_valid &&
              u_reader.pipe2.parity == u_reader.drain_parity));
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        assert (u_reader.bank_inflight[bank] == ((u_reader.pipe1.valid &&
                u_reader.pipe1.bank == BANK_W'(bank)) || (u_reader.pipe2.valid &&
                u_reader.pipe2.bank == BANK_W'(bank))));
      end
      assert (u_reader.drain_valid || u_reader.issue_valid || (u_reader.copied_length == '0 &&
              u_reader.copied_count == '0 && u_reader.capped_mask == '0 && !u_reader.walk_broken));
      assert (!(u_reader.pipe1.valid && u_reader.pipe2.valid &&
                u_reader.pipe1.bank == u_reader.pipe2.bank));

      case (stage)
        FOLLOW_FETCHED: begin
          assert (RUN_POINTER_W'(followed_run - copy_run) >= RUN_POINTER_W'(u_reader.drain_valid) +
                  RUN_POINTER_W'(u_reader.issue_valid));
          assert (RUN_POINTER_W'(followed_run - copy_run) < RUN_POINTER_W'(fetch_run - copy_run));
        end
        FOLLOW_ISSUING: begin
          assert (u_reader.issue_valid && u_reader.issue_parity == followed_parity);
          assert (followed_run == copy_run + RUN_POINTER_W'(u_reader.drain_valid));
          assert (u_reader.issue_info.counts[followed_column] == column_limit);
          assert (u_reader.issue_info.counts_bad == !counts_trusted);
          assert (u_reader.issue_info.list_bad == list_bad);
          assert (kept_issued == u_reader.issue_count);
          assert (u_reader.issue_count <= u_reader.issue_cap);
          assert (u_reader.issue_cap <= EVENT_COUNT_W'(EVENT_BUFFER_DEPTH));
          for (int bank = 0; bank < NUM_BANKS; bank++) begin
            assert (u_reader.issue_next[bank] == expected_entry[bank]);
            assert ((LIST_COUNT_W + 1)'(reads_done[bank]) +
                    (LIST_COUNT_W + 1)'(u_reader.issue_remaining[bank]) <=
                    (LIST_COUNT_W + 1)'(listed_count[bank]));
            assert (reads_done[bank] + u_reader.issue_remaining[bank] == listed_count[bank] ||
                    list_bad[bank] || link_error_seen[bank]);
          end
          if (u_reader.drain_valid) begin
            assert (column_written == '0 && !record_written && !record_capped &&
                    link_error_seen == '0);
          end
        end
        FOLLOW_DRAINING: begin
          assert (u_reader.drain_valid && u_reader.drain_parity == followed_parity);
          assert (followed_run == copy_run);
          assert (u_reader.drain_info.counts[followed_column] == column_limit);
          assert (u_reader.drain_info.counts_bad == !counts_trusted);
          assert (u_reader.drain_info.list_bad == list_bad);
          assert (!followed_listed || reads_done[followed_bank] > followed_place ||
                  list_bad[followed_bank] || link_error_seen[followed_bank]);
        end
        default: begin
        end
      endcase

      if (stage == FOLLOW_ISSUING || stage == FOLLOW_DRAINING) begin
        assert (kept_issued <= EVENT_COUNT_W'(EVENT_BUFFER_DEPTH));
        assert (!record_pipe[0] || (u_reader.pipe1.valid && u_reader.pipe1.bank == followed_bank &&
                u_reader.pipe1.parity == followed_parity));
        assert (!record_pipe[1] || (u_reader.pipe2.valid && u_reader.pipe2.bank == followed_bank &&
                u_reader.pipe2.parity == followed_parity));
        assert (!(record_written || record_capped || record_pipe != '0) ||
                reads_done[followed_bank] > followed_place);
        assert (!(record_written && record_capped));
        assert (!(record_pipe != '0 && (record_written || record_capped)));
        assert (reads_done[followed_bank] <= followed_place || !followed_listed ||
                record_pipe != '0 || record_written || record_capped ||
                link_error_seen[followed_bank]);
        if (accumulating) begin
          assert (u_reader.copied_count[followed_column] == column_written);
          assert ((EVENT_COUNT_W + 1)'(u_reader.copied_length) +
                  (EVENT_COUNT_W + 1)'(kept_inflight) <= (EVENT_COUNT_W + 1)'(kept_issued));
          assert (!record_written || (record_offset < u_reader.copied_length &&
                  record_place == next_run_start + BUFFER_POINTER_W'(record_offset)));
          assert (!record_capped || u_reader.capped_mask[followed_column]);
          assert (link_error_seen == '0 || u_reader.walk_broken);
        end
      end
    end
  end

  always_comb begin
    if (initialized && rst_n) begin
      cover (run_finishing && followed_listed && record_written && followed_place != '0);
      cover (run_finishing && followed_listed && !record_written);
      cover (run_finishing && finish_held);
    end
  end

endmodule
