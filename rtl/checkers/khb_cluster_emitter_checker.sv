module khb_cluster_emitter_checker
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    parameter  int OUTPUT_DEPTH   = 3,
    localparam int OUTPUT_INDEX_W = $clog2(OUTPUT_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic handover_valid,
    input logic handover_ready,
    input logic summary_seen,
    input logic [FIELD_COUNT_W-1:0] record_count,
    input logic descriptor_overflow,
    input logic seed_read,
    input logic store_read,
    input logic done,
    input logic overflow_valid,
    input logic overflow_ready,
    input logic overflow_close,
    input logic field_valid,
    input logic field_ready,
    input logic field_whole,
    input logic field_last,
    input logic [FIELD_LENGTH_W-1:0] field_length,
    input logic [WORD_W-1:0] field_data,
    input logic stage_push,
    input logic direct_push,
    input logic header_push,
    input logic [FIELD_COUNT_W-1:0] announced_count,
    input logic [OUTPUT_INDEX_W-1:0] stage_place,
    input logic [OUTPUT_INDEX_W-1:0] direct_place,
    input logic [OUTPUT_INDEX_W-1:0] read_place,
    input logic idle
);

  localparam int EVENTS_AHEAD = 4;
  localparam int AHEAD_INDEX_W = $clog2(EVENTS_AHEAD);
  localparam int AHEAD_COUNT_W = $clog2(EVENTS_AHEAD + 1);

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

  typedef enum logic [1:0] {
    EXPECT_HEADER  = 2'd0,
    EXPECT_SUMMARY = 2'd1,
    EXPECT_FIELDS  = 2'd2
  } expect_e;

  logic handover_taken;
  logic field_taken;
  logic overflow_taken;
  logic [FIELD_COUNT_W-1:0] field_count;

  // only the count of a summary word is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIELD_COUNT_W-1:0] record_count_of(input summary_word_t summary);
    return summary.record_count;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign handover_taken = handover_valid && handover_ready;
  assign field_taken = field_valid && field_ready;
  assign overflow_taken = overflow_valid && overflow_ready;
  assign field_count = record_count_of(field_data);

  // announced counts of the events handed over and not yet sent
  logic [FIELD_COUNT_W-1:0] announced[EVENTS_AHEAD];
  logic [AHEAD_INDEX_W-1:0] ahead_write;
  logic [AHEAD_INDEX_W-1:0] ahead_read;
  logic [AHEAD_COUNT_W-1:0] ahead_count;
  logic ahead_pop;

  // position in the event being sent
  expect_e expected;
  logic [FIELD_COUNT_W-1:0] fields_left;
  logic holding;
  logic overflow_expected;

  assign ahead_pop = field_taken && ((expected == EXPECT_SUMMARY &&
      announced[ahead_read] == '0) || (expected == EXPECT_FIELDS && fields_left == 1));

  always_ff @(posedge clk) begin
    if (handover_taken) begin
      announced[ahead_write] <= summary_seen ? record_count : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_write <= '0;
      ahead_read <= '0;
      ahead_count <= '0;
      expected <= EXPECT_HEADER;
      fields_left <= '0;
      holding <= 1'b0;
      overflow_expected <= 1'b0;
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

      if (handover_taken) begin
        holding <= 1'b1;
      end else if (done) begin
        holding <= 1'b0;
      end

      if (handover_taken && descriptor_overflow) begin
        overflow_expected <= 1'b1;
      end else if (overflow_taken && overflow_close) begin
        overflow_expected <= 1'b0;
      end
    end
  end

  // field layout
  field_kind_e kind;
  logic [FIELD_LENGTH_W-1:0] layout_length;
  logic [WORD_W-1:0] beyond;

  assign kind   = field_kind_e'(field_data[KIND_W-1:0]);
  assign beyond = field_data >> field_length;

  always_comb begin
    unique case (kind)
      FIELD_HEAD:
      layout_length =
          FIELD_LENGTH_W'(HEAD_FIELD_W + TOT_W * $countones(field_data[HEAD_FIELD_W-1-:HIT_MAP_W]));
      FIELD_MEMBER:
      layout_length = FIELD_LENGTH_W
          '(MEMBER_FIELD_W + TOT_W * $countones(field_data[MEMBER_FIELD_W-1-:HIT_MAP_W]));
      FIELD_RAW: layout_length = FIELD_LENGTH_W'(RAW_FIELD_W);
      default: layout_length = FIELD_LENGTH_W'(EMPTY_FIELD_W);
    endcase
  end

  // framing of every queued item as the walk pushed it
  logic place_whole[OUTPUT_DEPTH];
  word_type_e place_type[OUTPUT_DEPTH];
  logic [FIELD_COUNT_W-1:0] place_count[OUTPUT_DEPTH];

  always_ff @(posedge clk) begin
    if (stage_push) begin
      place_whole[stage_place] <= 1'b0;
      place_type[stage_place]  <= WORD_RECORD;
      place_count[stage_place] <= '0;
    end
    if (direct_push) begin
      place_whole[direct_place] <= 1'b1;
      place_type[direct_place]  <= header_push ? WORD_HEADER : WORD_SUMMARY;
      place_count[direct_place] <= announced_count;
    end
  end

  // handshakes
  field_held :
  assert property (@(posedge clk) disable iff (checks_off)
      field_valid && !field_ready |=> field_valid &&
      $stable(
      {field_whole, field_last, field_length, field_data}
  ));

  // event framing
  header_after_handover :
  assert property (@(posedge clk) disable iff (checks_off)
      field_valid && expected == EXPECT_HEADER |->
      field_whole && ahead_count != '0 && field_data[WORD_W-1-:WORD_TYPE_W] == WORD_HEADER);

  summary_marked :
  assert property (@(posedge clk) disable iff (checks_off)
      field_valid && expected == EXPECT_SUMMARY |->
      field_whole && field_data[WORD_W-1-:WORD_TYPE_W] == WORD_SUMMARY &&
      field_data[SUMMARY_COMPRESSED_BIT]);

  summary_announces_count :
  assert property (@(posedge clk) disable iff (checks_off)
      field_valid && expected == EXPECT_SUMMARY |->
      field_count == announced[ahead_read]);

  announced_fields :
  assert property (@(posedge clk) disable iff (checks_off)
      field_valid && expected == EXPECT_FIELDS |->
      !field_whole && field_last == (fields_left == 1));

  item_type_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      field_valid |-> field_whole == place_whole[read_place] &&
      field_data[WORD_W-1-:WORD_TYPE_W] == place_type[read_place]);

  summary_count_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      field_valid && place_whole[read_place] && place_type[read_place] == WORD_SUMMARY |->
      field_count == place_count[read_place]);

  events_ahead_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      ahead_count < AHEAD_COUNT_W'(EVENTS_AHEAD));

  field_length_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      field_valid && !field_whole |-> field_length == layout_length && beyond == '0);

  // context ownership
  one_context_held :
  assert property (@(posedge clk) disable iff (checks_off) handover_taken |-> !holding || done);

  done_once :
  assert property (@(posedge clk) disable iff (checks_off) done |-> holding);

  reads_while_held :
  assert property (@(posedge clk) disable iff (checks_off) (seed_read || store_read) |-> holding);

  overflow_when_announced :
  assert property (@(posedge clk) disable iff (checks_off) overflow_taken |-> overflow_expected);

  idle_is_empty :
  assert property (@(posedge clk) disable iff (checks_off) idle |-> !field_valid && !holding);

endmodule

bind khb_cluster_emitter khb_cluster_emitter_checker #(
    .OUTPUT_DEPTH(OUTPUT_DEPTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .handover_valid(context_bus.handover_valid),
    .handover_ready(context_bus.handover_ready),
    .summary_seen(context_bus.descriptor.summary_seen),
    .record_count(context_bus.descriptor.summary.record_count),
    .descriptor_overflow(context_bus.descriptor.overflow),
    .seed_read(context_bus.seed_read),
    .store_read(context_bus.store_read),
    .done(context_bus.done),
    .overflow_valid(overflow_bus.valid),
    .overflow_ready(overflow_bus.ready),
    .overflow_close(overflow_bus.close),
    .field_valid(field_bus.valid),
    .field_ready(field_bus.ready),
    .field_whole(field_bus.whole),
    .field_last(field_bus.last),
    .field_length(field_bus.length),
    .field_data(field_bus.data),
    .stage_push(push_stage),
    .direct_push(push_direct),
    .header_push(walk.phase == PHASE_IDLE),
    .announced_count(tally.announced),
    .stage_place(queue.write_index),
    .direct_place(direct_place),
    .read_place(queue.read_index),
    .idle(idle)
);
