interface khb_bank_if;

  import khb_pkg::*;

  // admission: prefetched free entries and appends
  logic in_service;
  logic has_free;
  logic [1:0] prefetch_count;
  logic [ENTRY_W-1:0] prefetch_entry;
  logic append_valid;
  record_t append_record;
  link_t append_link;

  // crossing reader: list walk, responses in order, never refused
  logic read_valid;
  logic read_ready;
  logic [ENTRY_W-1:0] read_entry;
  logic response_valid;
  record_t response_record;
  logic response_record_error;
  link_t response_link;
  logic response_link_error;

  // release: splice a crossing list onto the free list
  logic splice_valid;
  logic splice_ready;
  list_t splice_list;

  // scrubber: read, correct and write back one word
  logic scrub_valid;
  logic scrub_ready;
  logic scrub_link;
  logic [ENTRY_W-1:0] scrub_entry;
  logic scrub_done;
  logic scrub_corrected;
  logic scrub_uncorrectable;
  logic scrub_written;

  // quarantine and rebuild
  logic admission_quarantine;
  logic release_quarantine;
  logic reader_quarantine;
  logic scrub_rebuild;
  logic scrub_quarantine;
  logic quarantined;
  logic sweeping;

  // accounting audit
  logic [ENTRY_W:0] free_count;

  modport bank(
      output in_service,
      output has_free,
      output prefetch_count,
      output prefetch_entry,
      input append_valid,
      input append_record,
      input append_link,
      input read_valid,
      output read_ready,
      input read_entry,
      output response_valid,
      output response_record,
      output response_record_error,
      output response_link,
      output response_link_error,
      input splice_valid,
      output splice_ready,
      input splice_list,
      input scrub_valid,
      output scrub_ready,
      input scrub_link,
      input scrub_entry,
      output scrub_done,
      output scrub_corrected,
      output scrub_uncorrectable,
      output scrub_written,
      input admission_quarantine,
      input release_quarantine,
      input reader_quarantine,
      input scrub_rebuild,
      input scrub_quarantine,
      output quarantined,
      output sweeping,
      output free_count
  );

  modport admission(
      input in_service,
      input has_free,
      input prefetch_count,
      input prefetch_entry,
      output append_valid,
      output append_record,
      output append_link,
      output admission_quarantine
  );

  modport reader(
      input in_service,
      output read_valid,
      input read_ready,
      output read_entry,
      input response_valid,
      input response_record,
      input response_record_error,
      input response_link,
      input response_link_error,
      output reader_quarantine,
      input quarantined
  );

  modport releaser(
      output splice_valid,
      input splice_ready,
      output splice_list,
      output release_quarantine,
      input quarantined
  );

  modport scrubber(
      output scrub_valid,
      input scrub_ready,
      output scrub_link,
      output scrub_entry,
      input scrub_done,
      input scrub_corrected,
      input scrub_uncorrectable,
      input scrub_written,
      output scrub_rebuild,
      output scrub_quarantine,
      input quarantined,
      input sweeping,
      input free_count
  );

endinterface
