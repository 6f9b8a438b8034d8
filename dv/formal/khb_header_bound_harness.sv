module khb_header_bound_harness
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
    input logic ready,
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
    input logic service_valid,
    input logic [WORD_W-1:0] service_data,
    input logic out_credit_event,
    input logic out_credit_service,

    // picks the head that the harness follows
    input logic follow
);

  // The header waits for one free place in the four-word output fifo and then for the three
  // words ahead of it. A full fifo means that the event channel has won at most one cycle in a
  // row, so the service channel takes one of these cycles only when the fifo was not full.
  localparam int HEADER_BOUND = 5;
  localparam int WAIT_W = 4;

  khb_stream_if event_bus ();
  khb_stream_if service_bus ();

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
  logic event_sent;
  logic buffer_corrected;
  logic buffer_uncorrectable;
  logic queue_uncorrectable;
  logic out_valid;
  logic out_channel;
  logic [WORD_W-1:0] out_data;
  logic [1:0] credit_error;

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
      .event_valid(event_bus.valid),
      .event_data(event_bus.data),
      .event_ready(event_bus.ready),
      .event_sent(event_sent),
      .buffer_corrected(buffer_corrected),
      .buffer_uncorrectable(buffer_uncorrectable),
      .queue_uncorrectable(queue_uncorrectable)
  );

  assign service_bus.valid = service_valid;
  assign service_bus.data  = service_data;

  khb_output u_output (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .event_bus(event_bus),
      .service_bus(service_bus),
      .out_valid(out_valid),
      .out_channel(out_channel),
      .out_data(out_data),
      .out_credit_event(out_credit_event),
      .out_credit_service(out_credit_service),
      .credit_error(credit_error)
  );

  // reset in the first cycle
  logic initialized;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  // the queue holds its head until the builder pops it
  logic held_head_valid;
  logic [TAG_W-1:0] held_tag;
  logic [CROSSING_W-1:0] held_crossing;
  logic [WINDOW_W-1:0] held_window_less_one;
  logic [RUN_INDEX_W-1:0] held_first_run;
  logic held_uncorrectable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_head_valid <= 1'b0;
    end else begin
      held_head_valid <= head_valid && !pop;
    end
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
    if (held_head_valid) begin
      assume (head_valid && head_tag == held_tag && head_crossing == held_crossing &&
              head_window_less_one == held_window_less_one &&
              head_first_run == held_first_run && head_uncorrectable == held_uncorrectable);
    end
  end

  // followed head, from the cycle its window is closed and no earlier event is being formed
  typedef enum logic [1:0] {
    FOLLOW_IDLE,
    FOLLOW_WAITING,
    FOLLOW_QUEUED,
    FOLLOW_SENT
  } follow_e;

  follow_e stage;
  logic window_closed;
  logic builder_idle;
  logic start;
  logic word_taken;
  logic counted;
  logic [2:0] ahead;
  logic [WAIT_W-1:0] waited;
  header_word_t expected_header;

  assign window_closed = CROSSING_W'(trigger_ptr - head_crossing) >=
      CROSSING_W'(head_window_less_one);
  assign builder_idle = u_builder.state == '0;
  assign start = stage == FOLLOW_IDLE && follow && rst_n && head_valid && window_closed &&
      builder_idle;
  assign word_taken = event_bus.valid && event_bus.ready;
  assign counted = ready && u_output.event_credit != '0;

  // The trigger pointer never moves a closed window back to open while its trigger waits,
  // because the slot deadline ends every copy long before the pointer could wrap.
  always_comb begin
    if (stage == FOLLOW_WAITING && rst_n) begin
      assume (window_closed);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= FOLLOW_IDLE;
      waited <= '0;
      ahead <= '0;
    end else begin
      case (stage)
        FOLLOW_IDLE: begin
          if (start) begin
            stage <= pop ? FOLLOW_QUEUED : FOLLOW_WAITING;
            ahead <= 3'(u_builder.fifo_count) - 3'(word_taken);
            waited <= WAIT_W'(counted);
          end
        end
        FOLLOW_WAITING: begin
          if (pop) begin
            stage <= FOLLOW_QUEUED;
            ahead <= 3'(u_builder.fifo_count) - 3'(word_taken);
          end
          waited <= waited + WAIT_W'(counted);
        end
        FOLLOW_QUEUED: begin
          if (word_taken) begin
            if (ahead == '0) begin
              stage <= FOLLOW_SENT;
            end else begin
              ahead <= ahead - 1'b1;
            end
          end
          waited <= waited + WAIT_W'(counted);
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      expected_header <= '{
          word_type: WORD_HEADER,
          tag: head_tag,
          crossing: head_crossing,
          window_less_one: head_window_less_one,
          reserved: '0
      };
    end
  end

  // the header is on out_data within the bound, with the fields of its trigger
  logic header_taken;
  logic header_shown;

  assign header_taken = stage == FOLLOW_QUEUED && word_taken && ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_shown <= 1'b0;
    end else begin
      header_shown <= header_taken;
    end
  end

  always_comb begin
    if (initialized && rst_n) begin
      assert (waited <= WAIT_W'(HEADER_BOUND));
      if (header_taken) begin
        assert (event_bus.data == expected_header);
      end
      if (header_shown) begin
        assert (out_valid && !out_channel && out_data == expected_header);
      end
    end
  end

  // Counted cycles still needed at most, from the words ahead of the header and the run of
  // event words that the arbiter has granted. The service word comes once that run reaches
  // seven.
  function automatic logic [WAIT_W-1:0] cycles_left(input logic [2:0] words_ahead,
                                                    input logic [2:0] event_run);
    if (words_ahead == 3'd4) begin
      return event_run == 3'd7 ? WAIT_W'(6) : WAIT_W'(5) + WAIT_W'(event_run >= 3'd3);
    end
    return WAIT_W'(words_ahead) + 1'b1 + WAIT_W'(4'(words_ahead) + 4'(event_run) >= 4'd7);
  endfunction

  // builder and arbiter state that makes the bound inductive
  logic [1:0] header_slot;

  assign header_slot = u_builder.u_word_fifo.read_index + ahead[1:0];

  always_comb begin
    if (initialized && rst_n) begin
      assert (u_builder.fifo_count <= 3'd4);
      assert (2'(u_builder.u_word_fifo.write_index - u_builder.u_word_fifo.read_index) ==
              u_builder.fifo_count[1:0]);
      assert (u_output.event_credit <= OUTPUT_CREDIT_W'(OUTPUT_CREDITS));
      if (u_builder.fifo_count == 3'd4) begin
        assert (u_output.event_run <= 3'd1);
      end
      assert (u_builder.state == '0 || u_builder.state == 2'd1 || u_builder.state == 2'd2);
      if (u_builder.state != 2'd2) begin
        assert (!u_builder.record_pending);
      end
      case (stage)
        FOLLOW_WAITING: begin
          assert (builder_idle && held_head_valid && head_valid);
          assert (expected_header.tag == head_tag && expected_header.crossing == head_crossing &&
                  expected_header.window_less_one == head_window_less_one &&
                  expected_header.word_type == WORD_HEADER && expected_header.reserved == '0);
          assert (waited + cycles_left(3'(u_builder.fifo_count), u_output.event_run) <=
                  WAIT_W'(HEADER_BOUND));
        end
        FOLLOW_QUEUED: begin
          assert (ahead < 3'(u_builder.fifo_count));
          assert (u_builder.u_word_fifo.storage[header_slot] == {1'b0, expected_header});
          assert (waited + cycles_left(ahead, u_output.event_run) <= WAIT_W'(HEADER_BOUND));
        end
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    if (initialized && rst_n) begin
      cover (header_shown && waited == WAIT_W'(HEADER_BOUND));
    end
  end

endmodule
