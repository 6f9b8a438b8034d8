module khb_bank_unit
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // admission side
    output logic in_service,
    output logic has_free,
    output logic [1:0] prefetch_count,
    output logic [ENTRY_W-1:0] prefetch_entry,
    input logic append_valid,
    input logic [RECORD_W-1:0] append_record,
    input logic [LINK_W-1:0] append_link,

    // reader side
    input logic read_valid,
    output logic read_ready,
    input logic [ENTRY_W-1:0] read_entry,
    output logic response_valid,
    output logic [RECORD_W-1:0] response_record,
    output logic response_record_error,
    output logic [LINK_W-1:0] response_link,
    output logic response_link_error,

    // release side
    input logic splice_valid,
    output logic splice_ready,
    input logic [LIST_W-1:0] splice_list,

    // scrub side
    input logic scrub_data_valid,
    output logic scrub_data_ready,
    input logic [ENTRY_W-1:0] scrub_data_entry,
    output logic scrub_data_done,
    output logic scrub_data_corrected,
    output logic scrub_data_uncorrectable,
    output logic scrub_data_written,
    input logic scrub_link_valid,
    output logic scrub_link_ready,
    input logic [ENTRY_W-1:0] scrub_link_entry,
    output logic scrub_link_done,
    output logic scrub_link_corrected,
    output logic scrub_link_uncorrectable,
    output logic scrub_link_written,

    // quarantine
    input  logic admission_quarantine,
    input  logic release_quarantine,
    input  logic reader_quarantine,
    input  logic scrub_rebuild,
    input  logic scrub_quarantine,
    output logic quarantined,
    output logic sweeping,

    // accounting audit
    output logic [ENTRY_W:0] free_count,

    // upset pulses
    output logic data_corrected,
    output logic data_uncorrectable,
    output logic link_corrected,
    output logic link_uncorrectable,
    output logic [BANK_STATE_COUNT_W-1:0] state_corrected,
    output logic [BANK_STATE_COUNT_W-1:0] state_uncorrectable
);

  khb_bank_if bank_bus ();

  assign in_service = bank_bus.in_service;
  assign has_free = bank_bus.has_free;
  assign prefetch_count = bank_bus.prefetch_count;
  assign prefetch_entry = bank_bus.prefetch_entry;
  assign bank_bus.append_valid = append_valid;
  assign bank_bus.append_record = append_record;
  assign bank_bus.append_link = append_link;

  assign bank_bus.read_valid = read_valid;
  assign read_ready = bank_bus.read_ready;
  assign bank_bus.read_entry = read_entry;
  assign response_valid = bank_bus.response_valid;
  assign response_record = bank_bus.response_record;
  assign response_record_error = bank_bus.response_record_error;
  assign response_link = bank_bus.response_link;
  assign response_link_error = bank_bus.response_link_error;

  assign bank_bus.splice_valid = splice_valid;
  assign splice_ready = bank_bus.splice_ready;
  assign bank_bus.splice_list = splice_list;

  assign bank_bus.scrub_data_valid = scrub_data_valid;
  assign scrub_data_ready = bank_bus.scrub_data_ready;
  assign bank_bus.scrub_data_entry = scrub_data_entry;
  assign scrub_data_done = bank_bus.scrub_data_done;
  assign scrub_data_corrected = bank_bus.scrub_data_corrected;
  assign scrub_data_uncorrectable = bank_bus.scrub_data_uncorrectable;
  assign scrub_data_written = bank_bus.scrub_data_written;
  assign bank_bus.scrub_link_valid = scrub_link_valid;
  assign scrub_link_ready = bank_bus.scrub_link_ready;
  assign bank_bus.scrub_link_entry = scrub_link_entry;
  assign scrub_link_done = bank_bus.scrub_link_done;
  assign scrub_link_corrected = bank_bus.scrub_link_corrected;
  assign scrub_link_uncorrectable = bank_bus.scrub_link_uncorrectable;
  assign scrub_link_written = bank_bus.scrub_link_written;

  assign bank_bus.admission_quarantine = admission_quarantine;
  assign bank_bus.release_quarantine = release_quarantine;
  assign bank_bus.reader_quarantine = reader_quarantine;
  assign bank_bus.scrub_rebuild = scrub_rebuild;
  assign bank_bus.scrub_quarantine = scrub_quarantine;
  assign quarantined = bank_bus.quarantined;
  assign sweeping = bank_bus.sweeping;

  assign free_count = bank_bus.free_count;

  khb_bank u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .bank_bus(bank_bus),
      .data_corrected(data_corrected),
      .data_uncorrectable(data_uncorrectable),
      .link_corrected(link_corrected),
      .link_uncorrectable(link_uncorrectable),
      .state_corrected(state_corrected),
      .state_uncorrectable(state_uncorrectable)
  );

endmodule
