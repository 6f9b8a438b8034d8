module khb_release_flat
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
    output logic expiry_advance,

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
    output logic  [NUM_BANKS-1:0] bank_splice_valid,
    input  logic  [NUM_BANKS-1:0] bank_splice_ready,
    output list_t [NUM_BANKS-1:0] bank_splice_list,
    output logic  [NUM_BANKS-1:0] bank_release_quarantine,
    input  logic  [NUM_BANKS-1:0] bank_quarantined,

    // usage return to admission
    output logic release_valid,
    output logic [RELEASE_GROUP_W-1:0] release_group,
    output logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] release_amount,
    output logic [NUM_BANKS-1:0] splice_coming,

    // audit
    output logic audit_release_clear,
    output logic [CROSSING_W-1:0] audit_release_slot,
    output logic audit_release_lost,
    output logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] audit_release_list_count,
    output logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] audit_splice_count,
    output logic audit_return_valid,
    output logic [RELEASE_GROUP_W-1:0] audit_return_group,
    output logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] audit_return_amount,
    output logic [RUN_INDEX_W:0] audit_held_count,
    output logic audit_held_return,

    // matcher gate
    input logic gate_release_ready,
    input logic [CROSSING_W-1:0] gate_release_crossing,
    input logic gate_release_hold,
    output logic gate_hold_taken,
    input logic gate_held_valid,
    output logic gate_held_ready,
    input list_t [NUM_BANKS-1:0] gate_held_list,
    input logic [NUM_BANKS-1:0] gate_held_list_bad,
    input column_counts_t gate_held_counts,
    input logic gate_held_counts_bad
);

  khb_timebase_if time_bus ();
  khb_index_if index_bus ();
  khb_bank_if bank_bus[NUM_BANKS] ();
  khb_usage_if usage_bus ();
  khb_audit_if audit_bus ();
  khb_gate_if gate_bus ();

  // timebase
  assign time_bus.phase = phase;
  assign time_bus.boundary = boundary;
  assign time_bus.settle = settle;
  assign time_bus.write_ptr = write_ptr;
  assign time_bus.trigger_ptr = trigger_ptr;
  assign time_bus.expiry_ptr = expiry_ptr;
  assign expiry_advance = time_bus.expiry_advance;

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
    assign bank_splice_valid[bank] = bank_bus[bank].splice_valid;
    assign bank_bus[bank].splice_ready = bank_splice_ready[bank];
    assign bank_splice_list[bank] = bank_bus[bank].splice_list;
    assign bank_release_quarantine[bank] = bank_bus[bank].release_quarantine;
    assign bank_bus[bank].quarantined = bank_quarantined[bank];
  end

  // usage return
  assign release_valid = usage_bus.release_valid;
  assign release_group = usage_bus.release_group;
  assign release_amount = usage_bus.release_amount;
  assign splice_coming = usage_bus.splice_coming;

  // audit
  assign audit_release_clear = audit_bus.release_clear;
  assign audit_release_slot = audit_bus.release_slot;
  assign audit_release_lost = audit_bus.release_lost;
  assign audit_release_list_count = audit_bus.release_list_count;
  assign audit_splice_count = audit_bus.splice_count;
  assign audit_return_valid = audit_bus.return_valid;
  assign audit_return_group = audit_bus.return_group;
  assign audit_return_amount = audit_bus.return_amount;
  assign audit_held_count = audit_bus.held_count;
  assign audit_held_return = audit_bus.held_return;

  // matcher gate
  assign gate_bus.release_ready = gate_release_ready;
  assign gate_bus.release_crossing = gate_release_crossing;
  assign gate_bus.release_hold = gate_release_hold;
  assign gate_hold_taken = gate_bus.hold_taken;
  assign gate_bus.held_valid = gate_held_valid;
  assign gate_held_ready = gate_bus.held_ready;
  assign gate_bus.held_list = gate_held_list;
  assign gate_bus.held_list_bad = gate_held_list_bad;
  assign gate_bus.held_counts = gate_held_counts;
  assign gate_bus.held_counts_bad = gate_held_counts_bad;

  khb_release u_release (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .time_bus(time_bus),
      .index_bus(index_bus),
      .bank_bus(bank_bus),
      .usage_bus(usage_bus),
      .audit_bus(audit_bus),
      .gate_bus(gate_bus)
  );

endmodule
