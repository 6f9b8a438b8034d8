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

  // scrubber: read, correct and write back one word per port
  logic scrub_data_valid;
  logic scrub_data_ready;
  logic [ENTRY_W-1:0] scrub_data_entry;
  logic scrub_data_done;
  logic scrub_data_corrected;
  logic scrub_data_uncorrectable;
  logic scrub_data_written;
  logic scrub_link_valid;
  logic scrub_link_ready;
  logic [ENTRY_W-1:0] scrub_link_entry;
  logic scrub_link_done;
  logic scrub_link_corrected;
  logic scrub_link_uncorrectable;
  logic scrub_link_written;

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
      input scrub_data_valid,
      output scrub_data_ready,
      input scrub_data_entry,
      output scrub_data_done,
      output scrub_data_corrected,
      output scrub_data_uncorrectable,
      output scrub_data_written,
      input scrub_link_valid,
      output scrub_link_ready,
      input scrub_link_entry,
      output scrub_link_done,
      output scrub_link_corrected,
      output scrub_link_uncorrectable,
      output scrub_link_written,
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
      output scrub_data_valid,
      input scrub_data_ready,
      output scrub_data_entry,
      input scrub_data_done,
      input scrub_data_corrected,
      input scrub_data_uncorrectable,
      input scrub_data_written,
      output scrub_link_valid,
      input scrub_link_ready,
      output scrub_link_entry,
      input scrub_link_done,
      input scrub_link_corrected,
      input scrub_link_uncorrectable,
      input scrub_link_written,
      output scrub_rebuild,
      output scrub_quarantine,
      input quarantined,
      input sweeping,
      input free_count
  );

endinterface
