module khb_builder_send_harness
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
    input logic head_valid,
    input logic [TAG_W-1:0] head_tag,
    input logic [CROSSING_W-1:0] head_crossing,
    input logic [WINDOW_W-1:0] head_window_less_one,
    input logic [RUN_INDEX_W-1:0] head_first_run,
    input logic head_uncorrectable,
    input logic trigger_loss,
    input logic [RUN_POINTER_W-1:0] run_tail,
    input logic [RUN_POINTER_W-1:0] copy_run,
    input logic [BUFFER_POINTER_W-1:0] start_value,
    input logic [RUN_CODE_W-1:0] run_read_codeword,
    input logic [EVENT_CODE_W-1:0] buffer_read_codeword,
    input logic event_ready,

    // picks the event that the harness follows
    input logic follow
);

  logic pop;
  logic [TRIGGER_INDEX_W:0] events_open;
  logic [RUN_INDEX_W-1:0] start_run;
  logic release_valid;
  logic [RUN_INDEX_W-1:0] release_first_run;
  logic [WINDOW_W:0] release_count;
  logic run_read;
  logic [RUN_INDEX_W-1:0] run_read_address;
  logic buffer_read;
  logic [EVENT_INDEX_W-1:0] buffer_read_address;
  logic event_valid;
  logic [WORD_W-1:0] event_data;
  logic event_sent;
  logic buffer_corrected;
  logic buffer_uncorrectable;
  logic queue_uncorrectable;

  khb_event_builder u_builder (
      .clk(clk),
      .rst_n(rst_n),
      .trigger_ptr(trigger_ptr),
      .head_valid(head_valid),
      .head_tag(head_tag),
      .head_crossing(head_crossing),
      .head_window_less_one(head_window_less_one),
      .head_first_run(head_first_run),
      .head_uncorrectable(head_uncorrectable),
      .pop(pop),
      .events_open(events_open),
      .trigger_loss(trigger_loss),
      .run_tail(run_tail),
      .copy_run(copy_run),
      .start_run(start_run),
      .start_value(start_value),
      .release_valid(release_valid),
      .release_first_run(release_first_run),
      .release_count(release_count),
      .run_read(run_read),
      .run_read_address(run_read_address),
      .run_read_codeword(run_read_codeword),
      .buffer_read(buffer_read),
      .buffer_read_address(buffer_read_address),
      .buffer_read_codeword(buffer_read_codeword),
      .event_valid(event_valid),
      .event_data(event_data),
      .event_ready(event_ready),
      .event_sent(event_sent),
      .buffer_corrected(buffer_corrected),
      .buffer_uncorrectable(buffer_uncorrectable),
      .queue_uncorrectable(queue_uncorrectable)
  );

  // reset in the first cycle
  logic initialized;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  // followed record, fixed for the whole trace: its run, the run's descriptor and start, and
  // its place and word in the event buffer
  logic [RUN_INDEX_W-1:0] followed_run;
  logic [EVENT_COUNT_W-1:0] followed_length;
  logic [NUM_COLUMNS-1:0] followed_truncated;
  logic followed_error;
  logic [BUFFER_POINTER_W-1:0] followed_start;
  logic [EVENT_COUNT_W-1:0] followed_index;
  logic [EVENT_DATA_W-1:0] followed_word;
  logic [EVENT_INDEX_W-1:0] followed_address;

  always_ff @(posedge clk) begin
    followed_run <= followed_run;
    followed_length <= followed_length;
    followed_truncated <= followed_truncated;
    followed_error <= followed_error;
    followed_start <= followed_start;
    followed_index <= followed_index;
    followed_word <= followed_word;
  end

  assign followed_address = EVENT_INDEX_W'(followed_start + BUFFER_POINTER_W'(followed_index));

  logic [RUN_CODE_W-1:0] descriptor_codeword;
  logic [EVENT_CODE_W-1:0] word_codeword;

  khb_secded_encode #(
      .DATA_W(RUN_DATA_W)
  ) u_descriptor_encode (
      .data({followed_length, followed_truncated, followed_error}),
      .codeword(descriptor_codeword)
  );

  khb_secded_encode #(
      .DATA_W(EVENT_DATA_W)
  ) u_word_encode (
      .data(followed_word),
      .codeword(word_codeword)
  );

  // run table and memories: the run and its record read back as they were written
  logic run_read_done;
  logic [RUN_INDEX_W-1:0] run_read_done_address;
  logic buffer_read_done;
  logic [EVENT_INDEX_W-1:0] buffer_read_done_address;
  logic held_head_valid;
  logic [TAG_W-1:0] held_tag;
  logic [CROSSING_W-1:0] held_crossing;
  logic [WINDOW_W-1:0] held_window_less_one;
  logic [RUN_INDEX_W-1:0] held_first_run;
  logic held_uncorrectable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_read_done <= 1'b0;
      buffer_read_done <= 1'b0;
      held_head_valid <= 1'b0;
    end else begin
      run_read_done <= run_read;
      buffer_read_done <= buffer_read;
      held_head_valid <= head_valid && !pop;
    end
    run_read_done_address <= run_read_address;
    buffer_read_done_address <= buffer_read_address;
    held_tag <= head_tag;
    held_crossing <= head_crossing;
    held_window_less_one <= head_window_less_one;
    held_first_run <= head_first_run;
    held_uncorrectable <= head_uncorrectable;
  end

  always_comb begin
    if (!initialized) begin
      assume (!rst_n);
    end
    assume (followed_length <= EVENT_COUNT_W'(EVENT_BUFFER_DEPTH));
    assume (followed_index < followed_length);
    if (run_read_done && run_read_done_address == followed_run) begin
      assume (run_read_codeword == descriptor_codeword);
    end
    if (start_run == followed_run) begin
      assume (start_value == followed_start);
    end
    if (buffer_read_done && buffer_read_done_address == followed_address) begin
      assume (buffer_read_codeword == word_codeword);
    end
    if (held_head_valid) begin
      assume (head_valid && head_tag == held_tag && head_crossing == held_crossing &&
              head_window_less_one == held_window_less_one &&
              head_first_run == held_first_run && head_uncorrectable == held_uncorrectable);
    end
  end

  // followed event, one whose window covers the followed run
  logic [RUN_INDEX_W-1:0] head_place;
  logic covered;
  logic tracking;
  logic [RUN_INDEX_W-1:0] event_place;
  logic [WINDOW_W:0] event_window;
  logic record_read;
  logic [1:0] reads;

  assign head_place = followed_run - head_first_run;
  assign covered = head_place <= RUN_INDEX_W'(head_window_less_one);
  assign record_read = tracking && buffer_read && start_run == followed_run &&
      buffer_read_address == followed_address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      reads <= '0;
    end else if (!tracking) begin
      if (pop && covered && follow) begin
        tracking <= 1'b1;
        reads <= '0;
      end
    end else begin
      if (release_valid) begin
        tracking <= 1'b0;
      end
      if (record_read) begin
        reads <= reads + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking && pop && covered && follow) begin
      event_place <= head_place;
      event_window <= {1'b0, head_window_less_one} + 1'b1;
    end
  end

  // the record word through the output fifo
  typedef enum logic [1:0] {
    WORD_IDLE,
    WORD_PENDING,
    WORD_QUEUED
  } word_e;

  word_e word_stage;
  logic [2:0] ahead;
  logic word_handed;
  logic word_leaves;
  record_word_t expected_word;

  assign word_handed = event_valid && event_ready;
  assign word_leaves = word_stage == WORD_QUEUED && word_handed && ahead == '0;

  always_comb begin
    expected_word = '0;
    expected_word.word_type = WORD_RECORD;
    {expected_word.uncorrectable, expected_word.column, expected_word.record} = followed_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_stage <= WORD_IDLE;
      ahead <= '0;
    end else begin
      case (word_stage)
        WORD_IDLE: begin
          if (record_read) begin
            word_stage <= WORD_PENDING;
          end
        end
        WORD_PENDING: begin
          word_stage <= WORD_QUEUED;
          ahead <= 3'(u_builder.fifo_count) - 3'(word_handed);
        end
        default: begin
          if (word_leaves) begin
            word_stage <= WORD_IDLE;
          end else if (word_handed) begin
            ahead <= ahead - 1'b1;
          end
        end
      endcase
    end
  end

  // every event whose window covers the run sends the record once, with its word
  always_comb begin
    if (initialized && rst_n) begin
      assert (reads <= 2'd1);
      if (tracking && release_valid) begin
        assert (reads == 2'd1);
      end
      if (word_stage == WORD_PENDING) begin
        assert (!u_builder.u_word_fifo.full && u_builder.fifo_push &&
                u_builder.fifo_push_data == expected_word);
      end
      if (word_leaves) begin
        assert (event_data == expected_word);
      end
    end
  end

  // builder state that makes the properties inductive
  logic [RUN_INDEX_W-1:0] lookup_place;
  logic [1:0] word_slot;

  assign lookup_place = followed_run - u_builder.lookup_first_run;
  assign word_slot = u_builder.u_word_fifo.read_index + ahead[1:0];

  always_comb begin
    if (initialized && rst_n) begin
      assert (u_builder.state == '0 || u_builder.state == 2'd1 || u_builder.state == 2'd2);
      assert (u_builder.lookup_issued == u_builder.lookup_returned +
              (WINDOW_W + 1)'(u_builder.lookup_pending));
      assert (u_builder.lookup_pending == run_read_done);
      assert (u_builder.record_pending == buffer_read_done);
      assert (u_builder.lookup_issued <= u_builder.lookup_window);
      if (u_builder.lookup_pending) begin
        assert (u_builder.lookup_slot == u_builder.lookup_returned[WINDOW_W-1:0]);
        assert (run_read_done_address == u_builder.lookup_first_run +
                RUN_INDEX_W'(u_builder.lookup_returned));
      end
      if (u_builder.state != 2'd1 && !head_valid) begin
        assert (u_builder.lookup_issued == '0);
      end
      if (lookup_place < RUN_INDEX_W'(u_builder.lookup_returned)) begin
        assert (u_builder.lookup_length[lookup_place[WINDOW_W-1:0]] == followed_length);
      end
      if (u_builder.state != 2'd2) begin
        assert (!u_builder.record_pending);
      end
      assert (4'(u_builder.fifo_count) + 4'(u_builder.record_pending) <= 4'd4);
      assert (2'(u_builder.u_word_fifo.write_index - u_builder.u_word_fifo.read_index) ==
              u_builder.fifo_count[1:0]);

      if (tracking) begin
        assert (u_builder.state != '0);
        assert (u_builder.event_first_run == followed_run - event_place);
        assert (event_window == {1'b0, u_builder.event_window_less_one} + 1'b1);
        assert (event_place < RUN_INDEX_W'(event_window));
        if (u_builder.state == 2'd1) begin
          assert (reads == '0);
        end else begin
          assert (u_builder.run_length[event_place[WINDOW_W-1:0]] == followed_length);
          assert (u_builder.record_run <= event_window);
          if (u_builder.record_run != event_window) begin
            assert (u_builder.record_index <= u_builder.current_length);
          end
          assert (reads == 2'((RUN_INDEX_W'(u_builder.record_run) > event_place) ||
                  (RUN_INDEX_W'(u_builder.record_run) == event_place &&
                   u_builder.record_index > followed_index)));
        end
      end

      case (word_stage)
        WORD_PENDING: begin
          assert (buffer_read_done && buffer_read_done_address == followed_address);
        end
        WORD_QUEUED: begin
          assert (ahead < 3'(u_builder.fifo_count));
          assert (u_builder.u_word_fifo.storage[word_slot][WORD_W-1:0] == expected_word);
        end
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    if (initialized && rst_n) begin
      cover (tracking && release_valid && followed_index != '0);
      cover (word_leaves);
    end
  end

endmodule
