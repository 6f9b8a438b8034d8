module khb_cluster_finder_checker
  import khb_pkg::*;
  import khb_cluster_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // fill requests
    input logic fill_valid,
    input logic fill_ready,
    input fill_op_e fill_op,
    input logic fill_last,
    input logic fill_error,
    input logic fill_overflow,
    input logic [WORD_W-1:0] fill_word,
    input logic fill_raw,

    // hand-over and reads
    input logic handover_valid,
    input logic handover_ready,
    input logic handover_context,
    input context_t descriptor,
    input logic store_read,
    input logic [STORE_ADDRESS_W-1:0] store_address,
    input logic done,

    // finder state
    input logic [CONTEXTS-1:0][1:0] state,
    input logic [CONTEXTS-1:0][RECORD_COUNT_W-1:0] records,
    input logic [CONTEXTS-1:0][RECORD_COUNT_W-1:0] seeds,
    input logic [CONTEXTS-1:0][RECORD_COUNT_W-1:0] raws,
    input seed_t seed_table[CONTEXTS][CONTEXT_RECORDS],

    // seed update and store write
    input logic seed_update,
    input logic update_joined,
    input logic update_context,
    input logic [CONTEXT_RECORDS-1:0] update_seed,
    input logic [POSITION_W-1:0] update_position,
    input logic [OFFSET_W-1:0] update_offset,
    input logic [COLUMN_W-1:0] update_column,
    input logic [REGION_W-1:0] update_region,
    input logic store_write,
    input logic [STORE_ADDRESS_W-1:0] write_address
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] FILLING = 2'd1;
  localparam logic [1:0] COMPLETE = 2'd2;
  localparam logic [1:0] DRAINING = 2'd3;
  localparam logic [RECORD_COUNT_W-1:0] CAPACITY = RECORD_COUNT_W'(CONTEXT_RECORDS);
  localparam int PENDING_W = $clog2(CONTEXTS + 1);
  localparam int NEIGHBOUR_W = $clog2(NEIGHBOURS);

  // column and region steps of the mask bits, as (dc + 1, dr + 1)
  localparam logic [NEIGHBOURS-1:0][1:0] COLUMN_STEP = {
    2'd2, 2'd2, 2'd2, 2'd1, 2'd1, 2'd0, 2'd0, 2'd0
  };
  localparam logic [NEIGHBOURS-1:0][1:0] REGION_STEP = {
    2'd2, 2'd1, 2'd0, 2'd2, 2'd0, 2'd2, 2'd1, 2'd0
  };

  // The simulator can see a clock edge at time zero, before the testbench drives reset, so
  // the checks start once a reset has been seen.
  logic reset_seen;

  initial reset_seen = 1'b0;

  // A test that deposits an upset in a header or summary word held in a context sets this
  // flag, because the descriptor handed over then differs from the words taken.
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

  // expected descriptor of a completed event
  typedef struct packed {
    logic [WORD_W-1:0] header;
    logic [WORD_W-1:0] summary;
    logic [RECORD_COUNT_W-1:0] records;
    logic [RECORD_COUNT_W-1:0] raws;
    logic summary_seen;
    logic error;
    logic overflow;
  } event_t;

  logic take;
  logic header_take;
  logic record_take;
  logic completion;
  logic handover_take;
  logic event_open;
  event_t current;
  event_t finished;
  event_t queue[CONTEXTS];
  logic [PENDING_W-1:0] pending;
  logic [1:0] write_due;
  logic [1:0] first_completed;
  logic handover_taken_before;
  logic queue_slot;
  logic write_context;
  logic read_context;

  assign take = fill_valid && fill_ready;
  assign header_take = take && fill_op == FILL_HEADER;
  assign record_take = take && event_open && fill_op == FILL_RECORD;
  assign completion = take && (event_open || header_take) && (fill_last || fill_op == FILL_CLOSE);
  assign handover_take = handover_valid && handover_ready;

  assign write_context = write_address >= STORE_ADDRESS_W'(CONTEXT_SLOTS);
  assign read_context = store_address >= STORE_ADDRESS_W'(CONTEXT_SLOTS);

  // completed events wait in hand-over order
  assign queue_slot = (pending == '0 || pending == 1 && handover_take) ? 1'b0 : 1'b1;

  // the event as the requests build it
  always_comb begin
    finished = current;
    if (header_take) begin
      finished = '0;
      finished.header = fill_word;
    end
    if (take && (event_open || header_take)) begin
      if (fill_op == FILL_SUMMARY) begin
        finished.summary_seen = 1'b1;
        finished.summary = fill_word;
      end
      if (fill_op == FILL_RECORD && finished.records != CAPACITY) begin
        finished.records = finished.records + 1'b1;
        finished.raws = finished.raws + RECORD_COUNT_W'(fill_raw);
      end
      finished.error = finished.error || fill_error;
      finished.overflow = fill_overflow;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_open <= 1'b0;
      current <= '0;
      pending <= '0;
      write_due <= '0;
      first_completed <= '0;
      handover_taken_before <= 1'b0;
    end else begin
      if (completion) begin
        event_open <= 1'b0;
      end else if (header_take) begin
        event_open <= 1'b1;
      end
      if (take) begin
        current <= finished;
      end

      if (handover_take) begin
        queue[0] <= queue[1];
      end
      if (completion) begin
        queue[queue_slot] <= finished;
      end
      pending <= pending + PENDING_W'(completion) - PENDING_W'(handover_take);

      write_due <= {write_due[0], record_take && current.records != CAPACITY};
      first_completed <= {first_completed[0], completion && !queue_slot};
      handover_taken_before <= handover_take;
    end
  end

  // fill side
  header_waits_only_for_a_context :
  assert property (@(posedge clk) disable iff (checks_off)
      fill_valid && !event_open && (state[0] == FREE || state[1] == FREE) |-> fill_ready);

  // The parser closes an open event before it sends the next header.
  header_only_between_events :
  assert property (@(posedge clk) disable iff (checks_off)
      fill_valid && fill_op == FILL_HEADER |-> !event_open);

  other_requests_never_wait :
  assert property (@(posedge clk) disable iff (checks_off)
      fill_valid && fill_op != FILL_HEADER |-> fill_ready);

  contexts_never_both_filled :
  assert property (@(posedge clk) disable iff (checks_off)
      !(state[0] == FILLING && state[1] == FILLING));

  one_store_write_per_record :
  assert property (@(posedge clk) disable iff (checks_off) store_write == write_due[1]);

  one_seed_per_record :
  assert property (@(posedge clk) disable iff (checks_off) seed_update |-> $onehot(update_seed));

  store_write_to_filled_context :
  assert property (@(posedge clk) disable iff (checks_off)
      store_write |-> state[write_context] inside {FILLING, COMPLETE});

  // seeds and members
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_context
    seeds_within_capacity :
    assert property (@(posedge clk) disable iff (checks_off)
        records[index] <= CAPACITY &&
        RECORD_COUNT_W'(seeds[index] + raws[index]) <= records[index] &&
        seeds[index] <= records[index] && raws[index] <= records[index]);
  end

  // seed key before the update
  logic [OFFSET_W-1:0] seed_offset;
  logic [COLUMN_W-1:0] seed_column;
  logic [REGION_W-1:0] seed_region;
  logic [NEIGHBOURS-1:0] seed_mask;
  logic seed_intact;
  logic [NEIGHBOURS-1:0] position_bit;
  logic [NEIGHBOUR_W-1:0] mask_bit;
  logic [COLUMN_W:0] column_step;
  logic [REGION_W:0] region_step;
  logic [COLUMN_W:0] column_step_expected;
  logic [REGION_W:0] region_step_expected;

  always_comb begin
    seed_offset = '0;
    seed_column = '0;
    seed_region = '0;
    seed_mask   = '0;
    seed_intact = 1'b1;
    for (int index = 0; index < CONTEXT_RECORDS; index++) begin
      if (update_seed[index]) begin
        seed_intact = !(^seed_table[update_context][index]);
        seed_offset = seed_table[update_context][index].offset;
        seed_column = seed_table[update_context][index].column;
        seed_region = seed_table[update_context][index].region;
        seed_mask   = seed_table[update_context][index].mask;
      end
    end
  end

  assign position_bit = NEIGHBOURS'(1) << update_position;
  assign mask_bit = NEIGHBOUR_W'(update_position);
  assign column_step_expected = (COLUMN_W + 1)'(COLUMN_STEP[mask_bit]);
  assign region_step_expected = (REGION_W + 1)'(REGION_STEP[mask_bit]);
  assign column_step = {1'b0, update_column} + 1'b1 - {1'b0, seed_column};
  assign region_step = {1'b0, update_region} + 1'b1 - {1'b0, seed_region};

  // An upset of the seed key between the compare and the update breaks both facts below, and
  // the key's parity then carries the error to the head field, so only intact keys are checked.
  mask_bit_set_once :
  assert property (@(posedge clk) disable iff (checks_off)
      seed_update && update_joined && seed_intact |->
      update_position < POSITION_W'(NEIGHBOURS) && (seed_mask & position_bit) == '0);

  member_is_neighbour :
  assert property (@(posedge clk) disable iff (checks_off)
      seed_update && update_joined && seed_intact |-> update_offset == seed_offset &&
      column_step == column_step_expected && region_step == region_step_expected);

  new_seed_at_count :
  assert property (@(posedge clk) disable iff (checks_off)
      seed_update && !update_joined |->
      update_seed == CONTEXT_RECORDS'(1) << seeds[update_context] &&
      update_position == POSITION_W'(SEED_POSITION));

  // drain side
  store_read_of_drained_context :
  assert property (@(posedge clk) disable iff (checks_off)
      store_read |-> state[read_context] == DRAINING);

  store_ports_never_meet :
  assert property (@(posedge clk) disable iff (checks_off)
      !(store_read && store_write && store_address == write_address));

  handover_of_completed_context :
  assert property (@(posedge clk) disable iff (checks_off)
      handover_valid |-> pending != '0 && state[handover_context] == COMPLETE);

  descriptor_of_event :
  assert property (@(posedge clk) disable iff (checks_off)
      handover_valid && pending != '0 |->
      descriptor.header == queue[0].header && descriptor.records == queue[0].records &&
      descriptor.summary_seen == queue[0].summary_seen &&
      (!queue[0].summary_seen || descriptor.summary == queue[0].summary) &&
      descriptor.raws == queue[0].raws &&
      {1'b0, descriptor.seeds} + {1'b0, descriptor.raws} <= {1'b0, descriptor.records} &&
      descriptor.error == queue[0].error && descriptor.overflow == queue[0].overflow);

  handover_within_two_cycles :
  assert property (@(posedge clk) disable iff (checks_off)
      first_completed[1] |-> handover_valid || handover_taken_before);

  done_only_while_draining :
  assert property (@(posedge clk) disable iff (checks_off)
      done |-> state[0] == DRAINING || state[1] == DRAINING);

endmodule

bind khb_cluster_finder khb_cluster_finder_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fill_valid(fill_bus.valid),
    .fill_ready(fill_bus.ready),
    .fill_op(fill_bus.op),
    .fill_last(fill_bus.last),
    .fill_error(fill_bus.error),
    .fill_overflow(fill_bus.overflow),
    .fill_word(fill_bus.word),
    .fill_raw(fill_bus.record.raw),
    .handover_valid(context_bus.handover_valid),
    .handover_ready(context_bus.handover_ready),
    .handover_context(context_bus.handover_context),
    .descriptor(context_bus.descriptor),
    .store_read(context_bus.store_read),
    .store_address(context_bus.store_address),
    .done(context_bus.done),
    .state(ownership.state),
    .records({counts[1].records, counts[0].records}),
    .seeds({counts[1].seeds, counts[0].seeds}),
    .raws({counts[1].raws, counts[0].raws}),
    .seed_table(seed_table),
    .seed_update(pick_clustered),
    .update_joined(joined),
    .update_context(pick_context),
    .update_seed(seed_select),
    .update_position(member_position),
    .update_offset(pick_key.offset),
    .update_column(pick_key.column),
    .update_region(pick_key.region),
    .store_write(write_valid),
    .write_address(write_address)
);
