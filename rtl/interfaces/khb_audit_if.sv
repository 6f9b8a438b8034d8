interface khb_audit_if;

  import khb_pkg::*;

  localparam int PREFETCH_W = 2;

  // usage counters as stored, decoded from their coded registers
  logic [NUM_COLUMNS-1:0][USAGE_W-1:0] usage;
  logic [USAGE_W-1:0] shared;

  // prefetched entries as the banks present them
  logic [NUM_BANKS-1:0][PREFETCH_W-1:0] prefetch_count;

  // admission, in the cycle of its index write and bank append
  logic take;
  logic [COLUMN_W-1:0] take_column;
  logic [BANK_W-1:0] take_bank;
  logic [CROSSING_W-1:0] take_slot;

  // release, in the cycle of its slot clear
  logic release_clear;
  logic [CROSSING_W-1:0] release_slot;
  logic release_lost;
  logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] release_list_count;

  // released lists still waiting for their splice
  logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] splice_count;

  // crossings cleared from the index whose lists and usage are not yet returned
  logic [RUN_INDEX_W:0] held_count;
  logic held_return;

  // usage return, in the cycle admission applies it
  logic return_valid;
  logic [RELEASE_GROUP_W-1:0] return_group;
  logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] return_amount;

  // corrected usage of one column, applied in this cycle
  logic reload_valid;
  logic [COLUMN_W-1:0] reload_column;
  logic [USAGE_W-1:0] reload_value;

  modport admission(
      output usage,
      output shared,
      output prefetch_count,
      output take,
      output take_column,
      output take_bank,
      output take_slot,
      input reload_valid,
      input reload_column,
      input reload_value
  );

  modport releaser(
      output release_clear,
      output release_slot,
      output release_lost,
      output release_list_count,
      output splice_count,
      output held_count,
      output held_return,
      output return_valid,
      output return_group,
      output return_amount
  );

  modport scrubber(
      input usage,
      input shared,
      input prefetch_count,
      input take,
      input take_column,
      input take_bank,
      input take_slot,
      input release_clear,
      input release_slot,
      input release_lost,
      input release_list_count,
      input splice_count,
      input held_count,
      input held_return,
      input return_valid,
      input return_group,
      input return_amount,
      output reload_valid,
      output reload_column,
      output reload_value
  );

endinterface
