module khb_event_builder
  import khb_pkg::*;
#(
    localparam int RUN_POINTER_W = RUN_INDEX_W + 1,
    localparam int BUFFER_POINTER_W = EVENT_INDEX_W + 1,
    localparam int EVENT_DATA_W = 1 + COLUMN_W + RECORD_W,
    localparam int EVENT_CODE_W = EVENT_DATA_W + secded_check_width(EVENT_DATA_W),
    localparam int RUN_DATA_W = EVENT_COUNT_W + NUM_COLUMNS + 1,
    localparam int RUN_CODE_W = RUN_DATA_W + secded_check_width(RUN_DATA_W)
) (
    input logic clk,
    input logic rst_n,
    input logic [CROSSING_W-1:0] trigger_ptr,

    // oldest trigger
    input logic head_valid,
    input logic [TAG_W-1:0] head_tag,
    input logic [CROSSING_W-1:0] head_crossing,
    input logic [WINDOW_W-1:0] head_window_less_one,
    input logic [RUN_INDEX_W-1:0] head_first_run,
    input logic head_uncorrectable,
    output logic pop,
    output logic [TRIGGER_INDEX_W:0] events_open,
    input logic trigger_loss,

    // run table
    input logic [RUN_POINTER_W-1:0] run_tail,
    input logic [RUN_POINTER_W-1:0] copy_run,
    output logic [RUN_INDEX_W-1:0] start_run,
    input logic [BUFFER_POINTER_W-1:0] start_value,
    output logic release_valid,
    output logic [RUN_INDEX_W-1:0] release_first_run,
    output logic [WINDOW_W:0] release_count,

    // descriptor and event buffer reads
    output logic run_read,
    output logic [RUN_INDEX_W-1:0] run_read_address,
    input logic [RUN_CODE_W-1:0] run_read_codeword,
    output logic buffer_read,
    output logic [EVENT_INDEX_W-1:0] buffer_read_address,
    input logic [EVENT_CODE_W-1:0] buffer_read_codeword,

    // event words
    output logic event_valid,
    output logic [WORD_W-1:0] event_data,
    input logic event_ready,

    output logic event_sent,
    output logic [BUFFER_COUNT_W-1:0] buffer_corrected,
    output logic [BUFFER_COUNT_W-1:0] buffer_uncorrectable,
    output logic queue_uncorrectable
);

  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    STATE_HEADER,
    STATE_SUMMARY,
    STATE_RECORDS
  } state_e;

  state_e state;

  // event on the output
  logic [TAG_W-1:0] event_tag;
  logic [WINDOW_W-1:0] event_window_less_one;
  logic [RUN_INDEX_W-1:0] event_first_run;
  logic event_uncorrectable;
  logic [WINDOW_W:0] event_window;
  logic lost_pending;

  assign event_window = {1'b0, event_window_less_one} + 1'b1;

  // output fifo
  logic fifo_push;
  logic fifo_push_last;
  logic [WORD_W-1:0] fifo_push_data;
  logic [WORD_W-1:0] fifo_pop_data;
  logic fifo_pop_last;
  logic fifo_empty;
  logic fifo_full;
  logic unused_fifo_full;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic fifo_room;
  logic word_handed;
  logic record_pending;
  logic record_last_pending;

  assign fifo_room = fifo_count + FIFO_COUNT_W'(record_pending) < FIFO_COUNT_W'(FIFO_DEPTH);

  // completion of a run, from its place between the oldest run and the copy pointer
  function automatic logic run_complete(input logic [RUN_INDEX_W-1:0] run,
                                        input logic [RUN_POINTER_W-1:0] tail,
                                        input logic [RUN_POINTER_W-1:0] copy);
    logic [  RUN_INDEX_W-1:0] run_place;
    logic [RUN_POINTER_W-1:0] copied;
    run_place = run - tail[RUN_INDEX_W-1:0];
    copied = copy - tail;
    return RUN_POINTER_W'(run_place) < copied;
  endfunction

  // header
  logic [CROSSING_W-1:0] head_age;
  logic head_closed;
  logic header_push;

  assign head_age = trigger_ptr - head_crossing;
  assign head_closed = head_age >= CROSSING_W'(head_window_less_one) || run_complete(
      head_first_run + RUN_INDEX_W'(head_window_less_one), run_tail, copy_run
  );
  assign header_push = state == STATE_HEADER && head_valid && head_closed && fifo_room;

  // The descriptors of the next event are read while the records of the current one are
  // still being sent, so the summary follows its header without a gap. The lookup works on
  // the queue head until that event has its header, then on the latched event.
  logic lookup_active;
  logic [RUN_INDEX_W-1:0] lookup_first_run;
  logic [WINDOW_W:0] lookup_window;
  logic [WINDOW_W:0] lookup_issued;
  logic [WINDOW_W:0] lookup_returned;
  logic [WINDOW_W-1:0] lookup_slot;
  logic lookup_pending;
  logic lookup_done;
  logic [RUN_INDEX_W-1:0] lookup_run;
  logic [WINDOW_MAX-1:0][EVENT_COUNT_W-1:0] lookup_length;
  logic [EVENT_COUNT_W-1:0] lookup_count;
  logic [NUM_COLUMNS-1:0] lookup_truncated;
  logic lookup_error;

  always_comb begin
    if (state == STATE_SUMMARY) begin
      lookup_active = 1'b1;
      lookup_first_run = event_first_run;
      lookup_window = event_window;
    end else begin
      lookup_active = head_valid;
      lookup_first_run = head_first_run;
      lookup_window = {1'b0, head_window_less_one} + 1'b1;
    end
  end

  assign lookup_run = lookup_first_run + RUN_INDEX_W'(lookup_issued);
  assign lookup_done = lookup_returned == lookup_window;
  assign run_read = lookup_active && lookup_issued != lookup_window && run_complete(
      lookup_run, run_tail, copy_run
  );
  assign run_read_address = lookup_run;

  logic [RUN_DATA_W-1:0] run_word;
  logic run_word_corrected;
  logic run_word_uncorrectable;
  logic [EVENT_COUNT_W-1:0] word_length;
  logic [NUM_COLUMNS-1:0] word_truncated;
  logic word_error;

  khb_secded_decode #(
      .DATA_W(RUN_DATA_W)
  ) u_run_decode (
      .codeword(run_read_codeword),
      .data(run_word),
      .corrected(run_word_corrected),
      .uncorrectable(run_word_uncorrectable)
  );

  // A descriptor that cannot be decoded gives no records and flags every column, because
  // its length and mask cannot be trusted.
  always_comb begin
    {word_length, word_truncated, word_error} = run_word;
    if (run_word_uncorrectable) begin
      word_length = '0;
      word_truncated = '1;
      word_error = 1'b1;
    end
  end

  // summary
  logic summary_push;
  summary_word_t summary_word;

  assign summary_push = state == STATE_SUMMARY && lookup_done && fifo_room;

  always_comb begin
    summary_word = '0;
    summary_word.word_type = WORD_SUMMARY;
    summary_word.tag = event_tag;
    summary_word.uncorrectable = event_uncorrectable || lookup_error;
    summary_word.trigger_lost = lost_pending || trigger_loss;
    summary_word.record_count = lookup_count;
    summary_word.truncated = lookup_truncated;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_issued   <= '0;
      lookup_returned <= '0;
      lookup_pending  <= 1'b0;
    end else begin
      lookup_pending <= run_read;
      if (summary_push) begin
        lookup_issued   <= '0;
        lookup_returned <= '0;
      end else begin
        if (run_read) begin
          lookup_issued <= lookup_issued + 1'b1;
        end
        if (lookup_pending) begin
          lookup_returned <= lookup_returned + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    lookup_slot <= lookup_issued[WINDOW_W-1:0];
    if (summary_push || (lookup_returned == '0 && !lookup_pending)) begin
      lookup_count <= '0;
      lookup_truncated <= '0;
      lookup_error <= 1'b0;
    end else if (lookup_pending) begin
      lookup_length[lookup_slot] <= word_length;
      lookup_count <= lookup_count + word_length;
      lookup_truncated <= lookup_truncated | word_truncated;
      lookup_error <= lookup_error || word_error;
    end
  end

  // records
  logic [WINDOW_MAX-1:0][EVENT_COUNT_W-1:0] run_length;
  logic [EVENT_COUNT_W-1:0] records_left;
  logic [WINDOW_W:0] record_run;
  logic [EVENT_COUNT_W-1:0] record_index;
  logic [EVENT_COUNT_W-1:0] current_length;
  logic records_done;
  logic record_step;

  assign start_run = event_first_run + RUN_INDEX_W'(record_run);
  assign current_length = run_length[record_run[WINDOW_W-1:0]];
  assign records_done = state == STATE_RECORDS && record_run == event_window;
  assign buffer_read = state == STATE_RECORDS && !records_done && record_index != current_length &&
      fifo_room;
  assign buffer_read_address = EVENT_INDEX_W'(start_value + BUFFER_POINTER_W'(record_index));
  assign record_step = state == STATE_RECORDS && !records_done &&
      (record_index == current_length || (buffer_read && record_index + 1'b1 == current_length));

  logic [EVENT_DATA_W-1:0] buffer_word;
  logic buffer_word_corrected;
  logic buffer_word_uncorrectable;
  record_word_t record_word;

  khb_secded_decode #(
      .DATA_W(EVENT_DATA_W)
  ) u_buffer_decode (
      .codeword(buffer_read_codeword),
      .data(buffer_word),
      .corrected(buffer_word_corrected),
      .uncorrectable(buffer_word_uncorrectable)
  );

  always_comb begin
    record_word = '0;
    record_word.word_type = WORD_RECORD;
    {record_word.uncorrectable, record_word.column, record_word.record} = buffer_word;
    if (buffer_word_uncorrectable) begin
      record_word.uncorrectable = 1'b1;
    end
  end

  // The queue entry is taken with the header. The event stays open, and keeps its place
  // in the queue limit, until its last word has been handed to the output.
  assign pop = header_push;
  assign release_valid = records_done;
  assign release_first_run = event_first_run;
  assign release_count = event_window;

  // state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_HEADER;
      record_run <= '0;
      record_index <= '0;
      records_left <= '0;
      record_pending <= 1'b0;
      record_last_pending <= 1'b0;
    end else begin
      record_pending <= buffer_read;
      record_last_pending <= buffer_read && records_left == EVENT_COUNT_W'(1);
      case (state)
        STATE_HEADER: begin
          if (header_push) begin
            state <= STATE_SUMMARY;
          end
        end
        STATE_SUMMARY: begin
          if (summary_push) begin
            state <= STATE_RECORDS;
            record_run <= '0;
            record_index <= '0;
            records_left <= lookup_count;
          end
        end
        default: begin
          if (buffer_read) begin
            records_left <= records_left - 1'b1;
          end
          if (records_done) begin
            state <= STATE_HEADER;
          end else if (record_step) begin
            record_run   <= record_run + 1'b1;
            record_index <= '0;
          end else if (buffer_read) begin
            record_index <= record_index + 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (header_push) begin
      event_tag <= head_tag;
      event_window_less_one <= head_window_less_one;
      event_first_run <= head_first_run;
      event_uncorrectable <= head_uncorrectable;
    end
    if (summary_push) begin
      run_length <= lookup_length;
    end
  end

  // output fifo
  always_comb begin
    fifo_push = header_push || summary_push || record_pending;
    fifo_push_last = (summary_push && lookup_count == '0) || record_last_pending;
    if (header_push) begin
      fifo_push_data = header_word_t'{
          word_type: WORD_HEADER,
          tag: head_tag,
          crossing: head_crossing,
          window_less_one: head_window_less_one,
          reserved: '0
      };
    end else if (summary_push) begin
      fifo_push_data = summary_word;
    end else begin
      fifo_push_data = record_word;
    end
  end

  khb_fifo #(
      .WIDTH(WORD_W + 1),
      .DEPTH(FIFO_DEPTH)
  ) u_word_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(fifo_push),
      .push_data({fifo_push_last, fifo_push_data}),
      .pop(word_handed),
      .pop_data({fifo_pop_last, fifo_pop_data}),
      .empty(fifo_empty),
      .full(fifo_full),
      .count(fifo_count)
  );

  assign event_valid = !fifo_empty;
  assign event_data = fifo_pop_data;
  assign word_handed = event_valid && event_ready;
  assign unused_fifo_full = fifo_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_open  <= '0;
      lost_pending <= 1'b0;
    end else begin
      if (header_push && !(word_handed && fifo_pop_last)) begin
        events_open <= events_open + 1'b1;
      end else if (!header_push && word_handed && fifo_pop_last) begin
        events_open <= events_open - 1'b1;
      end
      if (summary_push) begin
        lost_pending <= 1'b0;
      end else if (trigger_loss) begin
        lost_pending <= 1'b1;
      end
    end
  end

  // pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_sent <= 1'b0;
      buffer_corrected <= '0;
      buffer_uncorrectable <= '0;
      queue_uncorrectable <= 1'b0;
    end else begin
      event_sent <= word_handed && event_data[WORD_W-1-:WORD_TYPE_W] == WORD_SUMMARY;
      buffer_corrected <= BUFFER_COUNT_W'(lookup_pending && run_word_corrected) +
          BUFFER_COUNT_W'(record_pending && buffer_word_corrected);
      buffer_uncorrectable <= BUFFER_COUNT_W'(lookup_pending && run_word_uncorrectable) +
          BUFFER_COUNT_W'(record_pending && buffer_word_uncorrectable);
      queue_uncorrectable <= header_push && head_uncorrectable;
    end
  end

endmodule
