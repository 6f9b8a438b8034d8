module khb_scrubber_unit
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic [7:0] scrub_interval,

    // timebase
    input logic [PHASE_W-1:0] phase,
    input logic boundary,
    input logic settle,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic [CROSSING_W-1:0] trigger_ptr,
    input logic [CROSSING_W-1:0] expiry_ptr,

    // index scrub client
    output logic index_read_request,
    output logic [CROSSING_W-1:0] index_read_slot,
    input logic index_read_grant,
    input logic index_read_valid,
    input logic [$bits(slot_t)-1:0] index_read_data,
    input logic [$bits(slot_select_t)-1:0] index_read_uncorrectable,
    input logic [$bits(slot_select_t)-1:0] index_read_corrected,
    output logic index_write_request,
    output logic [CROSSING_W-1:0] index_write_slot,
    output logic [$bits(slot_select_t)-1:0] index_write_select,
    output logic [$bits(slot_t)-1:0] index_write_data,

    // bank scrub ports
    output logic [NUM_BANKS-1:0] scrub_data_valid,
    input logic [NUM_BANKS-1:0] scrub_data_ready,
    output logic [NUM_BANKS-1:0][ENTRY_W-1:0] scrub_data_entry,
    input logic [NUM_BANKS-1:0] scrub_data_done,
    input logic [NUM_BANKS-1:0] scrub_data_corrected,
    input logic [NUM_BANKS-1:0] scrub_data_uncorrectable,
    input logic [NUM_BANKS-1:0] scrub_data_written,
    output logic [NUM_BANKS-1:0] scrub_link_valid,
    input logic [NUM_BANKS-1:0] scrub_link_ready,
    output logic [NUM_BANKS-1:0][ENTRY_W-1:0] scrub_link_entry,
    input logic [NUM_BANKS-1:0] scrub_link_done,
    input logic [NUM_BANKS-1:0] scrub_link_corrected,
    input logic [NUM_BANKS-1:0] scrub_link_uncorrectable,
    input logic [NUM_BANKS-1:0] scrub_link_written,
    output logic [NUM_BANKS-1:0] scrub_rebuild,
    output logic [NUM_BANKS-1:0] scrub_quarantine,
    input logic [NUM_BANKS-1:0] quarantined,
    input logic [NUM_BANKS-1:0] sweeping,
    input logic [NUM_BANKS-1:0][ENTRY_W:0] free_count,

    // accounting audit
    input logic [NUM_COLUMNS-1:0][USAGE_W-1:0] usage,
    input logic [USAGE_W-1:0] shared,
    input logic [NUM_BANKS-1:0][1:0] prefetch_count,
    input logic take,
    input logic [COLUMN_W-1:0] take_column,
    input logic [BANK_W-1:0] take_bank,
    input logic [CROSSING_W-1:0] take_slot,
    input logic release_clear,
    input logic [CROSSING_W-1:0] release_slot,
    input logic release_lost,
    input logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] release_list_count,
    input logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] splice_count,
    input logic [RUN_INDEX_W:0] held_count,
    input logic held_return,
    input logic return_valid,
    input logic [RELEASE_GROUP_W-1:0] return_group,
    input logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] return_amount,
    output logic reload_valid,
    output logic [COLUMN_W-1:0] reload_column,
    output logic [USAGE_W-1:0] reload_value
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
  assign time_bus.expiry_advance = 1'b0;

  // index
  assign index_read_request = index_bus.read_request;
  assign index_read_slot = index_bus.read_slot;
  assign index_bus.read_grant = index_read_grant;
  assign index_bus.read_yield = 1'b0;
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
    assign scrub_data_valid[bank] = bank_bus[bank].scrub_data_valid;
    assign bank_bus[bank].scrub_data_ready = scrub_data_ready[bank];
    assign scrub_data_entry[bank] = bank_bus[bank].scrub_data_entry;
    assign bank_bus[bank].scrub_data_done = scrub_data_done[bank];
    assign bank_bus[bank].scrub_data_corrected = scrub_data_corrected[bank];
    assign bank_bus[bank].scrub_data_uncorrectable = scrub_data_uncorrectable[bank];
    assign bank_bus[bank].scrub_data_written = scrub_data_written[bank];
    assign scrub_link_valid[bank] = bank_bus[bank].scrub_link_valid;
    assign bank_bus[bank].scrub_link_ready = scrub_link_ready[bank];
    assign scrub_link_entry[bank] = bank_bus[bank].scrub_link_entry;
    assign bank_bus[bank].scrub_link_done = scrub_link_done[bank];
    assign bank_bus[bank].scrub_link_corrected = scrub_link_corrected[bank];
    assign bank_bus[bank].scrub_link_uncorrectable = scrub_link_uncorrectable[bank];
    assign bank_bus[bank].scrub_link_written = scrub_link_written[bank];
    assign scrub_rebuild[bank] = bank_bus[bank].scrub_rebuild;
    assign scrub_quarantine[bank] = bank_bus[bank].scrub_quarantine;
    assign bank_bus[bank].quarantined = quarantined[bank];
    assign bank_bus[bank].sweeping = sweeping[bank];
    assign bank_bus[bank].free_count = free_count[bank];
  end

  // audit
  assign audit_bus.usage = usage;
  assign audit_bus.shared = shared;
  assign audit_bus.prefetch_count = prefetch_count;
  assign audit_bus.take = take;
  assign audit_bus.take_column = take_column;
  assign audit_bus.take_bank = take_bank;
  assign audit_bus.take_slot = take_slot;
  assign audit_bus.release_clear = release_clear;
  assign audit_bus.release_slot = release_slot;
  assign audit_bus.release_lost = release_lost;
  assign audit_bus.release_list_count = release_list_count;
  assign audit_bus.splice_count = splice_count;
  assign audit_bus.held_count = held_count;
  assign audit_bus.held_return = held_return;
  assign audit_bus.return_valid = return_valid;
  assign audit_bus.return_group = return_group;
  assign audit_bus.return_amount = return_amount;
  assign reload_valid = audit_bus.reload_valid;
  assign reload_column = audit_bus.reload_column;
  assign reload_value = audit_bus.reload_value;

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
