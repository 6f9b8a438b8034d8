interface khb_index_if;

  import khb_pkg::*;

  // read request, granted by the crossing frame
  logic read_request;
  logic [CROSSING_W-1:0] read_slot;
  logic read_grant;

  // the crossing reader is served ahead of the client in this cycle
  logic read_yield;

  // corrected and forwarded slot, two cycles after the grant
  logic read_valid;
  slot_t read_data;
  slot_select_t read_uncorrectable;
  slot_select_t read_corrected;

  // write three cycles after a granted read of the same slot
  logic write_request;
  logic [CROSSING_W-1:0] write_slot;
  slot_select_t write_select;
  slot_t write_data;

  modport index(
      input read_request,
      input read_slot,
      output read_grant,
      output read_yield,
      output read_valid,
      output read_data,
      output read_uncorrectable,
      output read_corrected,
      input write_request,
      input write_slot,
      input write_select,
      input write_data
  );

  modport client(
      output read_request,
      output read_slot,
      input read_grant,
      input read_yield,
      input read_valid,
      input read_data,
      input read_uncorrectable,
      input read_corrected,
      output write_request,
      output write_slot,
      output write_select,
      output write_data
  );

  modport monitor(
      input read_request,
      input read_slot,
      input read_grant,
      input read_yield,
      input read_valid,
      input read_data,
      input read_uncorrectable,
      input read_corrected,
      input write_request,
      input write_slot,
      input write_select,
      input write_data
  );

endinterface
