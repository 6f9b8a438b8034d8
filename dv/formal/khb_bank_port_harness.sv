module khb_bank_port_harness
  import khb_pkg::*;
#(
    localparam int DATA_CODE_W = RECORD_W + secded_check_width(RECORD_W),
    localparam int LINK_CODE_W = LINK_W + secded_check_width(LINK_W)
) (
    input logic clk,
    input logic reset_request,

    // clients of the bank
    input logic append_valid,
    input record_t append_record,
    input link_t append_link,
    input logic read_valid,
    input logic [ENTRY_W-1:0] read_entry,
    input logic splice_valid,
    input list_t splice_list,
    input logic scrub_data_valid,
    input logic [ENTRY_W-1:0] scrub_data_entry,
    input logic scrub_link_valid,
    input logic [ENTRY_W-1:0] scrub_link_entry,
    input logic admission_quarantine,
    input logic release_quarantine,
    input logic reader_quarantine,
    input logic scrub_rebuild,
    input logic scrub_quarantine
);

  // reset in the first cycle and whenever requested
  logic initialized;
  logic rst_n;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  assign rst_n = initialized && !reset_request;

  khb_bank_if bank_bus ();

  assign bank_bus.append_valid = append_valid;
  assign bank_bus.append_record = append_record;
  assign bank_bus.append_link = append_link;
  assign bank_bus.read_valid = read_valid;
  assign bank_bus.read_entry = read_entry;
  assign bank_bus.splice_valid = splice_valid;
  assign bank_bus.splice_list = splice_list;
  assign bank_bus.scrub_data_valid = scrub_data_valid;
  assign bank_bus.scrub_data_entry = scrub_data_entry;
  assign bank_bus.scrub_link_valid = scrub_link_valid;
  assign bank_bus.scrub_link_entry = scrub_link_entry;
  assign bank_bus.admission_quarantine = admission_quarantine;
  assign bank_bus.release_quarantine = release_quarantine;
  assign bank_bus.reader_quarantine = reader_quarantine;
  assign bank_bus.scrub_rebuild = scrub_rebuild;
  assign bank_bus.scrub_quarantine = scrub_quarantine;

  khb_bank u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .bank_bus(bank_bus),
      .data_corrected(),
      .data_uncorrectable(),
      .link_corrected(),
      .link_uncorrectable(),
      .state_corrected(),
      .state_uncorrectable()
  );

  // write-back words as the ram would store them
  logic [DATA_CODE_W-1:0] data_writeback_codeword;
  logic [LINK_CODE_W-1:0] link_writeback_codeword;

  khb_secded_encode #(
      .DATA_W(RECORD_W)
  ) u_data_encode (
      .data(u_bank.u_data_scrub.writeback_data),
      .codeword(data_writeback_codeword)
  );

  khb_secded_encode #(
      .DATA_W(LINK_W)
  ) u_link_encode (
      .data(u_bank.u_link_scrub.writeback_data),
      .codeword(link_writeback_codeword)
  );

  // words read by the scrubs, decoded
  record_t data_read;
  logic data_read_corrected;
  logic data_read_uncorrectable;
  link_t link_read;
  logic link_read_corrected;
  logic link_read_uncorrectable;

  khb_secded_decode #(
      .DATA_W(RECORD_W)
  ) u_data_decode (
      .codeword(u_bank.u_data_ram.read_data),
      .data(data_read),
      .corrected(data_read_corrected),
      .uncorrectable(data_read_uncorrectable)
  );

  khb_secded_decode #(
      .DATA_W(LINK_W)
  ) u_link_decode (
      .codeword(u_bank.u_link_ram.read_data),
      .data(link_read),
      .corrected(link_read_corrected),
      .uncorrectable(link_read_uncorrectable)
  );

  logic data_scrub_read;
  logic link_scrub_read;
  record_t data_scrub_value;
  link_t link_scrub_value;
  logic data_scrub_corrected;
  logic link_scrub_corrected;
  logic data_scrub_uncorrectable;
  logic link_scrub_uncorrectable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_scrub_read <= 1'b0;
      link_scrub_read <= 1'b0;
    end else begin
      data_scrub_read <= u_bank.u_data_scrub.scrub1_valid;
      link_scrub_read <= u_bank.u_link_scrub.scrub1_valid;
    end
  end

  always_ff @(posedge clk) begin
    data_scrub_value <= data_read;
    data_scrub_corrected <= data_read_corrected;
    data_scrub_uncorrectable <= data_read_uncorrectable;
    link_scrub_value <= link_read;
    link_scrub_corrected <= link_read_corrected;
    link_scrub_uncorrectable <= link_read_uncorrectable;
  end

  // each scrub pipeline sees its ram port as the write-back proof assumes
  always_comb begin
    if (rst_n) begin
      assert (u_bank.u_data_scrub.write == (u_bank.u_data_ram.enable && u_bank.u_data_ram.write));
      assert (!u_bank.u_data_scrub.write ||
              u_bank.u_data_ram.address == u_bank.u_data_scrub.write_address);
      assert (!u_bank.u_data_scrub.scrub_grant ||
              (u_bank.u_data_ram.enable && !u_bank.u_data_ram.write &&
               u_bank.u_data_ram.address == u_bank.u_data_scrub.scrub_entry &&
               u_bank.u_data_scrub.scrub_room && u_bank.u_data_scrub.port_free &&
               !u_bank.u_data_scrub.writeback_grant));
      assert (!u_bank.u_data_scrub.writeback_grant ||
              (u_bank.u_data_scrub.port_free && u_bank.u_data_scrub.write &&
               u_bank.u_data_ram.write_data == data_writeback_codeword));
      assert (!u_bank.u_data_scrub.write || u_bank.u_data_scrub.writeback_grant ||
              !u_bank.u_data_scrub.port_free);

      assert (u_bank.u_link_scrub.write == (u_bank.u_link_ram.enable && u_bank.u_link_ram.write));
      assert (!u_bank.u_link_scrub.write ||
              u_bank.u_link_ram.address == u_bank.u_link_scrub.write_address);
      assert (!u_bank.u_link_scrub.scrub_grant ||
              (u_bank.u_link_ram.enable && !u_bank.u_link_ram.write &&
               u_bank.u_link_ram.address == u_bank.u_link_scrub.scrub_entry &&
               u_bank.u_link_scrub.scrub_room && u_bank.u_link_scrub.port_free &&
               !u_bank.u_link_scrub.writeback_grant));
      assert (!u_bank.u_link_scrub.writeback_grant ||
              (u_bank.u_link_scrub.port_free && u_bank.u_link_scrub.write &&
               u_bank.u_link_ram.write_data == link_writeback_codeword));
      assert (!u_bank.u_link_scrub.write || u_bank.u_link_scrub.writeback_grant ||
              !u_bank.u_link_scrub.port_free);
    end
  end

  // and reads back the word of its own scrub, decoded, in its second stage
  always_comb begin
    if (rst_n && data_scrub_read) begin
      assert (u_bank.u_data_scrub.read_data == data_scrub_value);
      assert (u_bank.u_data_scrub.read_corrected == data_scrub_corrected);
      assert (u_bank.u_data_scrub.read_uncorrectable == data_scrub_uncorrectable);
    end
    if (rst_n && link_scrub_read) begin
      assert (u_bank.u_link_scrub.read_data == link_scrub_value);
      assert (u_bank.u_link_scrub.read_corrected == link_scrub_corrected);
      assert (u_bank.u_link_scrub.read_uncorrectable == link_scrub_uncorrectable);
    end
  end

endmodule
