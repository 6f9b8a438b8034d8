module khb_admission_flat
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // timebase
    input logic [PHASE_W-1:0] phase,
    input logic boundary,
    input logic settle,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic [CROSSING_W-1:0] trigger_ptr,
    input logic [CROSSING_W-1:0] expiry_ptr,

    input config_t active_config,

    // records from ingress
    input logic record_valid,
    input column_record_t record_data,
    output logic record_ready,

    // crossing index
    output logic index_read_request,
    output logic [CROSSING_W-1:0] index_read_slot,
    input logic index_read_grant,
    input logic index_read_yield,
    input logic index_read_valid,
    input slot_t index_read_data,
    input slot_select_t index_read_uncorrectable,
    input slot_select_t index_read_corrected,
    output logic index_write_request,
    output logic [CROSSING_W-1:0] index_write_slot,
    output slot_select_t index_write_select,
    output slot_t index_write_data,

    // banks
    input logic [NUM_BANKS-1:0] bank_in_service,
    input logic [NUM_BANKS-1:0] bank_has_free,
    input logic [NUM_BANKS-1:0][1:0] bank_prefetch_count,
    input logic [NUM_BANKS-1:0][ENTRY_W-1:0] bank_prefetch_entry,
    output logic [NUM_BANKS-1:0] bank_append_valid,
    output record_t [NUM_BANKS-1:0] bank_append_record,
    output link_t [NUM_BANKS-1:0] bank_append_link,
    output logic [NUM_BANKS-1:0] bank_admission_quarantine,

    // usage return from release
    input logic release_valid,
    input logic [RELEASE_GROUP_W-1:0] release_group,
    input logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] release_amount,
    input logic [NUM_BANKS-1:0] splice_coming,

    // audit
    output logic [NUM_COLUMNS-1:0][USAGE_W-1:0] audit_usage,
    output logic [USAGE_W-1:0] audit_shared,
    output logic [NUM_BANKS-1:0][1:0] audit_prefetch_count,
    output logic audit_take,
    output logic [COLUMN_W-1:0] audit_take_column,
    output logic [BANK_W-1:0] audit_take_bank,
    output logic [CROSSING_W-1:0] audit_take_slot,
    input logic audit_reload_valid,
    input logic [COLUMN_W-1:0] audit_reload_column,
    input logic [USAGE_W-1:0] audit_reload_value,

    output logic [NUM_COLUMNS-1:0] refused,
    output logic [NUM_COLUMNS-1:0] late,
    output logic [ADMISSION_STATE_COUNT_W-1:0] state_corrected,
    output logic [ADMISSION_STATE_COUNT_W-1:0] state_uncorrectable
);

  khb_timebase_if time_bus ();
  khb_stream_if #(.WIDTH($bits(column_record_t))) record_bus ();
  khb_index_if index_bus ();
  khb_bank_if bank_bus[NUM_BANKS] ();
  khb_usage_if usage_bus ();
  khb_audit_if audit_bus ();

  // timebase
  assign time_bus.phase = phase;
  assign time_bus.boundary = boundary;
  assign time_bus.settle = settle;
  assign time_bus.write_ptr = write_ptr;
  assign time_bus.trigger_ptr = trigger_ptr;
  assign time_bus.expiry_ptr = expiry_ptr;

  // records
  assign record_bus.valid = record_valid;
  assign record_bus.data = record_data;
  assign record_ready = record_bus.ready;

  // crossing index
  assign index_read_request = index_bus.read_request;
  assign index_read_slot = index_bus.read_slot;
  assign index_bus.read_grant = index_read_grant;
  assign index_bus.read_yield = index_read_yield;
  assign index_bus.read_valid = index_read_valid;
  assign index_bus.read_data = index_read_data;
  assign index_bus.read_uncorrectable = index_read_uncorrectable;
  assign index_bus.read_corrected = index_read_corrected;
  assign index_write_request = index_bus.write_request;
  assign index_write_slot = index_bus.write_slot;
  assign index_write_select = index_bus.write_select;
  assign index_write_data = index_bus.write_data;

  // banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_bus[bank].in_service = bank_in_service[bank];
    assign bank_bus[bank].has_free = bank_has_free[bank];
    assign bank_bus[bank].prefetch_count = bank_prefetch_count[bank];
    assign bank_bus[bank].prefetch_entry = bank_prefetch_entry[bank];
    assign bank_append_valid[bank] = bank_bus[bank].append_valid;
    assign bank_append_record[bank] = bank_bus[bank].append_record;
    assign bank_append_link[bank] = bank_bus[bank].append_link;
    assign bank_admission_quarantine[bank] = bank_bus[bank].admission_quarantine;
  end

  // usage return
  assign usage_bus.release_valid = release_valid;
  assign usage_bus.release_group = release_group;
  assign usage_bus.release_amount = release_amount;
  assign usage_bus.splice_coming = splice_coming;

  // audit
  assign audit_usage = audit_bus.usage;
  assign audit_shared = audit_bus.shared;
  assign audit_prefetch_count = audit_bus.prefetch_count;
  assign audit_take = audit_bus.take;
  assign audit_take_column = audit_bus.take_column;
  assign audit_take_bank = audit_bus.take_bank;
  assign audit_take_slot = audit_bus.take_slot;
  assign audit_bus.reload_valid = audit_reload_valid;
  assign audit_bus.reload_column = audit_reload_column;
  assign audit_bus.reload_value = audit_reload_value;

  khb_admission u_admission (
      .clk(clk),
      .rst_n(rst_n),
      .time_bus(time_bus),
      .active_config(active_config),
      .record_bus(record_bus),
      .index_bus(index_bus),
      .bank_bus(bank_bus),
      .usage_bus(usage_bus),
      .audit_bus(audit_bus),
      .refused(refused),
      .late(late),
      .state_corrected(state_corrected),
      .state_uncorrectable(state_uncorrectable)
  );

endmodule
