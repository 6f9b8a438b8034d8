module khb_scrubber
  import khb_pkg::*;
#(
    parameter int INTERVAL_W = 8,
    parameter int PASS_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic ready,
    khb_timebase_if.client time_bus,
    input logic [INTERVAL_W-1:0] scrub_interval,
    khb_index_if.client index_bus,
    khb_bank_if.scrubber bank_bus[NUM_BANKS],
    khb_audit_if.scrubber audit_bus
);

  logic [NUM_BANKS-1:0][ENTRY_W:0] free_count;
  logic [NUM_BANKS-1:0] bank_quarantined;
  logic [NUM_BANKS-1:0] bank_sweeping;
  logic [NUM_BANKS-1:0] bank_mismatch;
  logic [NUM_BANKS-1:0] slot_quarantine;
  logic [NUM_BANKS-1:0] data_request;
  logic [NUM_BANKS-1:0] data_grant;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] data_entry;
  logic [NUM_BANKS-1:0][PASS_W-1:0] data_passes;
  logic [NUM_BANKS-1:0] link_request;
  logic [NUM_BANKS-1:0] link_grant;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] link_entry;
  logic [NUM_BANKS-1:0][PASS_W-1:0] link_passes;
  logic [NUM_BANKS-1:0] rebuild;
  logic [NUM_BANKS-1:0][1:0] scrub_done;
  logic [NUM_BANKS-1:0][1:0] scrub_corrected;
  logic [NUM_BANKS-1:0][1:0] scrub_uncorrectable;
  logic [NUM_BANKS-1:0][1:0] scrub_written;
  logic unused_results;
  logic [PASS_W-1:0] index_passes;
  logic pass_hold;
  logic slot_valid;
  logic [CROSSING_W-1:0] slot_index;
  slot_t slot_data;
  slot_select_t slot_uncorrectable;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    khb_scrub_walker #(
        .DEPTH(BANK_DEPTH),
        .INTERVAL_W(INTERVAL_W),
        .PASS_W(PASS_W)
    ) u_data_walker (
        .clk(clk),
        .rst_n(rst_n),
        .enable(ready),
        .interval(scrub_interval),
        .start_hold(1'b0),
        .request(data_request[bank]),
        .grant(data_grant[bank]),
        .address(data_entry[bank]),
        .passes(data_passes[bank])
    );

    khb_scrub_walker #(
        .DEPTH(BANK_DEPTH),
        .INTERVAL_W(INTERVAL_W),
        .PASS_W(PASS_W)
    ) u_link_walker (
        .clk(clk),
        .rst_n(rst_n),
        .enable(ready),
        .interval(scrub_interval),
        .start_hold(1'b0),
        .request(link_request[bank]),
        .grant(link_grant[bank]),
        .address(link_entry[bank]),
        .passes(link_passes[bank])
    );

    // each walker has its own port
    assign bank_bus[bank].scrub_data_valid = data_request[bank];
    assign bank_bus[bank].scrub_data_entry = data_entry[bank];
    assign data_grant[bank] = data_request[bank] && bank_bus[bank].scrub_data_ready;
    assign bank_bus[bank].scrub_link_valid = link_request[bank];
    assign bank_bus[bank].scrub_link_entry = link_entry[bank];
    assign link_grant[bank] = link_request[bank] && bank_bus[bank].scrub_link_ready;

    // The bank writes back and counts by itself, so the walkers ignore the results.
    assign scrub_done[bank] = {bank_bus[bank].scrub_link_done, bank_bus[bank].scrub_data_done};
    assign scrub_corrected[bank] = {
      bank_bus[bank].scrub_link_corrected, bank_bus[bank].scrub_data_corrected
    };
    assign scrub_uncorrectable[bank] = {
      bank_bus[bank].scrub_link_uncorrectable, bank_bus[bank].scrub_data_uncorrectable
    };
    assign scrub_written[bank] = {
      bank_bus[bank].scrub_link_written, bank_bus[bank].scrub_data_written
    };

    // quarantine and rebuild
    assign bank_quarantined[bank] = bank_bus[bank].quarantined;
    assign bank_sweeping[bank] = bank_bus[bank].sweeping;
    assign free_count[bank] = bank_bus[bank].free_count;

    khb_scrub_rebuild u_rebuild (
        .clk(clk),
        .rst_n(rst_n),
        .enable(ready),
        .write_ptr(time_bus.write_ptr),
        .expiry_ptr(time_bus.expiry_ptr),
        .held_count(audit_bus.held_count),
        .held_return(audit_bus.held_return),
        .quarantined(bank_quarantined[bank]),
        .sweeping(bank_sweeping[bank]),
        .rebuild(rebuild[bank])
    );

    assign bank_bus[bank].scrub_rebuild = rebuild[bank];
    assign bank_bus[bank].scrub_quarantine = slot_quarantine[bank] || bank_mismatch[bank];
  end

  assign unused_results = ^{scrub_done, scrub_corrected, scrub_uncorrectable, scrub_written};

  // index walker
  khb_scrub_index_walker #(
      .INTERVAL_W(INTERVAL_W),
      .PASS_W(PASS_W)
  ) u_index_walker (
      .clk(clk),
      .rst_n(rst_n),
      .enable(ready),
      .interval(scrub_interval),
      .pass_hold(pass_hold),
      .write_ptr(time_bus.write_ptr),
      .expiry_ptr(time_bus.expiry_ptr),
      .index_bus(index_bus),
      .quarantine(slot_quarantine),
      .slot_valid(slot_valid),
      .slot_index(slot_index),
      .slot_data(slot_data),
      .slot_uncorrectable(slot_uncorrectable),
      .passes(index_passes)
  );

  // accounting audit
  khb_scrub_audit u_audit (
      .clk(clk),
      .rst_n(rst_n),
      .slot_valid(slot_valid),
      .slot_index(slot_index),
      .slot_data(slot_data),
      .slot_uncorrectable(slot_uncorrectable),
      .pass_hold(pass_hold),
      .audit_bus(audit_bus),
      .free_count(free_count),
      .bank_quarantined(bank_quarantined),
      .bank_sweeping(bank_sweeping),
      .bank_mismatch(bank_mismatch)
  );

endmodule
