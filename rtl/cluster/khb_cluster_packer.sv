module khb_cluster_packer
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    khb_cluster_field_if.sink field_bus,
    khb_cluster_field_if.sink bypass_bus,
    khb_stream_if.source word_bus,

    output logic empty,
    output logic vote_disagree
);

  localparam int OUTPUT_DEPTH = 4;
  localparam int OUTPUT_INDEX_W = $clog2(OUTPUT_DEPTH);
  localparam int OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int SPAN_W = PAYLOAD_W + FIELD_MAX_W;
  localparam int TOTAL_W = $clog2(SPAN_W);

  typedef struct packed {
    logic open;
    logic [PAYLOAD_BIT_W-1:0] fill;
  } control_t;

  typedef struct packed {
    logic [OUTPUT_INDEX_W-1:0] write_index;
    logic [OUTPUT_INDEX_W-1:0] read_index;
    logic [OUTPUT_COUNT_W-1:0] count;
  } queue_t;

  // type of a queued word, and the record count when it is a summary
  typedef struct packed {
    word_type_e word_type;
    logic [FIELD_COUNT_W-1:0] record_count;
  } framing_t;

  // only the type and count of a word are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic framing_t framing_of(input logic [WORD_W-1:0] word);
    summary_word_t summary;
    framing_t framing;
    summary = word;
    framing.word_type = summary.word_type;
    framing.record_count = (summary.word_type == WORD_SUMMARY) ? summary.record_count : '0;
    return framing;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // protected state
  control_t control;
  control_t control_next;
  queue_t queue;
  queue_t queue_next;
  framing_t [OUTPUT_DEPTH-1:0] types;
  framing_t [OUTPUT_DEPTH-1:0] types_next;
  logic control_disagree;
  logic queue_disagree;
  logic types_disagree;

  logic [PAYLOAD_W-1:0] payload;
  logic [PAYLOAD_W-1:0] payload_next;
  logic [PAYLOAD_W-1:0] storage[OUTPUT_DEPTH];

  // item of the cycle
  logic room;
  logic take;
  logic item_whole;
  logic item_last;
  logic [FIELD_LENGTH_W-1:0] item_length;
  logic [WORD_W-1:0] item_data;

  // accumulation
  logic [PAYLOAD_W-1:0] payload_held;
  logic [FIELD_MAX_W-1:0] field_bits;
  logic [SPAN_W-1:0] aligned;
  logic [PAYLOAD_W-1:0] merged;
  logic [TOTAL_W-1:0] total;
  logic [TOTAL_W-1:0] spill;
  logic complete;

  // words of the cycle
  logic push_first;
  logic push_second;
  logic [WORD_W-1:0] first_word;
  logic [WORD_W-1:0] second_word;
  logic [OUTPUT_INDEX_W-1:0] second_place;
  framing_t framing_out;
  logic pop;

  // source choice
  // Only one source carries items at a time because the mode changes with the pipeline empty,
  // so the fixed priority never starves the other.
  assign room = queue.count <= OUTPUT_COUNT_W'(OUTPUT_DEPTH - 2);
  assign field_bus.ready = room;
  assign bypass_bus.ready = room && !field_bus.valid;
  assign take = room && (field_bus.valid || bypass_bus.valid);

  always_comb begin
    if (field_bus.valid) begin
      item_whole  = field_bus.whole;
      item_last   = field_bus.last;
      item_length = field_bus.length;
      item_data   = field_bus.data;
    end else begin
      item_whole  = bypass_bus.whole;
      item_last   = bypass_bus.last;
      item_length = bypass_bus.length;
      item_data   = bypass_bus.data;
    end
  end

  // Bits above the fill level and above a field's length are masked, so the payload register
  // needs no reset and a stale bit never reaches a word.
  assign payload_held = payload & ~({PAYLOAD_W{1'b1}} << control.fill);
  assign field_bits = item_data[FIELD_MAX_W-1:0] & ~({FIELD_MAX_W{1'b1}} << item_length);
  assign aligned = SPAN_W'(field_bits) << control.fill;
  assign merged = payload_held | aligned[PAYLOAD_W-1:0];
  assign total = TOTAL_W'(control.fill) + TOTAL_W'(item_length);
  assign complete = total >= TOTAL_W'(PAYLOAD_W);
  assign spill = total - TOTAL_W'(PAYLOAD_W);

  always_comb begin
    control_next = control;
    payload_next = payload;
    push_first   = 1'b0;
    push_second  = 1'b0;
    first_word   = {WORD_RECORD, merged};
    second_word  = item_data;

    if (take) begin
      if (item_whole) begin
        // A whole word that finds an event still open sends the partial payload word first,
        // so a lost last flag spoils one event and never the next.
        control_next = '0;
        if (control.open && control.fill != '0) begin
          first_word  = {WORD_RECORD, payload_held};
          push_first  = 1'b1;
          push_second = 1'b1;
        end else begin
          first_word = item_data;
          push_first = 1'b1;
        end
      end else if (complete) begin
        push_first  = 1'b1;
        second_word = {WORD_RECORD, PAYLOAD_W'(aligned[SPAN_W-1:PAYLOAD_W])};
        if (item_last) begin
          control_next = '0;
          push_second  = spill != '0;
        end else begin
          control_next.open = 1'b1;
          control_next.fill = PAYLOAD_BIT_W'(spill);
          payload_next = PAYLOAD_W'(aligned[SPAN_W-1:PAYLOAD_W]);
        end
      end else if (item_last) begin
        control_next = '0;
        push_first   = 1'b1;
      end else begin
        control_next.open = 1'b1;
        control_next.fill = PAYLOAD_BIT_W'(total);
        payload_next = merged;
      end
    end
  end

  khb_tmr_reg #(
      .WIDTH($bits(control_t)),
      .TRIPLICATE(TRIPLICATE)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .next(control_next),
      .value(control),
      .disagree(control_disagree)
  );

  always_ff @(posedge clk) begin
    payload <= payload_next;
  end

  // word queue
  assign pop = word_bus.valid && word_bus.ready;

  always_comb begin
    queue_next = queue;
    queue_next.count = queue.count + OUTPUT_COUNT_W'(push_first) + OUTPUT_COUNT_W'(push_second) -
        OUTPUT_COUNT_W'(pop);
    queue_next.write_index = queue.write_index + OUTPUT_INDEX_W'(push_first) +
        OUTPUT_INDEX_W'(push_second);
    queue_next.read_index = queue.read_index + OUTPUT_INDEX_W'(pop);
  end

  khb_tmr_reg #(
      .WIDTH($bits(queue_t)),
      .TRIPLICATE(TRIPLICATE)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .next(queue_next),
      .value(queue),
      .disagree(queue_disagree)
  );

  assign second_place = queue.write_index + 1'b1;

  always_comb begin
    types_next = types;
    if (push_first) begin
      types_next[queue.write_index] = framing_of(first_word);
    end
    if (push_second) begin
      types_next[second_place] = framing_of(second_word);
    end
  end

  khb_tmr_reg #(
      .WIDTH($bits(types)),
      .TRIPLICATE(TRIPLICATE)
  ) u_types (
      .clk(clk),
      .rst_n(rst_n),
      .next(types_next),
      .value(types),
      .disagree(types_disagree)
  );

  always_ff @(posedge clk) begin
    if (push_first) begin
      storage[queue.write_index] <= first_word[PAYLOAD_W-1:0];
    end
    if (push_second) begin
      storage[second_place] <= second_word[PAYLOAD_W-1:0];
    end
  end

  // voted type and count over the single data
  assign framing_out = types[queue.read_index];

  assign word_bus.data = framed_word(
      framing_out.word_type, framing_out.record_count, storage[queue.read_index]
  );

  assign word_bus.valid = queue.count != '0;

  // The open flag is left out because with the emitter idle only a lost last flag leaves it set,
  // and waiting on it would hold a mode change for good. The next whole word closes it.
  assign empty = queue.count == '0;
  assign vote_disagree = control_disagree || queue_disagree || types_disagree;

endmodule
