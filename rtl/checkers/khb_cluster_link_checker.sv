module khb_cluster_link_checker
  import khb_pkg::*;
  import khb_cluster_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,

    // hand-over of a context to the emitter
    input logic handover_valid,
    input logic handover_ready,
    input logic summary_seen,
    input logic [FIELD_COUNT_W-1:0] record_count,
    input logic overflow,

    // items taken by the packer
    input logic field_valid,
    input logic field_ready,
    input logic field_whole,
    input logic field_last,
    input logic [FIELD_LENGTH_W-1:0] field_length,
    input logic [WORD_W-1:0] field_data,
    input logic bypass_valid,
    input logic bypass_ready,
    input logic [WORD_W-1:0] bypass_data,

    // output link
    input logic [OUTPUT_CREDIT_W-1:0] event_credit,
    input logic out_valid,
    input logic out_channel,
    input logic [WORD_TYPE_W-1:0] out_type
);

  localparam int DEPTH = 8;
  localparam int INDEX_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int SPAN_W = PAYLOAD_BIT_W + 1;
  // Empty events fill the emitter's and the packer's queues while service words hold the link,
  // so four events can lie between their hand-over and their last word on the link.
  localparam int EVENTS_AHEAD = 8;
  localparam int AHEAD_INDEX_W = $clog2(EVENTS_AHEAD);
  localparam int AHEAD_COUNT_W = $clog2(EVENTS_AHEAD + 1);
  localparam int WAIT_W = FIELD_COUNT_W + 3;
  localparam int BOUND_BASE = 12;

  // The simulator can see a clock edge at time zero, before the testbench drives reset, so
  // the checks start once a reset has been seen.
  logic reset_seen;

  initial reset_seen = 1'b0;

  // A test that deposits an upset in a field or word in flight sets this flag, because such an
  // upset is sent unflagged and breaks the framing checked here until the next reset.
  logic upset_in_flight;

  initial upset_in_flight = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      upset_in_flight <= 1'b0;
    end
  end

  logic checks_off;

  assign checks_off = !rst_n || !reset_seen || upset_in_flight;

  // Word types that the items taken by the packer must give on the link, in order. A payload
  // word is due each time the bits of an event reach 62, and the last field ends a partial word.
  typedef struct packed {
    word_type_e word_type;
    logic ends_event;
  } due_t;

  due_t due[DEPTH];
  logic [INDEX_W-1:0] due_write;
  logic [INDEX_W-1:0] due_read;
  logic [COUNT_W-1:0] due_count;
  logic open;
  logic [PAYLOAD_BIT_W-1:0] bits;

  logic field_taken;
  logic bypass_taken;
  logic item_taken;
  logic item_whole;
  logic [WORD_W-1:0] item_data;
  logic sent;
  logic [1:0] pushes;
  due_t first_due;
  due_t second_due;
  logic [SPAN_W-1:0] total;
  logic [SPAN_W-1:0] spill;
  logic word_full;
  logic [FIELD_COUNT_W-1:0] item_count;

  // only the count of a summary word is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIELD_COUNT_W-1:0] record_count_of(input summary_word_t summary);
    return summary.record_count;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign field_taken = field_valid && field_ready;
  assign bypass_taken = bypass_valid && bypass_ready;
  assign item_taken = field_taken || bypass_taken;
  assign item_whole = field_taken ? field_whole : 1'b1;
  assign item_data = field_taken ? field_data : bypass_data;
  assign item_count = record_count_of(item_data);
  assign sent = out_valid && !out_channel;
  assign total = SPAN_W'(bits) + SPAN_W'(field_length);
  assign word_full = total >= SPAN_W'(PAYLOAD_W);
  assign spill = word_full ? total - SPAN_W'(PAYLOAD_W) : total;

  // Only a compressed event ends with a marked word, the last word of its fields or, with no
  // fields, its summary.
  always_comb begin
    pushes = '0;
    first_due = '0;
    second_due = '0;
    if (item_taken) begin
      if (item_whole) begin
        pushes = 2'd1;
        first_due.word_type = word_type_e'(item_data[WORD_W-1-:WORD_TYPE_W]);
        first_due.ends_event = field_taken && first_due.word_type == WORD_SUMMARY &&
            item_count == '0;
      end else begin
        first_due.word_type  = WORD_RECORD;
        second_due.word_type = WORD_RECORD;
        if (word_full) begin
          pushes = 2'd1;
          first_due.ends_event = field_last && spill == '0;
          if (field_last && spill != '0) begin
            pushes = 2'd2;
            second_due.ends_event = 1'b1;
          end
        end else if (field_last) begin
          pushes = 2'd1;
          first_due.ends_event = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pushes != '0) begin
      due[due_write] <= first_due;
    end
    if (pushes == 2'd2) begin
      due[due_write+1'b1] <= second_due;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_write <= '0;
      due_read <= '0;
      due_count <= '0;
      open <= 1'b0;
      bits <= '0;
    end else begin
      due_write <= due_write + INDEX_W'(pushes);
      due_read  <= due_read + INDEX_W'(sent);
      due_count <= due_count + COUNT_W'(pushes) - COUNT_W'(sent);
      if (item_taken && (item_whole || field_last)) begin
        open <= 1'b0;
        bits <= '0;
      end else if (item_taken) begin
        open <= 1'b1;
        bits <= PAYLOAD_BIT_W'(spill);
      end
    end
  end

  // every event word on the link is the one due next, so no header passes a payload word of the
  // event before it
  words_bounded :
  assert property (@(posedge clk) disable iff (checks_off) due_count <= COUNT_W'(DEPTH - 2));

  word_due_on_link :
  assert property (@(posedge clk) disable iff (checks_off)
      sent |-> due_count != '0 && out_type == due[due_read].word_type);

  whole_word_between_events :
  assert property (@(posedge clk) disable iff (checks_off) item_taken && item_whole |-> !open);

  // Every compressed event without overflow records is on out_data within its bound of cycles
  // with ready and an event credit, from its hand-over to its last word.
  typedef struct packed {
    logic bounded;
    logic [WAIT_W-1:0] bound;
    logic [WAIT_W-1:0] waited;
  } follow_t;

  follow_t events[EVENTS_AHEAD];
  logic [AHEAD_INDEX_W-1:0] events_write;
  logic [AHEAD_INDEX_W-1:0] events_read;
  logic [AHEAD_COUNT_W-1:0] events_count;
  logic handover_taken;
  logic counted;
  logic event_end;
  logic [FIELD_COUNT_W-1:0] handover_count;
  logic [EVENTS_AHEAD-1:0] late;

  assign handover_taken = handover_valid && handover_ready;
  assign counted = ready && event_credit != '0;
  assign event_end = sent && due_count != '0 && due[due_read].ends_event;
  assign handover_count = summary_seen ? record_count : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_write <= '0;
      events_read  <= '0;
      events_count <= '0;
    end else begin
      events_write <= events_write + AHEAD_INDEX_W'(handover_taken);
      events_read  <= events_read + AHEAD_INDEX_W'(event_end);
      events_count <= events_count + AHEAD_COUNT_W'(handover_taken) - AHEAD_COUNT_W'(event_end);
    end
    for (int index = 0; index < EVENTS_AHEAD; index++) begin
      events[index].waited <= events[index].waited + WAIT_W'(counted);
    end
    if (handover_taken) begin
      events[events_write] <= '{
          bounded: !overflow,
          bound: WAIT_W'(handover_count) + WAIT_W'(handover_count / 7) + WAIT_W'(BOUND_BASE),
          waited: WAIT_W'(counted)
      };
    end
  end

  always_comb begin
    for (int index = 0; index < EVENTS_AHEAD; index++) begin
      late[index] = AHEAD_COUNT_W'(AHEAD_INDEX_W'(index) - events_read) < events_count &&
          events[index].bounded && events[index].waited > events[index].bound;
    end
  end

  events_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      events_count < AHEAD_COUNT_W'(EVENTS_AHEAD) && (!event_end || events_count != '0));

  event_within_bound :
  assert property (@(posedge clk) disable iff (checks_off) late == '0);

endmodule

bind khb_cluster_top khb_cluster_link_checker u_link_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .handover_valid(context_bus.handover_valid),
    .handover_ready(context_bus.handover_ready),
    .summary_seen(context_bus.descriptor.summary_seen),
    .record_count(context_bus.descriptor.summary.record_count),
    .overflow(context_bus.descriptor.overflow),
    .field_valid(field_bus.valid),
    .field_ready(field_bus.ready),
    .field_whole(field_bus.whole),
    .field_last(field_bus.last),
    .field_length(field_bus.length),
    .field_data(field_bus.data),
    .bypass_valid(bypass_bus.valid),
    .bypass_ready(bypass_bus.ready),
    .bypass_data(bypass_bus.data),
    .event_credit(u_tx.event_credit),
    .out_valid(out_valid),
    .out_channel(out_channel),
    .out_type(out_data[khb_pkg::WORD_W-1-:khb_pkg::WORD_TYPE_W])
);
