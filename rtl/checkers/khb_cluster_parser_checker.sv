module khb_cluster_parser_checker
  import khb_pkg::*;
  import khb_cluster_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic event_valid,
    input logic event_ready,
    input word_type_e event_type,
    input logic event_flush,
    input logic fill_valid,
    input logic fill_ready,
    input fill_op_e fill_op,
    input logic [WORD_W-1:0] fill_word,
    input cluster_record_t fill_record,
    input logic fill_last,
    input logic fill_error,
    input logic fill_overflow,
    input logic fill_header_ready,
    input logic overflow_valid,
    input logic overflow_ready,
    input logic overflow_close,
    input cluster_record_t overflow_record,
    input logic bypass_valid,
    input logic bypass_ready,
    input logic bypass_whole,
    input logic [WORD_W-1:0] bypass_data,
    input logic compress_active,
    input logic in_overflow,
    input logic pipeline_idle
);

  localparam logic [RECORD_COUNT_W-1:0] CONTEXT_FULL = RECORD_COUNT_W'(CONTEXT_RECORDS);

  // The simulator can see a clock edge at time zero, before the testbench drives reset, so
  // the checks start once a reset has been seen.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic fill_taken;
  logic overflow_taken;
  logic any_valid;
  logic event_taken;

  assign fill_taken = fill_valid && fill_ready;
  assign overflow_taken = overflow_valid && overflow_ready;
  assign any_valid = fill_valid || overflow_valid || bypass_valid;
  assign event_taken = event_valid && event_ready;

  // context being filled and overflow still to close
  logic filling;
  logic overflow_open;
  logic [RECORD_COUNT_W-1:0] context_records;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling <= 1'b0;
      overflow_open <= 1'b0;
      context_records <= '0;
    end else begin
      if (fill_taken && fill_op == FILL_HEADER) begin
        filling <= 1'b1;
        context_records <= '0;
      end else if (fill_taken && fill_last) begin
        filling <= 1'b0;
      end
      if (fill_taken && fill_op == FILL_RECORD) begin
        context_records <= context_records + 1'b1;
      end
      if (fill_taken && fill_last && fill_overflow) begin
        overflow_open <= 1'b1;
      end else if (overflow_taken && overflow_close) begin
        overflow_open <= 1'b0;
      end
    end
  end

  // mode history
  logic active_before;
  logic quiet_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_before <= 1'b1;
      quiet_before  <= 1'b0;
    end else begin
      active_before <= compress_active;
      quiet_before  <= pipeline_idle && !any_valid;
    end
  end

  // handshakes
  fill_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_valid && !fill_ready |=> fill_valid &&
      $stable(
      {fill_op, fill_word, fill_record, fill_last, fill_error, fill_overflow}
  ));

  overflow_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      overflow_valid && !overflow_ready |=> overflow_valid &&
      $stable(
      {overflow_close, overflow_record}
  ));

  bypass_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bypass_valid && !bypass_ready |=> bypass_valid && $stable(
      bypass_data
  ));

  one_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {fill_valid, overflow_valid, bypass_valid}
  ));

  take_only_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) event_ready |-> event_valid);

  nothing_taken_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) event_flush |-> !event_ready);

  // mode
  requests_match_mode :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (fill_valid || overflow_valid) |-> compress_active);

  bypass_matches_mode :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bypass_valid |-> !compress_active && bypass_whole);

  mode_changes_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      compress_active != active_before |-> quiet_before);

  // fill framing
  header_opens_context :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_valid && fill_op == FILL_HEADER |-> !filling && !overflow_open);

  requests_inside_context :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_valid && fill_op != FILL_HEADER |-> filling);

  close_ends_context :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_valid && fill_op == FILL_CLOSE |-> fill_last && fill_error && !fill_overflow);

  context_capacity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_valid && fill_op == FILL_RECORD |->
      context_records < CONTEXT_FULL && (fill_last || context_records + 1'b1 < CONTEXT_FULL));

  overflow_after_handover :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      overflow_valid |-> overflow_open && !filling);

  // waits in the receiver
  header_taken_with_context :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      event_taken && event_type == WORD_HEADER && compress_active |-> fill_header_ready);

  header_request_taken_at_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_valid && fill_op == FILL_HEADER |-> fill_ready);

  overflow_record_taken_with_emitter :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      event_taken && event_type == WORD_RECORD && compress_active && in_overflow |->
      overflow_ready);

endmodule

bind khb_cluster_parser khb_cluster_parser_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .event_valid(event_bus.valid),
    .event_ready(event_bus.ready),
    .event_type(word_type),
    .event_flush(event_bus.flush),
    .fill_valid(fill_bus.valid),
    .fill_ready(fill_bus.ready),
    .fill_op(fill_bus.op),
    .fill_word(fill_bus.word),
    .fill_record(fill_bus.record),
    .fill_last(fill_bus.last),
    .fill_error(fill_bus.error),
    .fill_overflow(fill_bus.overflow),
    .fill_header_ready(fill_bus.header_ready),
    .overflow_valid(overflow_bus.valid),
    .overflow_ready(overflow_bus.ready),
    .overflow_close(overflow_bus.close),
    .overflow_record(overflow_bus.record),
    .bypass_valid(bypass_bus.valid),
    .bypass_ready(bypass_bus.ready),
    .bypass_whole(bypass_bus.whole),
    .bypass_data(bypass_bus.data),
    .compress_active(compress_active),
    .in_overflow(frame.state == FRAME_OVERFLOW),
    .pipeline_idle(pipeline_idle)
);
