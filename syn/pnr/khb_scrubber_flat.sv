module khb_scrubber_flat
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,

    // timebase
    input logic [PHASE_W-1:0] phase,
    input logic boundary,
    input logic settle,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic [CROSSING_W-1:0] trigger_ptr,
    input logic [CROSSING_W-1:0] expiry_ptr,

    input logic [7:0] scrub_interval,

    // crossing index
    output logic index_read_request,
    output logic [CROSSING_W-1:0] index_read_slot,
    input logic index_read_grant,
    input logic index_read_valid,
    input slot_t index_read_data,
    input slot_select_t index_read_uncorrectable,
    input slot_select_t index_read_corrected,
    output logic index_write_request,
    output logic [CROSSING_W-1:0] index_write_slot,
    output slot_select_t index_write_select,
    output slot_t index_write_data,

    // banks
    output logic [NUM_BANKS-1:0] bank_scrub_data_valid,
    input logic [NUM_BANKS-1:0] bank_scrub_data_ready,
    output logic [NUM_BANKS-1:0][ENTRY_W-1:0] bank_scrub_data_entry,
    input logic [NUM_BANKS-1:0] bank_scrub_data_done,
    input logic [NUM_BANKS-1:0] bank_scrub_data_corrected,
    input logic [NUM_BANKS-1:0] bank_scrub_data_uncorrectable,
    input logic [NUM_BANKS-1:0] bank_scrub_data_written,
    output logic [NUM_BANKS-1:0] bank_scrub_link_valid,
    input logic [NUM_BANKS-1:0] bank_scrub_link_ready,
    output logic [NUM_BANKS-1:0][ENTRY_W-1:0] bank_scrub_link_entry,
    input logic [NUM_BANKS-1:0] bank_scrub_link_done,
    input logic [NUM_BANKS-1:0] bank_scrub_link_corrected,
    input logic [NUM_BANKS-1:0] bank_scrub_link_uncorrectable,
    input logic [NUM_BANKS-1:0] bank_scrub_link_written,
    output logic [NUM_BANKS-1:0] bank_scrub_rebuild,
    output logic [NUM_BANKS-1:0] bank_scrub_quarantine,
    input logic [NUM_BANKS-1:0] bank_quarantined,
    input logic [NUM_BANKS-1:0] bank_sweeping,
    input logic [NUM_BANKS-1:0][ENTRY_W:0] bank_free_count,

    // audit
    input logic [NUM_COLUMNS-1:0][USAGE_W-1:0] audit_usage,
    input logic [USAGE_W-1:0] audit_shared,
    input logic [NUM_BANKS-1:0][1:0] audit_prefetch_count,
    input logic audit_take,
    input logic [COLUMN_W-1:0] audit_take_column,
    input logic [BANK_W-1:0] audit_take_bank,
    input logic [CROSSING_W-1:0] audit_take_slot,
    input logic audit_release_clear,
    input logic [CROSSING_W-1:0] audit_release_slot,
    input logic audit_release_lost,
    input logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] audit_release_list_count,
    input logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] audit_splice_count,
    input logic [RUN_INDEX_W:0] audit_held_count,
    input logic audit_held_return,
    input logic audit_return_valid,
    input logic [RELEASE_GROUP_W-1:0] audit_return_group,
    input logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] audit_return_amount,
    output logic audit_reload_valid,
    output logic [COLUMN_W-1:0] audit_reload_column,
    output logic [USAGE_W-1:0] audit_reload_value
);

  khb_timebase_if time_bus ();
  khb_index_if index_bus ();
  khb_bank_if bank_bus[NUM_BANKS] ();
  khb_audit_if audit_bus ();

  // timebase
  assign time_bus.phase = phase;
  assign time_bus.boundary = boundary;
  assign time_bus.settle = settle;
  assign time_bus.write_ptr = write_ptr;
  assign time_bus.trigger_ptr = trigger_ptr;
  assign time_bus.expiry_ptr = expiry_ptr;

  // crossing index
  assign index_read_request = index_bus.read_request;
  assign index_read_slot = index_bus.read_slot;
  assign index_bus.read_grant = index_read_grant;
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
    assign bank_scrub_data_valid[bank] = bank_bus[bank].scrub_data_valid;
    assign bank_bus[bank].scrub_data_ready = bank_scrub_data_ready[bank];
    assign bank_scrub_data_entry[bank] = bank_bus[bank].scrub_data_entry;
    assign bank_bus[bank].scrub_data_done = bank_scrub_data_done[bank];
    assign bank_bus[bank].scrub_data_corrected = bank_scrub_data_corrected[bank];
    assign bank_bus[bank].scrub_data_uncorrectable = bank_scrub_data_uncorrectable[bank];
    assign bank_bus[bank].scrub_data_written = bank_scrub_data_written[bank];
    assign bank_scrub_link_valid[bank] = bank_bus[bank].scrub_link_valid;
    assign bank_bus[bank].scrub_link_ready = bank_scrub_link_ready[bank];
    assign bank_scrub_link_entry[bank] = bank_bus[bank].scrub_link_entry;
    assign bank_bus[bank].scrub_link_done = bank_scrub_link_done[bank];
    assign bank_bus[bank].scrub_link_corrected = bank_scrub_link_corrected[bank];
    assign bank_bus[bank].scrub_link_uncorrectable = bank_scrub_link_uncorrectable[bank];
    assign bank_bus[bank].scrub_link_written = bank_scrub_link_written[bank];
    assign bank_scrub_rebuild[bank] = bank_bus[bank].scrub_rebuild;
    assign bank_scrub_quarantine[bank] = bank_bus[bank].scrub_quarantine;
    assign bank_bus[bank].quarantined = bank_quarantined[bank];
    assign bank_bus[bank].sweeping = bank_sweeping[bank];
    assign bank_bus[bank].free_count = bank_free_count[bank];
  end

  // audit
  assign audit_bus.usage = audit_usage;
  assign audit_bus.shared = audit_shared;
  assign audit_bus.prefetch_count = audit_prefetch_count;
  assign audit_bus.take = audit_take;
  assign audit_bus.take_column = audit_take_column;
  assign audit_bus.take_bank = audit_take_bank;
  assign audit_bus.take_slot = audit_take_slot;
  assign audit_bus.release_clear = audit_release_clear;
  assign audit_bus.release_slot = audit_release_slot;
  assign audit_bus.release_lost = audit_release_lost;
  assign audit_bus.release_list_count = audit_release_list_count;
  assign audit_bus.splice_count = audit_splice_count;
  assign audit_bus.held_count = audit_held_count;
  assign audit_bus.held_return = audit_held_return;
  assign audit_bus.return_valid = audit_return_valid;
  assign audit_bus.return_group = audit_return_group;
  assign audit_bus.return_amount = audit_return_amount;
  assign audit_reload_valid = audit_bus.reload_valid;
  assign audit_reload_column = audit_bus.reload_column;
  assign audit_reload_value = audit_bus.reload_value;

  khb_scrubber u_scrubber (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .time_bus(time_bus),
      .scrub_interval(scrub_interval),
      .index_bus(index_bus),
      .bank_bus(bank_bus),
      .audit_bus(audit_bus)
  );

endmodule
