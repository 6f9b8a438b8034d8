module khb_trigger_matcher
  import khb_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic ready,
    khb_timebase_if.client time_bus,
    input config_t active_config,
    input logic trigger_valid,
    input logic [TAG_W-1:0] trigger_tag,
    khb_index_if.client index_bus,
    khb_bank_if.reader bank_bus[NUM_BANKS],
    khb_stream_if.source event_bus,
    khb_gate_if.matcher gate_bus,
    output logic trigger_accepted,
    output logic trigger_lost,
    output logic event_sent,
    output logic run_cap_drop,
    output logic [BUFFER_COUNT_W-1:0] buffer_corrected,
    output logic [BUFFER_COUNT_W-1:0] buffer_uncorrectable,
    output logic [QUEUE_COUNT_W-1:0] queue_corrected,
    output logic queue_uncorrectable
);

  localparam int RUN_POINTER_W = RUN_INDEX_W + 1;
  localparam int BUFFER_POINTER_W = EVENT_INDEX_W + 1;
  localparam int EVENT_DATA_W = 1 + COLUMN_W + RECORD_W;
  localparam int EVENT_CODE_W = EVENT_DATA_W + secded_check_width(EVENT_DATA_W);
  localparam int RUN_DATA_W = EVENT_COUNT_W + NUM_COLUMNS + 1;
  localparam int RUN_CODE_W = RUN_DATA_W + secded_check_width(RUN_DATA_W);
  localparam int USE_W = 3;
  localparam int CAP_CODE_W = 3;
  localparam int SKID_DEPTH = 2;

  // timebase
  logic [CROSSING_W-1:0] write_ptr;
  logic [CROSSING_W-1:0] trigger_ptr;
  logic [CROSSING_W-1:0] expiry_ptr;
  logic [CROSSING_W-1:0] settled_trigger;
  logic [CROSSING_W-1:0] closed_limit;

  assign write_ptr   = time_bus.write_ptr;
  assign trigger_ptr = time_bus.trigger_ptr;
  assign expiry_ptr  = time_bus.expiry_ptr;

  // trigger pointer as of the latest settle phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_trigger <= CROSSING_W'(NUM_SLOTS - 1);
    end else if (time_bus.settle) begin
      settled_trigger <= trigger_ptr;
    end
  end

  assign closed_limit = time_bus.settle ? trigger_ptr : settled_trigger;

  // trigger acceptance
  logic [TRIGGER_INDEX_W:0] queue_count;
  logic [1:0] skid_count;
  logic accepted_here;
  logic accepted_valid;
  logic [CROSSING_W-1:0] accepted_crossing;
  logic [TRIGGER_INDEX_W:0] events_open;
  logic trigger_accept;
  logic skid_room;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [CROSSING_W-1:0] crossing;
    logic [WINDOW_W-1:0] window_less_one;
  } skid_entry_t;

  logic [SKID_DEPTH-1:0] skid_valid;
  skid_entry_t [SKID_DEPTH-1:0] skid;
  logic [SKID_DEPTH-1:0][CROSSING_W-1:0] skid_crossing;
  logic create;
  logic create_ready;
  logic [RUN_INDEX_W-1:0] create_first_run;

  assign skid_count = 2'(skid_valid[0]) + 2'(skid_valid[1]);
  assign accepted_here = accepted_valid && accepted_crossing == trigger_ptr;
  assign skid_room = !skid_valid[1] || create;
  assign trigger_accept = trigger_valid && ready && !accepted_here && skid_room &&
      queue_count + events_open + (TRIGGER_INDEX_W + 1)'(skid_count) <
      (TRIGGER_INDEX_W + 1)'(TRIGGER_DEPTH);
  assign create = skid_valid[0] && create_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_valid <= 1'b0;
      accepted_crossing <= '0;
      trigger_accepted <= 1'b0;
      trigger_lost <= 1'b0;
    end else begin
      if (trigger_accept) begin
        accepted_valid <= 1'b1;
        accepted_crossing <= trigger_ptr;
      end else if (accepted_crossing != trigger_ptr) begin
        accepted_valid <= 1'b0;
      end
      trigger_accepted <= trigger_accept;
      trigger_lost <= trigger_valid && !trigger_accept;
    end
  end

  // Accepted triggers wait here for run descriptors. The wait is a few cycles at most, while
  // runs of a finished event are freed.
  skid_entry_t [SKID_DEPTH-1:0] skid_next;
  logic [SKID_DEPTH-1:0] skid_valid_next;
  logic skid_push_index;

  assign skid_push_index = create ? skid_valid[1] : skid_valid[0];

  always_comb begin
    skid_valid_next = skid_valid;
    skid_next = skid;
    if (create) begin
      skid_valid_next = {1'b0, skid_valid[1]};
      skid_next[0] = skid[1];
    end
    if (trigger_accept) begin
      skid_valid_next[skid_push_index] = 1'b1;
      skid_next[skid_push_index] = '{
          tag: trigger_tag,
          crossing: trigger_ptr,
          window_less_one: active_config.window_less_one
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid <= '0;
    end else begin
      skid_valid <= skid_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    skid <= skid_next;
  end

  always_comb begin
    for (int index = 0; index < SKID_DEPTH; index++) begin
      skid_crossing[index] = skid[index].crossing;
    end
  end

  // run descriptors
  logic [RUN_POINTER_W-1:0] fetch_run;
  logic [CROSSING_W-1:0] fetch_crossing;
  logic [CAP_CODE_W-1:0] fetch_cap_code;
  logic run_done;
  logic [BUFFER_POINTER_W-1:0] run_start;
  logic [BUFFER_POINTER_W-1:0] next_run_start;
  logic [RUN_POINTER_W-1:0] copy_run;
  logic [RUN_INDEX_W-1:0] stage_index;
  logic [CROSSING_W-1:0] stage_crossing;
  logic [CAP_CODE_W-1:0] stage_cap_code;
  logic [RUN_POINTER_W-1:0] gate_run;
  logic [CROSSING_W-1:0] gate_crossing;
  logic [BUFFER_POINTER_W-1:0] buffer_tail;
  logic [BUFFER_POINTER_W-1:0] buffer_head;
  logic [RUN_INDEX_W-1:0] start_run;
  logic [BUFFER_POINTER_W-1:0] start_value;
  logic release_valid;
  logic [RUN_INDEX_W-1:0] release_first_run;
  logic [WINDOW_W:0] release_count;
  logic [RUN_POINTER_W-1:0] run_head;
  logic [RUN_POINTER_W-1:0] run_tail;
  logic [NUM_RUNS-1:0][USE_W-1:0] run_use;
  logic [NUM_RUNS-1:0] run_decrement;
  logic [NUM_RUNS-1:0][CAP_CODE_W-1:0] run_cap_code;

  khb_run_table u_run_table (
      .clk(clk),
      .rst_n(rst_n),
      .trigger_ptr(trigger_ptr),
      .closed_limit(closed_limit),
      .create_valid(skid_valid[0]),
      .create_crossing(skid[0].crossing),
      .create_window_less_one(skid[0].window_less_one),
      .create_ready(create_ready),
      .create_first_run(create_first_run),
      .hold_valid(skid_valid),
      .hold_crossing(skid_crossing),
      .fetch_index(fetch_run[RUN_INDEX_W-1:0]),
      .fetch_crossing(fetch_crossing),
      .fetch_cap_code(fetch_cap_code),
      .stage_index(stage_index),
      .stage_crossing(stage_crossing),
      .stage_cap_code(stage_cap_code),
      .run_done(run_done),
      .run_start(run_start),
      .next_run_start(next_run_start),
      .copy_run(copy_run),
      .gate_index(gate_run[RUN_INDEX_W-1:0]),
      .gate_crossing(gate_crossing),
      .buffer_tail(buffer_tail),
      .start_run(start_run),
      .start_value(start_value),
      .release_valid(release_valid),
      .release_first_run(release_first_run),
      .release_count(release_count),
      .run_head(run_head),
      .run_tail(run_tail),
      .run_use(run_use),
      .run_decrement(run_decrement),
      .run_cap_code(run_cap_code)
  );

  // trigger queue
  logic queue_pop;
  logic head_valid;
  logic [TAG_W-1:0] head_tag;
  logic [CROSSING_W-1:0] head_crossing;
  logic [WINDOW_W-1:0] head_window_less_one;
  logic [RUN_INDEX_W-1:0] head_first_run;
  logic head_uncorrectable;

  khb_trigger_queue #(
      .TRIPLICATE(TRIPLICATE)
  ) u_trigger_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(create),
      .push_tag(skid[0].tag),
      .push_crossing(skid[0].crossing),
      .push_window_less_one(skid[0].window_less_one),
      .push_first_run(create_first_run),
      .pop(queue_pop),
      .head_valid(head_valid),
      .head_tag(head_tag),
      .head_crossing(head_crossing),
      .head_window_less_one(head_window_less_one),
      .head_first_run(head_first_run),
      .head_uncorrectable(head_uncorrectable),
      .count(queue_count),
      .corrected(queue_corrected)
  );

  // bank ports
  logic [NUM_BANKS-1:0] bank_read_valid;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] bank_read_entry;
  logic [NUM_BANKS-1:0] bank_read_ready;
  logic [NUM_BANKS-1:0] bank_response_valid;
  record_t [NUM_BANKS-1:0] bank_response_record;
  logic [NUM_BANKS-1:0] bank_response_record_error;
  link_t [NUM_BANKS-1:0] bank_response_link;
  logic [NUM_BANKS-1:0] bank_response_link_error;
  logic [NUM_BANKS-1:0] bank_reader_quarantine;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_bus[bank].read_valid = bank_read_valid[bank];
    assign bank_bus[bank].read_entry = bank_read_entry[bank];
    assign bank_bus[bank].reader_quarantine = bank_reader_quarantine[bank];
    assign bank_read_ready[bank] = bank_bus[bank].read_ready;
    assign bank_response_valid[bank] = bank_bus[bank].response_valid;
    assign bank_response_record[bank] = bank_bus[bank].response_record;
    assign bank_response_record_error[bank] = bank_bus[bank].response_record_error;
    assign bank_response_link[bank] = bank_bus[bank].response_link;
    assign bank_response_link_error[bank] = bank_bus[bank].response_link_error;
  end

  // index port, read only
  logic index_read_request;
  logic [CROSSING_W-1:0] index_read_slot;
  logic index_read_grant;
  logic index_read_valid;

  assign index_bus.read_request = index_read_request;
  assign index_bus.read_slot = index_read_slot;
  assign index_read_grant = index_bus.read_grant;
  assign index_read_valid = index_bus.read_valid;
  assign index_bus.write_request = 1'b0;
  assign index_bus.write_slot = '0;
  assign index_bus.write_select = '0;
  assign index_bus.write_data = '0;

  // crossing reader
  logic buffer_write;
  logic [EVENT_INDEX_W-1:0] buffer_write_address;
  logic [EVENT_CODE_W-1:0] buffer_write_codeword;
  logic run_write;
  logic [RUN_INDEX_W-1:0] run_write_address;
  logic [RUN_CODE_W-1:0] run_write_codeword;
  logic finish_held;
  logic held_valid;
  logic held_ready;
  logic store_corrected;
  logic store_uncorrectable;

  khb_crossing_reader u_reader (
      .clk(clk),
      .rst_n(rst_n),
      .write_ptr(write_ptr),
      .expiry_ptr(expiry_ptr),
      .closed_limit(closed_limit),
      .run_head(run_head),
      .copy_index(copy_run[RUN_INDEX_W-1:0]),
      .fetch_run(fetch_run),
      .fetch_crossing(fetch_crossing),
      .fetch_cap_code(fetch_cap_code),
      .stage_index(stage_index),
      .stage_crossing(stage_crossing),
      .stage_cap_code(stage_cap_code),
      .run_done(run_done),
      .run_start(run_start),
      .next_run_start(next_run_start),
      .buffer_tail(buffer_tail),
      .buffer_head(buffer_head),
      .index_read_request(index_read_request),
      .index_read_slot(index_read_slot),
      .index_read_grant(index_read_grant),
      .index_read_valid(index_read_valid),
      .index_read_data(index_bus.read_data),
      .index_read_uncorrectable(index_bus.read_uncorrectable),
      .bank_read_valid(bank_read_valid),
      .bank_read_entry(bank_read_entry),
      .bank_read_ready(bank_read_ready),
      .bank_response_record(bank_response_record),
      .bank_response_record_error(bank_response_record_error),
      .bank_response_link(bank_response_link),
      .bank_response_link_error(bank_response_link_error),
      .bank_reader_quarantine(bank_reader_quarantine),
      .buffer_write(buffer_write),
      .buffer_write_address(buffer_write_address),
      .buffer_write_codeword(buffer_write_codeword),
      .run_write(run_write),
      .run_write_address(run_write_address),
      .run_write_codeword(run_write_codeword),
      .finish_held(finish_held),
      .held_valid(held_valid),
      .held_ready(held_ready),
      .held_list(gate_bus.held_list),
      .held_list_bad(gate_bus.held_list_bad),
      .held_counts(gate_bus.held_counts),
      .held_counts_bad(gate_bus.held_counts_bad),
      .run_cap_drop(run_cap_drop),
      .store_corrected(store_corrected),
      .store_uncorrectable(store_uncorrectable)
  );

  // event buffer and run descriptors
  logic buffer_read;
  logic [EVENT_INDEX_W-1:0] buffer_read_address;
  logic [EVENT_CODE_W-1:0] buffer_read_codeword;
  logic run_read;
  logic [RUN_INDEX_W-1:0] run_read_address;
  logic [RUN_CODE_W-1:0] run_read_codeword;

  khb_ram_1r1w #(
      .DEPTH(EVENT_BUFFER_DEPTH),
      .WIDTH(EVENT_CODE_W)
  ) u_event_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(buffer_read),
      .read_address(buffer_read_address),
      .read_data(buffer_read_codeword),
      .write_enable(buffer_write),
      .write_address(buffer_write_address),
      .write_data(buffer_write_codeword)
  );

  khb_ram_1r1w #(
      .DEPTH(NUM_RUNS),
      .WIDTH(RUN_CODE_W)
  ) u_run_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(run_read),
      .read_address(run_read_address),
      .read_data(run_read_codeword),
      .write_enable(run_write),
      .write_address(run_write_address),
      .write_data(run_write_codeword)
  );

  // event builder
  logic event_valid;
  logic [WORD_W-1:0] event_data;
  logic event_ready;
  logic [BUFFER_COUNT_W-1:0] builder_corrected;
  logic [BUFFER_COUNT_W-1:0] builder_uncorrectable;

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
      .pop(queue_pop),
      .events_open(events_open),
      .trigger_loss(trigger_valid && !trigger_accept),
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
      .event_valid(event_valid),
      .event_data(event_data),
      .event_ready(event_ready),
      .event_sent(event_sent),
      .buffer_corrected(builder_corrected),
      .buffer_uncorrectable(builder_uncorrectable),
      .queue_uncorrectable(queue_uncorrectable)
  );

  assign event_bus.valid = event_valid;
  assign event_bus.data = event_data;
  assign event_ready = event_bus.ready;

  assign buffer_corrected = builder_corrected + BUFFER_COUNT_W'(store_corrected);
  assign buffer_uncorrectable = builder_uncorrectable + BUFFER_COUNT_W'(store_uncorrectable);

  // Runs [copy_run, gate_run) are held. The oldest run that is not held decides the gate.
  logic [RUN_POINTER_W-1:0] held_count;
  logic hold_taken;
  logic gate_pending;
  logic gate_fetched;
  logic gate_at_expiry;
  logic expiry_due;
  logic skid_at_expiry;
  logic release_ready;
  logic release_hold;

  assign hold_taken = gate_bus.hold_taken;
  assign held_ready = gate_bus.held_ready;
  assign gate_bus.held_valid = held_valid;
  assign finish_held = held_count != '0 || hold_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
      gate_run   <= '0;
    end else begin
      if (hold_taken && !(run_done && finish_held)) begin
        held_count <= held_count + 1'b1;
      end else if (!hold_taken && run_done && finish_held) begin
        held_count <= held_count - 1'b1;
      end
      if (hold_taken || (run_done && !finish_held)) begin
        gate_run <= gate_run + 1'b1;
      end
    end
  end

  assign gate_pending = gate_run != run_head;
  assign gate_fetched = gate_run != fetch_run;
  assign gate_at_expiry = gate_pending && gate_crossing == expiry_ptr;
  assign expiry_due = CROSSING_W'(write_ptr - expiry_ptr) >= CROSSING_W'(SLOT_DEADLINE);
  assign skid_at_expiry = (skid_valid[0] && skid[0].crossing == expiry_ptr) ||
      (skid_valid[1] && skid[1].crossing == expiry_ptr);
  assign release_ready = !gate_at_expiry && !skid_at_expiry;
  assign release_hold = gate_at_expiry && expiry_due && gate_fetched;

  assign gate_bus.release_ready = release_ready;
  assign gate_bus.release_hold = release_hold;
  assign gate_bus.release_crossing = expiry_ptr;

  logic unused_inputs;

  assign unused_inputs = ^{
      active_config.latency,
      active_config.threshold,
      active_config.quota,
      active_config.scrub_interval,
      time_bus.phase,
      time_bus.boundary
  };

endmodule
