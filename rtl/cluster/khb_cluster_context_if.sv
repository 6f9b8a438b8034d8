interface khb_cluster_context_if;

  import khb_pkg::*;
  import khb_cluster_pkg::*;

  // hand-over of a filled context
  logic handover_valid;
  logic handover_ready;
  logic handover_context;
  context_t descriptor;

  // reads of the context being drained, data one cycle after the request
  logic seed_read;
  logic [RECORD_INDEX_W-1:0] seed_index;
  seed_t seed;
  logic store_read;
  logic [STORE_ADDRESS_W-1:0] store_address;
  store_word_t store_word;

  // the drained context is free again
  logic done;

  modport finder(
      output handover_valid,
      input handover_ready,
      output handover_context,
      output descriptor,
      input seed_read,
      input seed_index,
      output seed,
      input store_read,
      input store_address,
      output store_word,
      input done
  );
  modport emitter(
      input handover_valid,
      output handover_ready,
      input handover_context,
      input descriptor,
      output seed_read,
      output seed_index,
      input seed,
      output store_read,
      output store_address,
      input store_word,
      output done
  );
  modport monitor(
      input handover_valid,
      input handover_ready,
      input handover_context,
      input descriptor,
      input seed_read,
      input seed_index,
      input seed,
      input store_read,
      input store_address,
      input store_word,
      input done
  );

endinterface
