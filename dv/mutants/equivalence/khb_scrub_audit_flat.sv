module khb_scrub_audit_flat
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic slot_valid,
    input logic [CROSSING_W-1:0] slot_index,
    input slot_t slot_data,
    input slot_select_t slot_uncorrectable,
    output logic pass_hold,
    input logic [NUM_BANKS-1:0][ENTRY_W:0] free_count,
    input logic [NUM_BANKS-1:0] bank_quarantined,
    input logic [NUM_BANKS-1:0] bank_sweeping,
    output logic [NUM_BANKS-1:0] bank_mismatch,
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
    input logic return_valid,
    input logic [RELEASE_GROUP_W-1:0] return_group,
    input logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] return_amount,
    output logic reload_valid,
    output logic [COLUMN_W-1:0] reload_column,
    output logic [USAGE_W-1:0] reload_value
);

  khb_audit_if bus ();

  assign bus.usage = usage;
  assign bus.shared = shared;
  assign bus.prefetch_count = prefetch_count;
  assign bus.take = take;
  assign bus.take_column = take_column;
  assign bus.take_bank = take_bank;
  assign bus.take_slot = take_slot;
  assign bus.release_clear = release_clear;
  assign bus.release_slot = release_slot;
  assign bus.release_lost = release_lost;
  assign bus.release_list_count = release_list_count;
  assign bus.splice_count = splice_count;
  assign bus.return_valid = return_valid;
  assign bus.return_group = return_group;
  assign bus.return_amount = return_amount;
  assign reload_valid = bus.reload_valid;
  assign reload_column = bus.reload_column;
  assign reload_value = bus.reload_value;

  khb_scrub_audit u_audit (
      .clk(clk),
      .rst_n(rst_n),
      .slot_valid(slot_valid),
      .slot_index(slot_index),
      .slot_data(slot_data),
      .slot_uncorrectable(slot_uncorrectable),
      .pass_hold(pass_hold),
      .audit_bus(bus),
      .free_count(free_count),
      .bank_quarantined(bank_quarantined),
      .bank_sweeping(bank_sweeping),
      .bank_mismatch(bank_mismatch)
  );

endmodule
