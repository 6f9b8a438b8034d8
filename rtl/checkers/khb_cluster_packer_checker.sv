module khb_cluster_packer_checker
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    parameter  int OUTPUT_DEPTH   = 4,
    localparam int OUTPUT_INDEX_W = $clog2(OUTPUT_DEPTH),
    localparam int OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic field_valid,
    input logic bypass_valid,
    input logic bypass_ready,
    input logic take,
    input logic item_whole,
    input logic item_last,
    input logic [FIELD_LENGTH_W-1:0] item_length,
    input logic [WORD_W-1:0] item_data,
    input logic event_open,
    input logic push_first,
    input logic push_second,
    input logic [WORD_W-1:0] first_word,
    input logic [WORD_TYPE_W-1:0] second_type,
    input logic [OUTPUT_COUNT_W-1:0] queue_count,
    input logic [OUTPUT_INDEX_W-1:0] queue_write,
    input logic [OUTPUT_INDEX_W-1:0] queue_read,
    input logic word_valid,
    input logic word_ready,
    input logic [WORD_W-1:0] word_data,
    input logic empty
);

  localparam int BITS_W = FIELD_COUNT_W + FIELD_LENGTH_W;
  localparam int WORDS_W = FIELD_COUNT_W + 1;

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

  // bits and payload words of the event so far
  logic field_taken;
  logic [BITS_W-1:0] event_bits;
  logic [WORDS_W-1:0] event_words;
  logic [BITS_W-1:0] bits_after;
  logic [WORDS_W-1:0] words_after;
  logic [BITS_W+1:0] words_span;

  assign field_taken = take && !item_whole;
  assign bits_after  = event_bits + BITS_W'(item_length);
  assign words_after = event_words + WORDS_W'(push_first) + WORDS_W'(push_second);
  assign words_span  = (BITS_W + 2)'(words_after) * (BITS_W + 2)'(PAYLOAD_W);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_bits  <= '0;
      event_words <= '0;
    end else if (take && (item_whole || item_last)) begin
      event_bits  <= '0;
      event_words <= '0;
    end else if (field_taken) begin
      event_bits  <= bits_after;
      event_words <= words_after;
    end
  end

  // only the count of a summary word is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIELD_COUNT_W-1:0] record_count_of(input summary_word_t summary);
    return summary.record_count;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // type of every queued word, built here or taken whole from the item
  word_type_e item_type;
  logic [FIELD_COUNT_W-1:0] item_count;
  logic first_is_item;
  logic [FIELD_COUNT_W-1:0] word_count;
  word_type_e place_type[OUTPUT_DEPTH];
  logic [FIELD_COUNT_W-1:0] place_count[OUTPUT_DEPTH];

  assign item_type = word_type_e'(item_data[WORD_W-1-:WORD_TYPE_W]);
  assign item_count = (item_type == WORD_SUMMARY) ? record_count_of(item_data) : '0;
  assign first_is_item = item_whole && !push_second;
  assign word_count = record_count_of(word_data);

  always_ff @(posedge clk) begin
    if (push_first) begin
      place_type[queue_write]  <= first_is_item ? item_type : WORD_RECORD;
      place_count[queue_write] <= first_is_item ? item_count : '0;
    end
    if (push_second) begin
      place_type[queue_write+1'b1]  <= item_whole ? item_type : WORD_RECORD;
      place_count[queue_write+1'b1] <= item_whole ? item_count : '0;
    end
  end

  // handshakes
  word_held :
  assert property (@(posedge clk) disable iff (checks_off)
      word_valid && !word_ready |=> word_valid && $stable(
      word_data
  ));

  fields_first :
  assert property (@(posedge clk) disable iff (checks_off)
      bypass_valid && bypass_ready |-> !field_valid);

  queue_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      queue_count <= OUTPUT_COUNT_W'(OUTPUT_DEPTH));

  empty_means_idle :
  assert property (@(posedge clk) disable iff (checks_off) empty |-> !word_valid);

  // words
  whole_passes :
  assert property (@(posedge clk) disable iff (checks_off)
      take && item_whole && !event_open |-> push_first && !push_second && first_word == item_data);

  payload_type :
  assert property (@(posedge clk) disable iff (checks_off)
      field_taken |-> (!push_first || first_word[WORD_W-1-:WORD_TYPE_W] == WORD_RECORD) &&
      (!push_second || second_type == WORD_RECORD));

  word_type_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      word_valid |-> word_data[WORD_W-1-:WORD_TYPE_W] == place_type[queue_read]);

  summary_count_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      word_valid && place_type[queue_read] == WORD_SUMMARY |->
      word_count == place_count[queue_read]);

  second_only_after_first :
  assert property (@(posedge clk) disable iff (checks_off) push_second |-> push_first);

  // A payload word leaves only once it is full, and the last field pads the stream up to the
  // next word boundary.
  words_follow_bits :
  assert property (@(posedge clk) disable iff (checks_off)
      field_taken && !item_last |->
      words_span <= (BITS_W + 2)'(bits_after) &&
      (BITS_W + 2)'(bits_after) < words_span + (BITS_W + 2)'(PAYLOAD_W));

  last_word_padded :
  assert property (@(posedge clk) disable iff (checks_off)
      field_taken && item_last |->
      words_span >= (BITS_W + 2)'(bits_after) &&
      words_span < (BITS_W + 2)'(bits_after) + (BITS_W + 2)'(PAYLOAD_W));

endmodule

bind khb_cluster_packer khb_cluster_packer_checker #(
    .OUTPUT_DEPTH(OUTPUT_DEPTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .field_valid(field_bus.valid),
    .bypass_valid(bypass_bus.valid),
    .bypass_ready(bypass_bus.ready),
    .take(take),
    .item_whole(item_whole),
    .item_last(item_last),
    .item_length(item_length),
    .item_data(item_data),
    .event_open(control.open),
    .push_first(push_first),
    .push_second(push_second),
    .first_word(first_word),
    .second_type(second_word[khb_pkg::WORD_W-1-:khb_pkg::WORD_TYPE_W]),
    .queue_count(queue.count),
    .queue_write(queue.write_index),
    .queue_read(queue.read_index),
    .word_valid(word_bus.valid),
    .word_ready(word_bus.ready),
    .word_data(word_bus.data),
    .empty(empty)
);
