module khb_bank_scrub
  import khb_pkg::*;
#(
    parameter int WIDTH = RECORD_W
) (
    input logic clk,
    input logic rst_n,
    input logic scrub_grant,
    input logic [ENTRY_W-1:0] scrub_entry,
    input logic write,
    input logic [ENTRY_W-1:0] write_address,
    input logic read_corrected,
    input logic read_uncorrectable,
    input logic [WIDTH-1:0] read_data,
    input logic port_free,
    output logic writeback_grant,
    output logic [ENTRY_W-1:0] writeback_entry,
    output logic [WIDTH-1:0] writeback_data,
    output logic scrub_room,
    output logic scrub_done,
    output logic scrub_corrected,
    output logic scrub_uncorrectable,
    output logic scrub_written
);

  localparam int SCRUB_DEPTH = 2;

  // scrub pipeline and write-back queue
  logic scrub1_valid;
  logic [ENTRY_W-1:0] scrub1_entry;
  logic scrub1_hit;
  logic scrub2_valid;
  logic [ENTRY_W-1:0] scrub2_entry;
  logic scrub2_written;
  logic scrub2_hit;
  logic scrub2_writeback;
  logic scrub2_stays;
  logic scrub2_done;
  logic [SCRUB_DEPTH-1:0] scrub_queued;
  logic [SCRUB_DEPTH-1:0][ENTRY_W-1:0] scrub_queue_entry;
  logic [SCRUB_DEPTH-1:0] scrub_queue_corrected;
  logic [SCRUB_DEPTH-1:0] scrub_queue_uncorrectable;
  logic [SCRUB_DEPTH-1:0] scrub_queue_written;
  logic [SCRUB_DEPTH-1:0][WIDTH-1:0] scrub_queue_data;
  logic [SCRUB_DEPTH-1:0] scrub_queue_hit;
  logic scrub_queue_leave;
  logic scrub_queue_slot;
  logic writeback_request;
  logic [2:0] scrub_in_flight;

  // write-back ahead of new scrub reads
  assign writeback_request = scrub_queued[0] && scrub_queue_corrected[0] &&
      !scrub_queue_uncorrectable[0] && !scrub_queue_written[0];
  assign writeback_grant = writeback_request && port_free;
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
      scrub1_valid <= scrub_grant;
    end
  end

  always_ff @(posedge clk) begin
    scrub1_entry <= scrub_entry;
  end

  assign scrub1_hit = write && write_address == scrub1_entry;

  // scrub stage two
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub2_valid <= 1'b0;
    end else begin
      scrub2_valid <= scrub1_valid;
    end
  end

  always_ff @(posedge clk) begin
    scrub2_entry   <= scrub1_entry;
    scrub2_written <= scrub1_hit;
  end

  assign scrub2_hit = (write && write_address == scrub2_entry) || scrub2_written;
  assign scrub2_writeback = read_corrected && !read_uncorrectable;

  // Results stay in order, so a result joins the queue whenever the queue is not empty.
  assign scrub2_stays = scrub2_valid && (scrub2_writeback || scrub_queued[0]);
  assign scrub2_done = scrub2_valid && !scrub2_stays;
  assign scrub_queue_leave = scrub_queued[0] && (!writeback_request || writeback_grant);
  assign scrub_queue_slot = scrub_queue_leave ? scrub_queued[1] : scrub_queued[0];

  always_comb begin
    for (int index = 0; index < SCRUB_DEPTH; index++) begin
      scrub_queue_hit[index] = write && write_address == scrub_queue_entry[index];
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
      scrub_queue_entry[0] <= scrub_queue_entry[1];
      scrub_queue_corrected[0] <= scrub_queue_corrected[1];
      scrub_queue_uncorrectable[0] <= scrub_queue_uncorrectable[1];
      scrub_queue_written[0] <= scrub_queue_written[1] || scrub_queue_hit[1];
      scrub_queue_data[0] <= scrub_queue_data[1];
    end
    if (scrub2_stays) begin
      scrub_queue_entry[scrub_queue_slot] <= scrub2_entry;
      scrub_queue_corrected[scrub_queue_slot] <= read_corrected;
      scrub_queue_uncorrectable[scrub_queue_slot] <= read_uncorrectable;
      scrub_queue_written[scrub_queue_slot] <= scrub2_hit;
      scrub_queue_data[scrub_queue_slot] <= read_data;
    end
  end

  // results to the scrubber
  assign scrub_done = scrub2_done || scrub_queue_leave;
  assign scrub_corrected = scrub_queue_leave ? scrub_queue_corrected[0] : read_corrected;
  assign scrub_uncorrectable = scrub_queue_leave ? scrub_queue_uncorrectable[0] :
      read_uncorrectable;
  assign scrub_written = scrub_queue_leave && scrub_queue_written[0] &&
      scrub_queue_corrected[0] && !scrub_queue_uncorrectable[0];

endmodule
