interface khb_gate_if;

  import khb_pkg::*;

  // the matcher needs no more copies of this crossing
  logic release_ready;
  logic [CROSSING_W-1:0] release_crossing;

  // the copy of this crossing outlives its slot, so its lists stay out of the free lists
  logic release_hold;

  // release started the hold of release_crossing in this cycle
  logic hold_taken;

  // lists and usage of the oldest held crossing, whose copy has ended
  logic held_valid;
  logic held_ready;
  list_t [NUM_BANKS-1:0] held_list;
  logic [NUM_BANKS-1:0] held_list_bad;
  column_counts_t held_counts;
  logic held_counts_bad;

  modport matcher(
      output release_ready,
      output release_crossing,
      output release_hold,
      input hold_taken,
      output held_valid,
      input held_ready,
      output held_list,
      output held_list_bad,
      output held_counts,
      output held_counts_bad
  );

  modport releaser(
      input release_ready,
      input release_crossing,
      input release_hold,
      output hold_taken,
      input held_valid,
      output held_ready,
      input held_list,
      input held_list_bad,
      input held_counts,
      input held_counts_bad
  );

endinterface
