module khb_builder_send_checker
  import khb_pkg::*;
#(
    localparam int BUFFER_POINTER_W = EVENT_INDEX_W + 1,
    localparam int EVENT_DATA_W = 1 + COLUMN_W + RECORD_W,
    localparam int EVENT_CODE_W = EVENT_DATA_W + secded_check_width(EVENT_DATA_W),
    localparam int RUN_DATA_W = EVENT_COUNT_W + NUM_COLUMNS + 1,
    localparam int RUN_CODE_W = RUN_DATA_W + secded_check_width(RUN_DATA_W)
) (
    input logic clk,
    input logic rst_n,
    input logic pop,
    input logic [RUN_INDEX_W-1:0] head_first_run,
    input logic [WINDOW_W-1:0] head_window_less_one,
    input logic summary_push,
    input logic run_read,
    input logic [RUN_CODE_W-1:0] run_read_codeword,
    input logic [RUN_INDEX_W-1:0] start_run,
    input logic [BUFFER_POINTER_W-1:0] start_value,
    input logic buffer_read,
    input logic [EVENT_INDEX_W-1:0] buffer_read_address,
    input logic [EVENT_CODE_W-1:0] buffer_read_codeword,
    input logic release_valid,
    input logic fifo_push,
    input logic fifo_full,
    input logic [WORD_W-1:0] fifo_push_data
);

  // A clock edge can come at time zero, before reset has been applied, so the checks wait
  // for the first reset cycle.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // descriptor lengths, in the order the builder looks them up
  logic [RUN_DATA_W-1:0] run_word;
  logic run_word_corrected;
  logic run_word_uncorrectable;
  logic [EVENT_COUNT_W-1:0] looked_up_length;
  logic lookup_returning;
  logic [WINDOW_W:0] lookups_returned;
  logic [WINDOW_MAX-1:0][EVENT_COUNT_W-1:0] lookup_lengths;
  logic unused_run_word;

  khb_secded_decode #(
      .DATA_W(RUN_DATA_W)
  ) u_run_decode (
      .codeword(run_read_codeword),
      .data(run_word),
      .corrected(run_word_corrected),
      .uncorrectable(run_word_uncorrectable)
  );

  assign looked_up_length = run_word_uncorrectable ? '0 : run_word[RUN_DATA_W-1-:EVENT_COUNT_W];
  assign unused_run_word  = ^{run_word_corrected, run_word[RUN_DATA_W-EVENT_COUNT_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_returning <= 1'b0;
      lookups_returned <= '0;
    end else begin
      lookup_returning <= run_read;
      if (summary_push) begin
        lookups_returned <= '0;
      end else if (lookup_returning) begin
        lookups_returned <= lookups_returned + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_returning && !summary_push) begin
      lookup_lengths[lookups_returned[WINDOW_W-1:0]] <= looked_up_length;
    end
  end

  // reads of the event being sent, per run of its window
  logic [RUN_INDEX_W-1:0] event_first_run;
  logic [WINDOW_W:0] event_window;
  logic [WINDOW_MAX-1:0][EVENT_COUNT_W-1:0] event_lengths;
  logic [WINDOW_MAX-1:0][EVENT_COUNT_W-1:0] event_reads;
  logic [RUN_INDEX_W-1:0] read_place;
  logic [WINDOW_W-1:0] read_slot;
  logic read_in_window;
  logic [WINDOW_MAX-1:0] runs_complete;

  assign read_place = start_run - event_first_run;
  assign read_slot = read_place[WINDOW_W-1:0];
  assign read_in_window = read_place < RUN_INDEX_W'(event_window);

  always_ff @(posedge clk) begin
    if (pop) begin
      event_first_run <= head_first_run;
      event_window <= {1'b0, head_window_less_one} + 1'b1;
    end
    if (summary_push) begin
      event_lengths <= lookup_lengths;
      event_reads   <= '0;
    end else if (buffer_read && read_in_window) begin
      event_reads[read_slot] <= event_reads[read_slot] + 1'b1;
    end
  end

  always_comb begin
    for (int slot = 0; slot < WINDOW_MAX; slot++) begin
      runs_complete[slot] = (WINDOW_W + 1)'(slot) >= event_window ||
          event_reads[slot] == event_lengths[slot];
    end
  end

  // the record word handed to the output fifo
  logic [EVENT_DATA_W-1:0] buffer_word;
  logic buffer_word_corrected;
  logic buffer_word_uncorrectable;
  logic record_returning;
  logic unused_buffer_word;
  record_word_t expected_word;

  khb_secded_decode #(
      .DATA_W(EVENT_DATA_W)
  ) u_buffer_decode (
      .codeword(buffer_read_codeword),
      .data(buffer_word),
      .corrected(buffer_word_corrected),
      .uncorrectable(buffer_word_uncorrectable)
  );

  assign unused_buffer_word = buffer_word_corrected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_returning <= 1'b0;
    end else begin
      record_returning <= buffer_read;
    end
  end

  always_comb begin
    expected_word = '0;
    expected_word.word_type = WORD_RECORD;
    {expected_word.uncorrectable, expected_word.column, expected_word.record} = buffer_word;
    expected_word.uncorrectable = expected_word.uncorrectable || buffer_word_uncorrectable;
  end

  // every run of the window is read once, record by record from its start
  record_read_in_its_run :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      buffer_read |-> read_in_window && event_reads[read_slot] < event_lengths[read_slot] &&
      buffer_read_address == EVENT_INDEX_W'(start_value + BUFFER_POINTER_W'(event_reads[read_slot])));

  event_reads_every_record :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_valid |-> runs_complete == '1);

  record_word_handed_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      record_returning |-> fifo_push && !fifo_full && fifo_push_data == expected_word);

endmodule

bind khb_event_builder khb_builder_send_checker u_send_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pop(pop),
    .head_first_run(head_first_run),
    .head_window_less_one(head_window_less_one),
    .summary_push(summary_push),
    .run_read(run_read),
    .run_read_codeword(run_read_codeword),
    .start_run(start_run),
    .start_value(start_value),
    .buffer_read(buffer_read),
    .buffer_read_address(buffer_read_address),
    .buffer_read_codeword(buffer_read_codeword),
    .release_valid(release_valid),
    .fifo_push(fifo_push),
    .fifo_full(fifo_full),
    .fifo_push_data(fifo_push_data)
);
