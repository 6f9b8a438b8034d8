module khb_bank_scrub
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic scrub_data_grant,
    input logic scrub_link_grant,
    input logic scrub_link,
    input logic [ENTRY_W-1:0] scrub_entry,
    input logic data_write,
    input logic [ENTRY_W-1:0] data_write_address,
    input logic link_write,
    input logic [ENTRY_W-1:0] link_write_address,
    input logic data2_corrected,
    input logic data2_uncorrectable,
    input record_t data2_record,
    input logic link2_corrected,
    input logic link2_uncorrectable,
    input link_t link2_link,
    input logic data_port_free,
    input logic link_port_free,
    output logic writeback_data_grant,
    output logic writeback_link_grant,
    output logic [ENTRY_W-1:0] writeback_entry,
    output logic [RECORD_W-1:0] writeback_data,
    output logic scrub_room,
    output logic scrub_done,
    output logic scrub_corrected,
    output logic scrub_uncorrectable,
    output logic scrub_written
);

  localparam int SCRUB_DEPTH = 2;

  // scrub pipeline and write-back queue
  logic scrub1_valid;
  logic scrub1_link;
  logic [ENTRY_W-1:0] scrub1_entry;
  logic scrub1_hit;
  logic scrub2_valid;
  logic scrub2_link;
  logic [ENTRY_W-1:0] scrub2_entry;
  logic scrub2_written;
  logic scrub2_hit;
  logic scrub2_corrected;
  logic scrub2_uncorrectable;
  logic [RECORD_W-1:0] scrub2_data;
  logic scrub2_writeback;
  logic scrub2_stays;
  logic scrub2_done;
  logic [SCRUB_DEPTH-1:0] scrub_queued;
  logic [SCRUB_DEPTH-1:0] scrub_queue_link;
  logic [SCRUB_DEPTH-1:0][ENTRY_W-1:0] scrub_queue_entry;
  logic [SCRUB_DEPTH-1:0] scrub_queue_corrected;
  logic [SCRUB_DEPTH-1:0] scrub_queue_uncorrectable;
  logic [SCRUB_DEPTH-1:0] scrub_queue_written;
  logic [SCRUB_DEPTH-1:0][RECORD_W-1:0] scrub_queue_data;
  logic [SCRUB_DEPTH-1:0] scrub_queue_hit;
  logic scrub_queue_leave;
  logic scrub_queue_slot;
  logic writeback_request;
  logic [2:0] scrub_in_flight;

  // write-back ahead of new scrub reads
  assign writeback_request = scrub_queued[0] && scrub_queue_corrected[0] &&
      !scrub_queue_uncorrectable[0] && !scrub_queue_written[0];
  assign writeback_data_grant = writeback_request && !scrub_queue_link[0] && data_port_free;
  assign writeback_link_grant = writeback_request && scrub_queue_link[0] && link_port_free;
  assign writeback_entry = scrub_queue_entry[0];
  assign writeback_data = scrub_queue_data[0];

  assign scrub_in_flight = 3'(scrub1_valid) + 3'(scrub2_stays) + 3'(scrub_queued[0]) +
      3'(scrub_queued[1]);
  assign scrub_room = scrub_in_flight <= 3'd1;

  // scrub stage one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub1_valid <= 1'b0;
    end else begin
      scrub1_valid <= scrub_data_grant || scrub_link_grant;
    end
  end

  always_ff @(posedge clk) begin
    scrub1_link  <= scrub_link;
    scrub1_entry <= scrub_entry;
  end

  assign scrub1_hit = scrub1_link ? link_write && link_write_address == scrub1_entry :
                                    data_write && data_write_address == scrub1_entry;

  // scrub stage two
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub2_valid <= 1'b0;
    end else begin
      scrub2_valid <= scrub1_valid;
    end
  end

  always_ff @(posedge clk) begin
    scrub2_link <= scrub1_link;
    scrub2_entry <= scrub1_entry;
    scrub2_written <= scrub1_hit;
  end

  assign scrub2_corrected = scrub2_link ? link2_corrected : data2_corrected;
  assign scrub2_uncorrectable = scrub2_link ? link2_uncorrectable : data2_uncorrectable;
  assign scrub2_data = scrub2_link ? RECORD_W'(link2_link) : data2_record;

  always_comb begin
    scrub2_hit = data_write && data_write_address == scrub2_entry;
    if (scrub2_link) begin
      scrub2_hit = link_write && link_write_address == scrub2_entry;
    end
    scrub2_hit = scrub2_hit || scrub2_written;
  end

  assign scrub2_writeback = scrub2_corrected && !scrub2_uncorrectable;

  // Results stay in order, so a result joins the queue whenever the queue is not empty.
  assign scrub2_stays = scrub2_valid && (scrub2_writeback || scrub_queued[0]);
  assign scrub2_done = scrub2_valid && !scrub2_stays;
  assign scrub_queue_leave = scrub_queued[0] &&
      (!writeback_request || writeback_data_grant || writeback_link_grant);
  assign scrub_queue_slot = scrub_queue_leave ? scrub_queued[1] : scrub_queued[0];

  always_comb begin
    for (int index = 0; index < SCRUB_DEPTH; index++) begin
      scrub_queue_hit[index] = scrub_queue_link[index] ?
          link_write && link_write_address == scrub_queue_entry[index] :
          data_write && data_write_address == scrub_queue_entry[index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_queued <= '0;
    end else begin
      if (scrub_queue_leave) begin
        scrub_queued[0] <= scrub_queued[1] || (scrub2_stays && scrub_queued[0]);
        scrub_queued[1] <= scrub2_stays && scrub_queued[1];
      end else if (scrub2_stays) begin
        scrub_queued[scrub_queue_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < SCRUB_DEPTH; index++) begin
      scrub_queue_written[index] <= scrub_queue_written[index] || scrub_queue_hit[index];
    end
    if (scrub_queue_leave) begin
      scrub_queue_link[0] <= scrub_queue_link[1];
      scrub_queue_entry[0] <= scrub_queue_entry[1];
      scrub_queue_corrected[0] <= scrub_queue_corrected[1];
      scrub_queue_uncorrectable[0] <= scrub_queue_uncorrectable[1];
      scrub_queue_written[0] <= scrub_queue_written[1] || scrub_queue_hit[1];
      scrub_queue_data[0] <= scrub_queue_data[1];
    end
    if (scrub2_stays) begin
      scrub_queue_link[scrub_queue_slot] <= scrub2_link;
      scrub_queue_entry[scrub_queue_slot] <= scrub2_entry;
      scrub_queue_corrected[scrub_queue_slot] <= scrub2_corrected;
      scrub_queue_uncorrectable[scrub_queue_slot] <= scrub2_uncorrectable;
      scrub_queue_written[scrub_queue_slot] <= scrub2_hit;
      scrub_queue_data[scrub_queue_slot] <= scrub2_data;
    end
  end

  // results to the scrubber
  assign scrub_done = scrub2_done || scrub_queue_leave;
  assign scrub_corrected = scrub_queue_leave ? scrub_queue_corrected[0] : scrub2_corrected;
  assign scrub_uncorrectable = scrub_queue_leave ? scrub_queue_uncorrectable[0] :
      scrub2_uncorrectable;
  assign scrub_written = scrub_queue_leave && scrub_queue_written[0] &&
      scrub_queue_corrected[0] && !scrub_queue_uncorrectable[0];

endmodule
