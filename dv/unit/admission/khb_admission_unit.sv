module khb_admission_unit
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // timebase and configuration
    input logic [PHASE_W-1:0] phase,
    input logic boundary,
    input logic settle,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic [CROSSING_W-1:0] trigger_ptr,
    input logic [CROSSING_W-1:0] expiry_ptr,
    input logic [CROSSING_W-1:0] latency,
    input logic [WINDOW_W-1:0] window_less_one,
    input logic [THRESHOLD_W-1:0] threshold,
    input logic [NUM_COLUMNS-1:0][QUOTA_W-1:0] quota,

    // record stream
    input logic record_valid,
    input logic [$bits(column_record_t)-1:0] record_data,
    output logic record_ready,

    // usage returned by release
    input logic usage_valid,
    input logic [RELEASE_GROUP_W-1:0] usage_group,
    input logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] usage_amount,
    input logic [NUM_BANKS-1:0] splice_coming,

    // release index port
    input logic release_read_request,
    input logic [CROSSING_W-1:0] release_read_slot,
    output logic release_read_grant,
    output logic release_read_valid,
    output logic [$bits(slot_t)-1:0] release_read_data,
    output logic [$bits(slot_select_t)-1:0] release_read_uncorrectable,
    input logic release_write_request,
    input logic [CROSSING_W-1:0] release_write_slot,
    input logic [$bits(slot_select_t)-1:0] release_write_select,
    input logic [$bits(slot_t)-1:0] release_write_data,

    // reader index port
    input logic reader_read_request,
    input logic [CROSSING_W-1:0] reader_read_slot,
    output logic reader_read_grant,
    output logic reader_read_valid,
    output logic [$bits(slot_t)-1:0] reader_read_data,
    output logic [$bits(slot_select_t)-1:0] reader_read_uncorrectable,

    // admission index port, observed
    output logic admission_read_request,
    output logic admission_read_grant,
    output logic admission_write_request,
    output logic [CROSSING_W-1:0] admission_write_slot,
    output logic [$bits(slot_select_t)-1:0] admission_write_select,
    output logic [$bits(slot_t)-1:0] admission_write_data,

    // banks, admission side observed
    output logic [NUM_BANKS-1:0] in_service,
    output logic [NUM_BANKS-1:0] has_free,
    output logic [NUM_BANKS-1:0][1:0] prefetch_count,
    output logic [NUM_BANKS-1:0][ENTRY_W-1:0] prefetch_entry,
    output logic [NUM_BANKS-1:0] append_valid,
    output logic [NUM_BANKS-1:0][RECORD_W-1:0] append_record,
    output logic [NUM_BANKS-1:0][LINK_W-1:0] append_link,
    output logic [NUM_BANKS-1:0] admission_quarantine,
    output logic [NUM_BANKS-1:0] quarantined,
    output logic [NUM_BANKS-1:0] sweeping,
    input logic [NUM_BANKS-1:0] release_quarantine,

    // banks, release side
    input logic [NUM_BANKS-1:0] splice_valid,
    input logic [NUM_BANKS-1:0][LIST_W-1:0] splice_list,
    output logic [NUM_BANKS-1:0] splice_ready,

    // banks, reader side
    input logic [NUM_BANKS-1:0] bank_read_valid,
    input logic [NUM_BANKS-1:0][ENTRY_W-1:0] bank_read_entry,
    output logic [NUM_BANKS-1:0] bank_read_ready,
    output logic [NUM_BANKS-1:0] bank_response_valid,
    output logic [NUM_BANKS-1:0][RECORD_W-1:0] bank_response_record,
    output logic [NUM_BANKS-1:0] bank_response_record_error,
    output logic [NUM_BANKS-1:0][LINK_W-1:0] bank_response_link,
    output logic [NUM_BANKS-1:0] bank_response_link_error,

    // counters and status
    output logic [NUM_COLUMNS-1:0] refused,
    output logic [NUM_COLUMNS-1:0] late,
    output logic [ADMISSION_STATE_COUNT_W-1:0] state_corrected,
    output logic [ADMISSION_STATE_COUNT_W-1:0] state_uncorrectable,
    output logic clearing,
    output logic index_corrected,
    output logic index_uncorrectable,
    output logic [NUM_BANKS-1:0] bank_upset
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
  assign active_config.threshold = threshold;
  assign active_config.quota = quota;
  assign active_config.scrub_interval = '0;

  // record stream
  assign record_bus.valid = record_valid;
  assign record_bus.data = record_data;
  assign record_ready = record_bus.ready;

  // usage return
  assign usage_bus.release_valid = usage_valid;
  assign usage_bus.release_group = usage_group;
  assign usage_bus.release_amount = usage_amount;
  assign usage_bus.splice_coming = splice_coming;

  // release index port
  assign release_index.read_request = release_read_request;
  assign release_index.read_slot = release_read_slot;
  assign release_read_grant = release_index.read_grant;
  assign release_read_valid = release_index.read_valid;
  assign release_read_data = release_index.read_data;
  assign release_read_uncorrectable = release_index.read_uncorrectable;
  assign release_index.write_request = release_write_request;
  assign release_index.write_slot = release_write_slot;
  assign release_index.write_select = release_write_select;
  assign release_index.write_data = release_write_data;

  // reader index port, reads only
  assign reader_index.read_request = reader_read_request;
  assign reader_index.read_slot = reader_read_slot;
  assign reader_read_grant = reader_index.read_grant;
  assign reader_read_valid = reader_index.read_valid;
  assign reader_read_data = reader_index.read_data;
  assign reader_read_uncorrectable = reader_index.read_uncorrectable;
  assign reader_index.write_request = 1'b0;
  assign reader_index.write_slot = '0;
  assign reader_index.write_select = '0;
  assign reader_index.write_data = '0;

  // scrub index port idle
  assign scrub_index.read_request = 1'b0;
  assign scrub_index.read_slot = '0;
  assign scrub_index.write_request = 1'b0;
  assign scrub_index.write_slot = '0;
  assign scrub_index.write_select = '0;
  assign scrub_index.write_data = '0;

  assign admission_read_request = admission_index.read_request;
  assign admission_read_grant = admission_index.read_grant;
  assign admission_write_request = admission_index.write_request;
  assign admission_write_slot = admission_index.write_slot;
  assign admission_write_select = admission_index.write_select;
  assign admission_write_data = admission_index.write_data;

  logic [NUM_BANKS-1:0] data_corrected;
  logic [NUM_BANKS-1:0] data_uncorrectable;
  logic [NUM_BANKS-1:0] link_corrected;
  logic [NUM_BANKS-1:0] link_uncorrectable;
  logic [NUM_BANKS-1:0][BANK_STATE_COUNT_W-1:0] bank_state_corrected;
  logic [NUM_BANKS-1:0][BANK_STATE_COUNT_W-1:0] bank_state_uncorrectable;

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

    assign bank_upset[bank] = data_corrected[bank] || data_uncorrectable[bank] ||
        link_corrected[bank] || link_uncorrectable[bank] || (|bank_state_corrected[bank]) ||
        (|bank_state_uncorrectable[bank]);

    // admission side
    assign in_service[bank] = bank_bus[bank].in_service;
    assign has_free[bank] = bank_bus[bank].has_free;
    assign prefetch_count[bank] = bank_bus[bank].prefetch_count;
    assign prefetch_entry[bank] = bank_bus[bank].prefetch_entry;
    assign append_valid[bank] = bank_bus[bank].append_valid;
    assign append_record[bank] = bank_bus[bank].append_record;
    assign append_link[bank] = bank_bus[bank].append_link;
    assign admission_quarantine[bank] = bank_bus[bank].admission_quarantine;
    assign quarantined[bank] = bank_bus[bank].quarantined;
    assign sweeping[bank] = bank_bus[bank].sweeping;

    // reader side
    assign bank_bus[bank].read_valid = bank_read_valid[bank];
    assign bank_bus[bank].read_entry = bank_read_entry[bank];
    assign bank_read_ready[bank] = bank_bus[bank].read_ready;
    assign bank_response_valid[bank] = bank_bus[bank].response_valid;
    assign bank_response_record[bank] = bank_bus[bank].response_record;
    assign bank_response_record_error[bank] = bank_bus[bank].response_record_error;
    assign bank_response_link[bank] = bank_bus[bank].response_link;
    assign bank_response_link_error[bank] = bank_bus[bank].response_link_error;
    assign bank_bus[bank].reader_quarantine = 1'b0;

    // release side
    assign bank_bus[bank].splice_valid = splice_valid[bank];
    assign bank_bus[bank].splice_list = splice_list[bank];
    assign splice_ready[bank] = bank_bus[bank].splice_ready;
    assign bank_bus[bank].release_quarantine = release_quarantine[bank];

    // scrubber idle
    assign bank_bus[bank].scrub_data_valid = 1'b0;
    assign bank_bus[bank].scrub_data_entry = '0;
    assign bank_bus[bank].scrub_link_valid = 1'b0;
    assign bank_bus[bank].scrub_link_entry = '0;
    assign bank_bus[bank].scrub_rebuild = 1'b0;
    assign bank_bus[bank].scrub_quarantine = 1'b0;
  end

  assign audit_bus.reload_valid  = 1'b0;
  assign audit_bus.reload_column = '0;
  assign audit_bus.reload_value  = '0;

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
