module khb_cluster_field_ghost
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    // 2 asserts the facts below, 1 assumes them where another task proves them
    parameter  int ROLE        = 2,
    // the same for the state facts that the induction needs
    parameter  int HELPER_ROLE = ROLE,
    localparam int QUEUE_DEPTH = 3
) (
    input logic clk,
    input logic rst_n,
    input logic check,

    // hand-over and field bus of the emitter
    input logic handover_taken,
    input logic [FIELD_COUNT_W-1:0] handover_count,
    input logic field_valid,
    input logic field_ready,
    input logic field_whole,
    input logic field_last,
    input logic [WORD_W-1:0] field_data,

    // emitter state
    input logic [1:0] phase,
    input logic [FIELD_COUNT_W-1:0] announced_count,
    input logic [FIELD_COUNT_W-1:0] sent_count,
    input logic stage_valid,
    input logic stage_last,
    input logic [1:0] queue_write,
    input logic [1:0] queue_read,
    input logic [1:0] queue_count,
    input logic [QUEUE_DEPTH-1:0] storage_whole,
    input logic [QUEUE_DEPTH-1:0] storage_last,
    input logic [QUEUE_DEPTH-1:0][WORD_W-1:0] storage_data,
    input logic [WORD_W-1:0] summary_word,

    // the first field of the event due on the field bus has passed
    output logic fields_begun
);

  localparam int EVENTS_AHEAD = 4;
  localparam int AHEAD_INDEX_W = $clog2(EVENTS_AHEAD);
  localparam int AHEAD_COUNT_W = $clog2(EVENTS_AHEAD + 1);
  localparam logic [1:0] PHASE_SUMMARY = 2'd1;
  localparam logic [1:0] PHASE_WALK = 2'd2;

  // announced counts of the events handed over and not yet on the field bus
  typedef enum logic [1:0] {
    EXPECT_HEADER  = 2'd0,
    EXPECT_SUMMARY = 2'd1,
    EXPECT_FIELDS  = 2'd2
  } expect_e;

  logic field_taken;
  logic [FIELD_COUNT_W-1:0] announced[EVENTS_AHEAD];
  logic [AHEAD_INDEX_W-1:0] ahead_write;
  logic [AHEAD_INDEX_W-1:0] ahead_read;
  logic [AHEAD_COUNT_W-1:0] ahead_count;
  logic ahead_pop;
  expect_e expected;
  logic [FIELD_COUNT_W-1:0] fields_left;
  word_type_e field_type;
  summary_word_t field_summary;

  assign field_taken = field_valid && field_ready;
  assign field_type = word_type_e'(field_data[WORD_W-1-:WORD_TYPE_W]);
  assign field_summary = field_data;
  assign ahead_pop = field_taken && ((expected == EXPECT_SUMMARY && announced[ahead_read] == '0) ||
                                     (expected == EXPECT_FIELDS && fields_left == 1));
  assign fields_begun = expected == EXPECT_FIELDS && fields_left != announced[ahead_read];

  always_ff @(posedge clk) begin
    if (handover_taken) begin
      announced[ahead_write] <= handover_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_write <= '0;
      ahead_read <= '0;
      ahead_count <= '0;
      expected <= EXPECT_HEADER;
      fields_left <= '0;
    end else begin
      ahead_write <= ahead_write + AHEAD_INDEX_W'(handover_taken);
      ahead_read  <= ahead_read + AHEAD_INDEX_W'(ahead_pop);
      ahead_count <= ahead_count + AHEAD_COUNT_W'(handover_taken) - AHEAD_COUNT_W'(ahead_pop);
      if (field_taken) begin
        unique case (expected)
          EXPECT_HEADER: expected <= EXPECT_SUMMARY;
          EXPECT_SUMMARY: begin
            fields_left <= announced[ahead_read];
            expected <= (announced[ahead_read] == '0) ? EXPECT_HEADER : EXPECT_FIELDS;
          end
          default: begin
            fields_left <= fields_left - 1'b1;
            if (fields_left == 1) begin
              expected <= EXPECT_HEADER;
            end
          end
        endcase
      end
    end
  end

  // every event is its header, a summary that announces its count, and exactly that many fields
  localparam int FRAMING_FACTS = 4;

  logic [FRAMING_FACTS-1:0] framing_facts;

  always_comb begin
    framing_facts = '1;
    if (check) begin
      framing_facts[0] = ahead_count < AHEAD_COUNT_W'(EVENTS_AHEAD);
      if (field_valid) begin
        unique case (expected)
          EXPECT_HEADER: begin
            framing_facts[1] = field_whole && field_type == WORD_HEADER && ahead_count != '0;
          end
          EXPECT_SUMMARY: begin
            framing_facts[2] = field_whole && field_type == WORD_SUMMARY &&
                field_data[SUMMARY_COMPRESSED_BIT] &&
                field_summary.record_count == announced[ahead_read];
          end
          default: begin
            framing_facts[3] = !field_whole && field_last == (fields_left == 1);
          end
        endcase
      end
    end
  end

  // Items still to come on the field bus, from the oldest, as the ghost expects them and as the
  // emitter holds them in its queue, stage and walk. Their agreement makes the counts inductive.
  typedef enum logic [2:0] {
    ITEM_NONE    = 3'd0,
    ITEM_HEADER  = 3'd1,
    ITEM_SUMMARY = 3'd2,
    ITEM_FIELD   = 3'd3,
    ITEM_LAST    = 3'd4
  } item_e;

  localparam int SHOWN = QUEUE_DEPTH + 2;
  localparam int TOTAL_W = FIELD_COUNT_W + 3;

  item_e [SHOWN-1:0] expected_item;
  logic [SHOWN-1:0][FIELD_COUNT_W-1:0] expected_count;
  logic [TOTAL_W-1:0] expected_total;
  logic [TOTAL_W-1:0] newest_total;

  always_comb begin
    logic [TOTAL_W-1:0] position;
    logic [TOTAL_W-1:0] position_before;
    logic [FIELD_COUNT_W-1:0] count;
    logic [FIELD_COUNT_W-1:0] fields;

    expected_item = '{default: ITEM_NONE};
    expected_count = '0;
    position = '0;
    position_before = '0;
    count = '0;
    fields = '0;
    newest_total = '0;
    for (int event_index = 0; event_index < EVENTS_AHEAD; event_index++) begin
      if (AHEAD_COUNT_W'(event_index) < ahead_count) begin
        count = announced[ahead_read+AHEAD_INDEX_W'(event_index)];
        fields = (event_index == 0 && expected == EXPECT_FIELDS) ? fields_left : count;
        position_before = position;
        if (event_index != 0 || expected == EXPECT_HEADER) begin
          if (position < TOTAL_W'(SHOWN)) begin
            expected_item[position[2:0]] = ITEM_HEADER;
          end
          position = position + 1'b1;
        end
        if (event_index != 0 || expected != EXPECT_FIELDS) begin
          if (position < TOTAL_W'(SHOWN)) begin
            expected_item[position[2:0]]  = ITEM_SUMMARY;
            expected_count[position[2:0]] = count;
          end
          position = position + 1'b1;
        end
        for (int field = 0; field < SHOWN; field++) begin
          if (FIELD_COUNT_W'(field) < fields && position + TOTAL_W'(field) < TOTAL_W'(SHOWN)) begin
            expected_item[position[2:0]+3'(field)] =
                (FIELD_COUNT_W'(field) == fields - 1'b1) ? ITEM_LAST : ITEM_FIELD;
          end
        end
        newest_total = position + TOTAL_W'(fields) - position_before;
        position = position + TOTAL_W'(fields);
      end
    end
    expected_total = position;
  end

  // the emitter's own view
  logic walking;
  logic [TOTAL_W-1:0] walk_left;
  logic [TOTAL_W-1:0] emitter_total;
  logic [2:0] in_flight;
  item_e [QUEUE_DEPTH:0] emitter_item;
  logic [QUEUE_DEPTH:0][FIELD_COUNT_W-1:0] emitter_count;
  summary_word_t held_summary;
  summary_word_t queued_summary[QUEUE_DEPTH];

  // place of the entry that many entries after the oldest
  function automatic logic [2:0] queue_slot(input logic [2:0] offset);
    logic [2:0] slot;
    slot = {1'b0, queue_read} + offset;
    return (slot >= 3'(QUEUE_DEPTH)) ? slot - 3'(QUEUE_DEPTH) : slot;
  endfunction

  assign held_summary = summary_word;
  for (genvar index = 0; index < QUEUE_DEPTH; index++) begin : g_queued
    assign queued_summary[index] = storage_data[index];
  end

  assign walking = phase inside {PHASE_SUMMARY, PHASE_WALK};
  assign walk_left = TOTAL_W'(phase == PHASE_SUMMARY) +
      (walking ? TOTAL_W'(announced_count - sent_count) : '0);
  assign in_flight = 3'(queue_count) + 3'(stage_valid);
  assign emitter_total = TOTAL_W'(in_flight) + walk_left;

  always_comb begin
    logic [1:0] place;
    place = '0;
    emitter_item = '{default: ITEM_NONE};
    emitter_count = '0;
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      place = 2'(queue_slot(3'(index)));
      if (2'(index) < queue_count) begin
        if (!storage_whole[place]) begin
          emitter_item[index] = storage_last[place] ? ITEM_LAST : ITEM_FIELD;
        end else if (storage_data[place][WORD_W-1-:WORD_TYPE_W] == WORD_HEADER) begin
          emitter_item[index] = ITEM_HEADER;
        end else if (storage_data[place][WORD_W-1-:WORD_TYPE_W] == WORD_SUMMARY &&
                     storage_data[place][SUMMARY_COMPRESSED_BIT]) begin
          emitter_item[index]  = ITEM_SUMMARY;
          emitter_count[index] = queued_summary[place].record_count;
        end
      end
    end
    if (stage_valid) begin
      emitter_item[queue_count] = stage_last ? ITEM_LAST : ITEM_FIELD;
    end
  end

  localparam int STATE_FACTS = 16;

  logic [STATE_FACTS-1:0] state_facts;
  logic [  QUEUE_DEPTH:0] item_facts;
  logic [  QUEUE_DEPTH:0] count_facts;

  always_comb begin
    state_facts = '1;
    item_facts  = '1;
    count_facts = '1;
    if (check) begin
      state_facts[0] = queue_count <= 2'(QUEUE_DEPTH) && queue_read < 2'(QUEUE_DEPTH);
      state_facts[1] = queue_write == 2'(queue_slot(3'(queue_count)));
      state_facts[2] = !stage_valid || queue_count < 2'(QUEUE_DEPTH);
      state_facts[3] = ahead_count != '0 || expected == EXPECT_HEADER;
      state_facts[4] = ahead_write == ahead_read + AHEAD_INDEX_W'(ahead_count);
      state_facts[5] = expected != EXPECT_FIELDS ||
          (fields_left != '0 && fields_left <= announced[ahead_read]);
      state_facts[6] = expected_total == emitter_total;
      for (int index = 0; index <= QUEUE_DEPTH; index++) begin
        if (3'(index) < in_flight) begin
          item_facts[index] = emitter_item[index] == expected_item[index];
          count_facts[index] = expected_item[index] != ITEM_SUMMARY ||
              emitter_count[index] == expected_count[index];
        end
      end
      if (walking) begin
        state_facts[7] = ahead_count != '0;
        state_facts[8] = expected_item[in_flight] == ((phase == PHASE_SUMMARY) ? ITEM_SUMMARY :
            (walk_left == 1) ? ITEM_LAST : ITEM_FIELD);
        state_facts[9] = walk_left <= newest_total;
        state_facts[10] = announced[ahead_write-1'b1] == announced_count;
        state_facts[11] = sent_count < announced_count ||
            (phase == PHASE_SUMMARY && announced_count == '0);
      end
      if (phase == PHASE_SUMMARY) begin
        state_facts[12] = sent_count == '0;
        state_facts[13] = summary_word[WORD_W-1-:WORD_TYPE_W] == WORD_SUMMARY;
        state_facts[14] = summary_word[SUMMARY_COMPRESSED_BIT];
        state_facts[15] = held_summary.record_count == announced_count;
      end
    end
  end

  khb_formal_facts #(
      .WIDTH(FRAMING_FACTS),
      .ROLE (ROLE)
  ) u_framing_facts (
      .facts(framing_facts)
  );

  khb_formal_facts #(
      .WIDTH(STATE_FACTS + 2 * (QUEUE_DEPTH + 1)),
      .ROLE (HELPER_ROLE)
  ) u_state_facts (
      .facts({state_facts, item_facts, count_facts})
  );

  always_comb begin
    if (check) begin
      cover (field_taken && expected == EXPECT_FIELDS && fields_left == 1 && ahead_count == 2);
    end
  end

endmodule
