interface khb_audit_if;

  import khb_pkg::*;

  // usage counters as stored
  logic [NUM_COLUMNS-1:0][USAGE_W-1:0] usage;
  logic [USAGE_W-1:0] shared;

  // corrected usage of one column
  logic reload_valid;
  logic [COLUMN_W-1:0] reload_column;
  logic [USAGE_W-1:0] reload_value;

  modport admission(
      output usage,
      output shared,
      input reload_valid,
      input reload_column,
      input reload_value
  );

  modport scrubber(
      input usage,
      input shared,
      output reload_valid,
      output reload_column,
      output reload_value
  );

endinterface
