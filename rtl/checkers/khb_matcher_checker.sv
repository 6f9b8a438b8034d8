module khb_matcher_checker
  import khb_pkg::*;
#(
    localparam int RUN_POINTER_W = RUN_INDEX_W + 1,
    localparam int BUFFER_POINTER_W = EVENT_INDEX_W + 1,
    localparam int USE_W = 3,
    localparam int CAP_CODE_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic trigger_accept,
    input logic [TAG_W-1:0] trigger_tag,
    input logic [CROSSING_W-1:0] trigger_ptr,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic event_valid,
    input logic event_ready,
    input logic [WORD_W-1:0] event_data,
    input logic queue_uncorrectable,
    input logic [NUM_RUNS-1:0][USE_W-1:0] run_use,
    input logic [NUM_RUNS-1:0] run_decrement,
    input logic create,
    input logic [RUN_INDEX_W-1:0] create_first_run,
    input logic [WINDOW_W-1:0] create_window_less_one,
    input logic [NUM_RUNS-1:0][CAP_CODE_W-1:0] run_cap_code,
    input logic [RUN_POINTER_W-1:0] run_head,
    input logic [RUN_POINTER_W-1:0] run_tail,
    input logic [RUN_POINTER_W-1:0] copy_run,
    input logic [RUN_POINTER_W-1:0] fetch_run,
    input logic [CROSSING_W-1:0] expiry_ptr,
    input logic [RUN_POINTER_W-1:0] gate_run,
    input logic gate_pending,
    input logic [CROSSING_W-1:0] gate_crossing,
    input logic [RUN_POINTER_W-1:0] held_count,
    input logic release_ready,
    input logic release_hold,
    input logic hold_taken,
    input logic run_done,
    input logic finish_held,
    input logic held_valid,
    input logic held_ready,
    input logic [BUFFER_POINTER_W-1:0] buffer_head,
    input logic [BUFFER_POINTER_W-1:0] buffer_tail,
    input logic buffer_write,
    input logic [NUM_BANKS-1:0] bank_read_valid,
    input logic [NUM_BANKS-1:0] bank_read_ready,
    input logic [NUM_BANKS-1:0] bank_response_valid,
    input logic index_read_request,
    input logic index_read_grant,
    input logic index_read_valid
);

  localparam int EXPECT_DEPTH = 2 * TRIGGER_DEPTH;
  localparam int EXPECT_W = $clog2(EXPECT_DEPTH);

  // accepted triggers in order
  logic [TAG_W-1:0] expected_tag[EXPECT_DEPTH];
  logic [CROSSING_W-1:0] expected_crossing[EXPECT_DEPTH];
  logic [EXPECT_W-1:0] expect_write;
  logic [EXPECT_W-1:0] expect_read;
  logic [EXPECT_W:0] outstanding;
  logic in_event;
  logic [EVENT_COUNT_W-1:0] records_expected;
  logic queue_upset_seen;

  // A clock edge can come at time zero, before reset has been applied, so the checks wait
  // for the first reset cycle.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // A check that looks back n cycles waits until rst_n has been high for n cycles, because the
  // reader still shows the state from before the reset during a reset cycle.
  logic [1:0] running;

  always_ff @(posedge clk) begin
    running <= {running[0], rst_n};
  end

  logic word_taken;
  word_type_e word_type;
  header_word_t header;
  summary_word_t summary;
  logic header_out;
  logic summary_out;
  logic [BUFFER_POINTER_W-1:0] buffer_used;
  logic unused_header;

  assign word_taken = event_valid && event_ready;
  assign word_type = word_type_e'(event_data[WORD_W-1-:WORD_TYPE_W]);
  assign header = header_word_t'(event_data);
  assign summary = summary_word_t'(event_data);
  assign header_out = word_taken && word_type == WORD_HEADER;
  assign summary_out = word_taken && word_type == WORD_SUMMARY;
  assign buffer_used = buffer_head - buffer_tail;
  assign unused_header = ^{
      header.word_type,
      header.window_less_one,
      header.reserved,
      summary.word_type,
      summary.tag,
      summary.uncorrectable,
      summary.trigger_lost,
      summary.crossing_lost,
      summary.reserved,
      summary.truncated
  };

  always_ff @(posedge clk) begin
    if (trigger_accept) begin
      expected_tag[expect_write] <= trigger_tag;
      expected_crossing[expect_write] <= trigger_ptr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_write <= '0;
      expect_read <= '0;
      outstanding <= '0;
      in_event <= 1'b0;
      records_expected <= '0;
      queue_upset_seen <= 1'b0;
    end else begin
      if (trigger_accept) begin
        expect_write <= expect_write + 1'b1;
      end
      if (summary_out) begin
        expect_read <= expect_read + 1'b1;
      end
      if (trigger_accept && !summary_out) begin
        outstanding <= outstanding + 1'b1;
      end else if (summary_out && !trigger_accept) begin
        outstanding <= outstanding - 1'b1;
      end
      if (header_out) begin
        in_event <= 1'b1;
      end else if (summary_out) begin
        in_event <= 1'b0;
      end
      if (summary_out) begin
        records_expected <= summary.record_count;
      end else if (word_taken && word_type == WORD_RECORD && records_expected != '0) begin
        records_expected <= records_expected - 1'b1;
      end
      if (queue_uncorrectable) begin
        queue_upset_seen <= 1'b1;
      end
    end
  end

  // events
  // An uncorrectable queue word shows its raw tag and crossing, so the order check stops at
  // the first one. Its pulse comes with the header at the earliest.
  header_in_trigger_order :
  assert property (@(posedge clk)
      disable iff (!rst_n || !reset_seen || queue_upset_seen || queue_uncorrectable)
      header_out |-> header.tag == expected_tag[expect_read] &&
      header.crossing == expected_crossing[expect_read]);

  header_only_for_accepted_trigger :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) header_out |-> outstanding != '0);

  header_then_summary :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      word_taken |-> (in_event ? word_type == WORD_SUMMARY : word_type != WORD_SUMMARY));

  records_follow_summary :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      word_taken |-> (word_type == WORD_RECORD) == (records_expected != '0));

  pending_events_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      outstanding <= (EXPECT_W + 1)'(TRIGGER_DEPTH));

  event_word_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      event_valid && !event_ready |=> event_valid && $stable(
      event_data
  ));

  // runs and event buffer
  for (genvar run = 0; run < NUM_RUNS; run++) begin : g_run
    use_count_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        run_decrement[run] |-> run_use[run] != '0);
  end

  run_table_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      RUN_POINTER_W'(run_head - run_tail) <= RUN_POINTER_W'(NUM_RUNS) &&
      RUN_POINTER_W'(copy_run - run_tail) <= RUN_POINTER_W'(run_head - run_tail) &&
      RUN_POINTER_W'(fetch_run - copy_run) <= RUN_POINTER_W'(run_head - copy_run));

  // every event fits the event buffer with the caps of all its runs
  localparam int CAP_SUM_W = EVENT_COUNT_W + 2;

  logic created;
  logic [RUN_INDEX_W-1:0] created_first_run;
  logic [WINDOW_W-1:0] created_window_less_one;
  logic [CAP_SUM_W-1:0] created_cap_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      created <= 1'b0;
    end else begin
      created <= create;
    end
  end

  always_ff @(posedge clk) begin
    created_first_run <= create_first_run;
    created_window_less_one <= create_window_less_one;
  end

  always_comb begin
    created_cap_sum = '0;
    for (int offset = 0; offset < WINDOW_MAX; offset++) begin
      if (WINDOW_W'(offset) <= created_window_less_one) begin
        created_cap_sum += CAP_SUM_W'(EVENT_BUFFER_DEPTH) >>
            run_cap_code[created_first_run+RUN_INDEX_W'(offset)];
      end
    end
  end

  event_caps_fit_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      created |-> created_cap_sum <= CAP_SUM_W'(EVENT_BUFFER_DEPTH));

  buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      buffer_used <= BUFFER_POINTER_W'(EVENT_BUFFER_DEPTH) &&
      !(buffer_write && buffer_used == BUFFER_POINTER_W'(EVENT_BUFFER_DEPTH)));

  // holds and held returns
  localparam int GHOST_W = 16;

  logic [GHOST_W-1:0] holds_taken;
  logic [GHOST_W-1:0] returns_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holds_taken   <= '0;
      returns_taken <= '0;
    end else begin
      if (hold_taken) begin
        holds_taken <= holds_taken + 1'b1;
      end
      if (held_valid && held_ready) begin
        returns_taken <= returns_taken + 1'b1;
      end
    end
  end

  // A run that is neither held nor complete is held before the write pointer reaches its slot.
  unheld_copy_before_slot_reuse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gate_pending |-> CROSSING_W'(write_ptr - gate_crossing) < CROSSING_W'(SLOT_DEADLINE + 2));

  gate_outputs_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(release_ready && release_hold));

  hold_only_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) hold_taken |-> release_hold);

  hold_of_fetched_incomplete_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hold_taken |-> gate_crossing == expiry_ptr &&
      RUN_POINTER_W'(gate_run - copy_run) < RUN_POINTER_W'(fetch_run - copy_run));

  held_runs_before_unheld :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gate_run == copy_run + held_count &&
      RUN_POINTER_W'(gate_run - copy_run) <= RUN_POINTER_W'(fetch_run - copy_run));

  held_run_returned_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      GHOST_W'(holds_taken - returns_taken) == GHOST_W'(held_count) + GHOST_W'(held_valid));

  held_return_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      run_done && finish_held |-> !held_valid && (held_count != '0 || gate_run == copy_run));

  // reader ports
  one_bank_read_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(bank_read_valid));

  bank_read_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (bank_read_valid & ~bank_read_ready) == '0);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    bank_response_two_cycles_after_read :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        bank_read_valid[bank] |-> ##2 bank_response_valid[bank]);

    bank_response_only_for_read :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !(&running))
        bank_response_valid[bank] |-> $past(
        bank_read_valid[bank], 2
    ));
  end

  index_data_two_cycles_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      index_read_request && index_read_grant |-> ##2 index_read_valid);

endmodule

bind khb_trigger_matcher khb_matcher_checker u_checker (
    .*,
    .create_window_less_one(skid[0].window_less_one)
);
