module khb_matcher_unit
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,

    // timebase and configuration
    input logic [PHASE_W-1:0] phase,
    input logic boundary,
    input logic settle,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic [CROSSING_W-1:0] trigger_ptr,
    input logic [CROSSING_W-1:0] expiry_ptr,
    input logic [CROSSING_W-1:0] latency,
    input logic [WINDOW_W-1:0] window_less_one,

    // trigger input
    input logic trigger_valid,
    input logic [TAG_W-1:0] trigger_tag,

    // crossing index, reader port
    output logic index_read_request,
    output logic [CROSSING_W-1:0] index_read_slot,
    input logic index_read_grant,
    input logic index_read_valid,
    input logic [$bits(slot_t)-1:0] index_read_data,
    input logic [$bits(slot_select_t)-1:0] index_read_uncorrectable,
    output logic index_write_request,

    // banks, reader side
    input logic [NUM_BANKS-1:0] in_service,
    input logic [NUM_BANKS-1:0] quarantined,
    output logic [NUM_BANKS-1:0] bank_read_valid,
    output logic [NUM_BANKS-1:0][ENTRY_W-1:0] bank_read_entry,
    input logic [NUM_BANKS-1:0] bank_read_ready,
    input logic [NUM_BANKS-1:0] bank_response_valid,
    input logic [NUM_BANKS-1:0][RECORD_W-1:0] bank_response_record,
    input logic [NUM_BANKS-1:0] bank_response_record_error,
    input logic [NUM_BANKS-1:0][LINK_W-1:0] bank_response_link,
    input logic [NUM_BANKS-1:0] bank_response_link_error,
    output logic [NUM_BANKS-1:0] reader_quarantine,

    // event stream
    output logic event_valid,
    output logic [WORD_W-1:0] event_data,
    input logic event_ready,

    // release gate
    output logic release_ready,
    output logic [CROSSING_W-1:0] release_crossing,
    output logic release_hold,
    input logic hold_taken,
    output logic held_valid,
    input logic held_ready,
    output logic [NUM_BANKS-1:0][LIST_W-1:0] held_list,
    output logic [NUM_BANKS-1:0] held_list_bad,
    output logic [$bits(column_counts_t)-1:0] held_counts,
    output logic held_counts_bad,

    // counter pulses
    output logic trigger_accepted,
    output logic trigger_lost,
    output logic event_sent,
    output logic run_cap_drop,
    output logic [BUFFER_COUNT_W-1:0] buffer_corrected,
    output logic [BUFFER_COUNT_W-1:0] buffer_uncorrectable,
    output logic [QUEUE_COUNT_W-1:0] queue_corrected,
    output logic queue_uncorrectable
);

  khb_timebase_if time_bus ();
  khb_index_if index_bus ();
  khb_bank_if bank_bus[NUM_BANKS] ();
  khb_stream_if #(.WIDTH(WORD_W)) event_bus ();
  khb_gate_if gate_bus ();

  config_t active_config;

  // timebase
  assign time_bus.phase = phase;
  assign time_bus.boundary = boundary;
  assign time_bus.settle = settle;
  assign time_bus.write_ptr = write_ptr;
  assign time_bus.trigger_ptr = trigger_ptr;
  assign time_bus.expiry_ptr = expiry_ptr;
  assign time_bus.expiry_advance = 1'b0;

  assign active_config.latency = latency;
  assign active_config.window_less_one = window_less_one;
  assign active_config.threshold = THRESHOLD_W'(THRESHOLD_RESET);
  assign active_config.quota = '{default: QUOTA_W'(QUOTA_RESET)};
  assign active_config.scrub_interval = '0;

  // index reader port
  assign index_read_request = index_bus.read_request;
  assign index_read_slot = index_bus.read_slot;
  assign index_bus.read_grant = index_read_grant;
  assign index_bus.read_yield = 1'b0;
  assign index_bus.read_valid = index_read_valid;
  assign index_bus.read_data = index_read_data;
  assign index_bus.read_uncorrectable = index_read_uncorrectable;
  assign index_write_request = index_bus.write_request;

  // banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_bus[bank].in_service = in_service[bank];
    assign bank_bus[bank].quarantined = quarantined[bank];
    assign bank_read_valid[bank] = bank_bus[bank].read_valid;
    assign bank_read_entry[bank] = bank_bus[bank].read_entry;
    assign bank_bus[bank].read_ready = bank_read_ready[bank];
    assign bank_bus[bank].response_valid = bank_response_valid[bank];
    assign bank_bus[bank].response_record = bank_response_record[bank];
    assign bank_bus[bank].response_record_error = bank_response_record_error[bank];
    assign bank_bus[bank].response_link = bank_response_link[bank];
    assign bank_bus[bank].response_link_error = bank_response_link_error[bank];
    assign reader_quarantine[bank] = bank_bus[bank].reader_quarantine;
  end

  // event stream
  assign event_valid = event_bus.valid;
  assign event_data = event_bus.data;
  assign event_bus.ready = event_ready;

  assign release_ready = gate_bus.release_ready;
  assign release_crossing = gate_bus.release_crossing;
  assign release_hold = gate_bus.release_hold;
  assign gate_bus.hold_taken = hold_taken;
  assign held_valid = gate_bus.held_valid;
  assign gate_bus.held_ready = held_ready;
  assign held_list = gate_bus.held_list;
  assign held_list_bad = gate_bus.held_list_bad;
  assign held_counts = gate_bus.held_counts;
  assign held_counts_bad = gate_bus.held_counts_bad;

  khb_trigger_matcher u_matcher (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .time_bus(time_bus),
      .active_config(active_config),
      .trigger_valid(trigger_valid),
      .trigger_tag(trigger_tag),
      .index_bus(index_bus),
      .bank_bus(bank_bus),
      .event_bus(event_bus),
      .gate_bus(gate_bus),
      .trigger_accepted(trigger_accepted),
      .trigger_lost(trigger_lost),
      .event_sent(event_sent),
      .run_cap_drop(run_cap_drop),
      .buffer_corrected(buffer_corrected),
      .buffer_uncorrectable(buffer_uncorrectable),
      .queue_corrected(queue_corrected),
      .queue_uncorrectable(queue_uncorrectable)
  );

endmodule
