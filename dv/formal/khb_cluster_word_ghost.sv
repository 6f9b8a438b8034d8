module khb_cluster_word_ghost
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    // 2 asserts the facts below, 1 assumes them where another task proves them
    parameter  int ROLE          = 2,
    // the same for the state facts that the induction needs
    parameter  int HELPER_ROLE   = ROLE,
    localparam int QUEUE_DEPTH   = 4,
    localparam int QUEUE_INDEX_W = $clog2(QUEUE_DEPTH),
    localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic check,

    // items taken by the packer
    input logic item_taken,
    input logic item_whole,
    input logic item_last,
    input logic [FIELD_LENGTH_W-1:0] item_length,
    input logic [WORD_W-1:0] item_data,

    // output link
    input logic out_valid,
    input logic out_channel,
    input logic [WORD_W-1:0] out_data,

    // packer state
    input logic packer_open,
    input logic [PAYLOAD_BIT_W-1:0] packer_fill,
    input logic [QUEUE_INDEX_W-1:0] queue_write,
    input logic [QUEUE_INDEX_W-1:0] queue_read,
    input logic [QUEUE_COUNT_W-1:0] queue_count,
    input logic [QUEUE_DEPTH-1:0][WORD_W-1:0] storage_data,

    // the first field of the event due on the field bus has passed
    input logic fields_begun,

    // the last word of an event is on the output link
    output logic event_end
);

  localparam int DEPTH = 8;
  localparam int INDEX_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int SPAN_W = PAYLOAD_BIT_W + 1;

  // Word types that the items taken so far must give on the link, in order. A payload word is
  // due each time the bits of an event reach 62, and the last field ends a partial word.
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

  logic sent;
  logic [1:0] pushes;
  due_t first_due;
  due_t second_due;
  logic [SPAN_W-1:0] total;
  logic [SPAN_W-1:0] spill;
  logic word_full;
  summary_word_t item_summary;

  assign sent = out_valid && !out_channel;
  assign item_summary = item_data;
  assign total = SPAN_W'(bits) + SPAN_W'(item_length);
  assign word_full = total >= SPAN_W'(PAYLOAD_W);
  assign spill = word_full ? total - SPAN_W'(PAYLOAD_W) : total;
  assign event_end = sent && due[due_read].ends_event;

  always_comb begin
    pushes = '0;
    first_due = '0;
    second_due = '0;
    if (item_taken) begin
      if (item_whole) begin
        pushes = 2'd1;
        first_due.word_type = word_type_e'(item_data[WORD_W-1-:WORD_TYPE_W]);
        first_due.ends_event = first_due.word_type == WORD_SUMMARY &&
            item_summary.record_count == '0;
      end else begin
        first_due.word_type  = WORD_RECORD;
        second_due.word_type = WORD_RECORD;
        if (word_full) begin
          pushes = 2'd1;
          first_due.ends_event = item_last && spill == '0;
          if (item_last && spill != '0) begin
            pushes = 2'd2;
            second_due.ends_event = 1'b1;
          end
        end else if (item_last) begin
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
      if (item_taken && (item_whole || item_last)) begin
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
  localparam int ORDER_FACTS = 4;

  logic [ORDER_FACTS-1:0] order_facts;

  always_comb begin
    order_facts = '1;
    if (check) begin
      order_facts[0] = due_count <= COUNT_W'(DEPTH - 2);
      if (sent) begin
        order_facts[1] = due_count != '0;
        order_facts[2] = out_data[WORD_W-1-:WORD_TYPE_W] == due[due_read].word_type;
      end
      if (item_taken && item_whole) begin
        order_facts[3] = !open;
      end
    end
  end

  // packer and link state against the words due
  localparam int STATE_FACTS = 7;

  logic [STATE_FACTS-1:0] state_facts;
  logic [QUEUE_DEPTH-1:0] word_facts;

  always_comb begin
    state_facts = '1;
    word_facts  = '1;
    if (check) begin
      state_facts[0] = packer_open == open;
      state_facts[1] = packer_fill == bits;
      state_facts[2] = queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH);
      state_facts[3] = queue_write == queue_read + QUEUE_INDEX_W'(queue_count);
      state_facts[4] = due_write == due_read + INDEX_W'(due_count);
      state_facts[5] = due_count == COUNT_W'(queue_count) + COUNT_W'(sent);
      state_facts[6] = open == fields_begun;
      for (int index = 0; index < QUEUE_DEPTH; index++) begin
        if (QUEUE_COUNT_W'(index) < queue_count) begin
          word_facts[index] =
              storage_data[queue_read+QUEUE_INDEX_W'(index)][WORD_W-1-:WORD_TYPE_W] ==
              due[due_read+INDEX_W'(sent)+INDEX_W'(index)].word_type;
        end
      end
    end
  end

  khb_formal_facts #(
      .WIDTH(ORDER_FACTS),
      .ROLE (ROLE)
  ) u_order_facts (
      .facts(order_facts)
  );

  khb_formal_facts #(
      .WIDTH(STATE_FACTS + QUEUE_DEPTH),
      .ROLE (HELPER_ROLE)
  ) u_state_facts (
      .facts({state_facts, word_facts})
  );

endmodule
