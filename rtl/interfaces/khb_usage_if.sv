interface khb_usage_if;

  import khb_pkg::*;

  // one group of four column counts of a released slot per cycle, a cycle before it is applied
  logic release_valid;
  logic [RELEASE_GROUP_W-1:0] release_group;
  logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] release_amount;

  // banks that a started release will splice a list into, from the cycle its slot is read
  logic [NUM_BANKS-1:0] splice_coming;

  modport releaser(
      output release_valid,
      output release_group,
      output release_amount,
      output splice_coming
  );
  modport admission(
      input release_valid,
      input release_group,
      input release_amount,
      input splice_coming
  );

endinterface
