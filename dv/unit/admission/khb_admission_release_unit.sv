module khb_admission_release_unit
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
    output logic expiry_advance,
    input logic [THRESHOLD_W-1:0] threshold,
    input logic [NUM_COLUMNS-1:0][QUOTA_W-1:0] quota,

    // record stream
    input logic record_valid,
    input logic [$bits(column_record_t)-1:0] record_data,
    output logic record_ready,

    // matcher gate
    input logic release_ready,
    input logic release_hold,
    output logic hold_taken,
    input logic held_valid,
    output logic held_ready,
    input logic [NUM_BANKS-1:0][$bits(list_t)-1:0] held_list,
    input logic [NUM_BANKS-1:0] held_list_bad,
    input logic [$bits(column_counts_t)-1:0] held_counts,
    input logic held_counts_bad,
    output logic [RUN_INDEX_W:0] held_count,
    output logic held_return,

    // audit reload
    input logic reload_valid,
    input logic [COLUMN_W-1:0] reload_column,
    input logic [USAGE_W-1:0] reload_value,

    // observed
    output logic release_start,
    output logic release_read_valid,
    output logic [$bits(slot_t)-1:0] release_read_data,
    output logic [$bits(slot_select_t)-1:0] release_read_uncorrectable,
    output logic [NUM_BANKS-1:0][ENTRY_W:0] free_count,
    output logic [NUM_BANKS-1:0][1:0] prefetch_count,
    output logic [NUM_BANKS-1:0] splice_valid,
    output logic [NUM_BANKS-1:0] splice_coming,
    output logic [NUM_BANKS-1:0] in_service,
    output logic [NUM_BANKS-1:0] has_free,
    output logic [NUM_BANKS-1:0] append_valid,
    output logic [NUM_BANKS-1:0] sweeping,
    output logic [NUM_COLUMNS-1:0][USAGE_W-1:0] usage,
    output logic [USAGE_W-1:0] shared,
    output logic [NUM_COLUMNS-1:0] refused,
    output logic [NUM_COLUMNS-1:0] late,
    output logic clearing
);

  khb_timebase_if time_bus ();
  khb_stream_if #(.WIDTH($bits(column_record_t))) record_bus ();
  khb_index_if admission_index ();
  khb_index_if release_index ();
  khb_index_if reader_index ();
  khb_index_if scrub_index ();
  khb_bank_if bank_bus[NUM_BANKS] ();
  khb_usage_if usage_bus ();
  khb_audit_if audit_bus ();
  khb_gate_if gate_bus ();

  config_t active_config;

  assign time_bus.phase = phase;
  assign time_bus.boundary = boundary;
  assign time_bus.settle = settle;
  assign time_bus.write_ptr = write_ptr;
  assign time_bus.trigger_ptr = trigger_ptr;
  assign time_bus.expiry_ptr = expiry_ptr;
  assign expiry_advance = time_bus.expiry_advance;

  assign active_config.latency = '0;
  assign active_config.window_less_one = '0;
  assign active_config.threshold = threshold;
  assign active_config.quota = quota;
  assign active_config.scrub_interval = '0;

  assign record_bus.valid = record_valid;
  assign record_bus.data = record_data;
  assign record_ready = record_bus.ready;

  // the test plays the matcher
  assign gate_bus.release_ready = release_ready;
  assign gate_bus.release_crossing = expiry_ptr;
  assign gate_bus.release_hold = release_hold;
  assign hold_taken = gate_bus.hold_taken;
  assign gate_bus.held_valid = held_valid;
  assign held_ready = gate_bus.held_ready;
  assign gate_bus.held_list = held_list;
  assign gate_bus.held_list_bad = held_list_bad;
  assign gate_bus.held_counts = held_counts;
  assign gate_bus.held_counts_bad = held_counts_bad;
  assign held_count = audit_bus.held_count;
  assign held_return = audit_bus.held_return;

  // reader and scrubber idle
  assign reader_index.read_request = 1'b0;
  assign reader_index.read_slot = '0;
  assign reader_index.write_request = 1'b0;
  assign reader_index.write_slot = '0;
  assign reader_index.write_select = '0;
  assign reader_index.write_data = '0;
  assign scrub_index.read_request = 1'b0;
  assign scrub_index.read_slot = '0;
  assign scrub_index.write_request = 1'b0;
  assign scrub_index.write_slot = '0;
  assign scrub_index.write_select = '0;
  assign scrub_index.write_data = '0;

  assign audit_bus.reload_valid = reload_valid;
  assign audit_bus.reload_column = reload_column;
  assign audit_bus.reload_value = reload_value;
  assign usage = audit_bus.usage;
  assign shared = audit_bus.shared;

  assign release_start = release_index.read_request && release_index.read_grant;
  assign release_read_valid = release_index.read_valid;
  assign release_read_data = release_index.read_data;
  assign release_read_uncorrectable = release_index.read_uncorrectable;
  assign prefetch_count = audit_bus.prefetch_count;
  assign splice_coming = usage_bus.splice_coming;

  logic [NUM_BANKS-1:0] data_corrected;
  logic [NUM_BANKS-1:0] data_uncorrectable;
  logic [NUM_BANKS-1:0] link_corrected;
  logic [NUM_BANKS-1:0] link_uncorrectable;
  logic [NUM_BANKS-1:0][BANK_STATE_COUNT_W-1:0] bank_state_corrected;
  logic [NUM_BANKS-1:0][BANK_STATE_COUNT_W-1:0] bank_state_uncorrectable;
  logic [ADMISSION_STATE_COUNT_W-1:0] state_corrected;
  logic [ADMISSION_STATE_COUNT_W-1:0] state_uncorrectable;
  logic index_corrected;
  logic index_uncorrectable;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    khb_bank u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .bank_bus(bank_bus[bank]),
        .data_corrected(data_corrected[bank]),
        .data_uncorrectable(data_uncorrectable[bank]),
        .link_corrected(link_corrected[bank]),
        .link_uncorrectable(link_uncorrectable[bank]),
        .state_corrected(bank_state_corrected[bank]),
        .state_uncorrectable(bank_state_uncorrectable[bank])
    );

    assign in_service[bank] = bank_bus[bank].in_service;
    assign has_free[bank] = bank_bus[bank].has_free;
    assign append_valid[bank] = bank_bus[bank].append_valid;
    assign sweeping[bank] = bank_bus[bank].sweeping;
    assign free_count[bank] = bank_bus[bank].free_count;
    assign splice_valid[bank] = bank_bus[bank].splice_valid;

    assign bank_bus[bank].read_valid = 1'b0;
    assign bank_bus[bank].read_entry = '0;
    assign bank_bus[bank].reader_quarantine = 1'b0;
    assign bank_bus[bank].scrub_data_valid = 1'b0;
    assign bank_bus[bank].scrub_data_entry = '0;
    assign bank_bus[bank].scrub_link_valid = 1'b0;
    assign bank_bus[bank].scrub_link_entry = '0;
    assign bank_bus[bank].scrub_rebuild = 1'b0;
    assign bank_bus[bank].scrub_quarantine = 1'b0;
  end

  khb_admission u_admission (
      .clk(clk),
      .rst_n(rst_n),
      .time_bus(time_bus),
      .active_config(active_config),
      .record_bus(record_bus),
      .index_bus(admission_index),
      .bank_bus(bank_bus),
      .usage_bus(usage_bus),
      .audit_bus(audit_bus),
      .refused(refused),
      .late(late),
      .state_corrected(state_corrected),
      .state_uncorrectable(state_uncorrectable)
  );

  khb_release u_release (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .time_bus(time_bus),
      .index_bus(release_index),
      .bank_bus(bank_bus),
      .usage_bus(usage_bus),
      .audit_bus(audit_bus),
      .gate_bus(gate_bus)
  );

  khb_crossing_index u_index (
      .clk(clk),
      .rst_n(rst_n),
      .time_bus(time_bus),
      .admission_bus(admission_index),
      .release_bus(release_index),
      .reader_bus(reader_index),
      .scrub_bus(scrub_index),
      .clearing(clearing),
      .corrected(index_corrected),
      .uncorrectable(index_uncorrectable)
  );

endmodule
