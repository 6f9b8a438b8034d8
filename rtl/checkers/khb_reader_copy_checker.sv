module khb_reader_copy_checker
  import khb_pkg::*;
#(
    localparam int BUFFER_POINTER_W = EVENT_INDEX_W + 1,
    localparam int EVENT_DATA_W = 1 + COLUMN_W + RECORD_W,
    localparam int RUN_DATA_W = EVENT_COUNT_W + NUM_COLUMNS + 1
) (
    input logic clk,
    input logic rst_n,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic fetch_known,
    input logic [CROSSING_W-1:0] fetch_slot,
    input logic fetch_granted,
    input logic slot_load,
    input list_t [NUM_BANKS-1:0] slot_list,
    input column_counts_t slot_counts,
    input logic slot_counts_uncorrectable,
    input logic issue_parity,
    input logic run_done,
    input logic drain_parity,
    input logic [NUM_BANKS-1:0] bank_read_valid,
    input logic [NUM_BANKS-1:0][ENTRY_W-1:0] bank_read_entry,
    input logic response_valid,
    input logic [BANK_W-1:0] response_bank,
    input logic response_parity,
    input record_t [NUM_BANKS-1:0] bank_response_record,
    input logic [NUM_BANKS-1:0] bank_response_record_error,
    input link_t [NUM_BANKS-1:0] bank_response_link,
    input logic [NUM_BANKS-1:0] bank_response_link_error,
    input logic buffer_write,
    input logic [EVENT_INDEX_W-1:0] buffer_write_address,
    input logic [EVENT_DATA_W-1:0] buffer_write_word,
    input logic [BUFFER_POINTER_W-1:0] buffer_head,
    input logic [BUFFER_POINTER_W-1:0] run_start,
    input logic [RUN_DATA_W-1:0] run_write_word,
    input logic finish_held,
    input logic held_valid,
    input logic held_ready,
    input list_t [NUM_BANKS-1:0] held_list,
    input logic [NUM_BANKS-1:0] held_list_bad,
    input column_counts_t held_counts,
    input logic held_counts_bad,
    input list_t [NUM_BANKS-1:0] drain_lists,
    input logic store_read,
    input logic [RUN_INDEX_W-1:0] store_read_index,
    input logic store_write,
    input logic [RUN_INDEX_W-1:0] store_write_index
);

  localparam int RUN_SLOTS = 2;
  localparam int COPY_COUNT_W = SLOT_COUNT_W + 1;

  // A clock edge can come at time zero, before reset has been applied, so the checks wait
  // for the first reset cycle.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Every run is kept under the parity of its walk. The run being walked and the run
  // waiting for its last responses never share one.
  logic [RUN_SLOTS-1:0][NUM_BANKS-1:0][LIST_COUNT_W-1:0] listed;
  logic [RUN_SLOTS-1:0][NUM_BANKS-1:0][LIST_COUNT_W-1:0] reads;
  logic [RUN_SLOTS-1:0][NUM_BANKS-1:0][ENTRY_W-1:0] expected_entry;
  logic [RUN_SLOTS-1:0][NUM_COLUMNS-1:0][SLOT_COUNT_W-1:0] counts;
  logic [RUN_SLOTS-1:0][NUM_COLUMNS-1:0][COPY_COUNT_W-1:0] written;
  logic [RUN_SLOTS-1:0][NUM_COLUMNS-1:0] capped;
  logic [RUN_SLOTS-1:0] counts_bad;
  logic [RUN_SLOTS-1:0][EVENT_COUNT_W-1:0] writes;
  logic [RUN_SLOTS-1:0][BUFFER_POINTER_W-1:0] first_place;
  logic load_parity;
  link_t response_link;
  logic response_link_error;
  logic [EVENT_DATA_W-1:0] response_word;

  assign load_parity = !issue_parity;
  assign response_link = bank_response_link[response_bank];
  assign response_link_error = bank_response_link_error[response_bank];
  assign response_word = {
    bank_response_record_error[response_bank],
    response_link.column,
    bank_response_record[response_bank]
  };

  always_ff @(posedge clk) begin
    if (slot_load) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        listed[load_parity][bank] <= slot_list[bank].count;
        reads[load_parity][bank] <= '0;
        expected_entry[load_parity][bank] <= slot_list[bank].head;
      end
      counts[load_parity] <= slot_counts;
      written[load_parity] <= '0;
      capped[load_parity] <= '0;
      counts_bad[load_parity] <= slot_counts_uncorrectable;
      writes[load_parity] <= '0;
    end

    // walk reads
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_read_valid[bank]) begin
        reads[issue_parity][bank] <= reads[issue_parity][bank] + 1'b1;
      end
    end

    // responses
    if (response_valid) begin
      if (!response_link_error) begin
        expected_entry[response_parity][response_bank] <= response_link.next;
      end
      if (buffer_write) begin
        writes[response_parity] <= writes[response_parity] + 1'b1;
        written[response_parity][response_link.column] <=
            written[response_parity][response_link.column] + 1'b1;
        if (writes[response_parity] == '0) begin
          first_place[response_parity] <= buffer_head;
        end
      end else if (!response_link_error) begin
        capped[response_parity][response_link.column] <= 1'b1;
      end
    end
  end

  // descriptor of the finished run
  logic [EVENT_COUNT_W-1:0] run_length;
  logic [NUM_COLUMNS-1:0] run_truncated;
  logic run_error;
  logic [NUM_COLUMNS-1:0] uncopied;
  logic unused_descriptor;

  assign {run_length, run_truncated, run_error} = run_write_word;
  assign unused_descriptor = run_error;

  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      if (counts_bad[drain_parity]) begin
        uncopied[column] = capped[drain_parity][column];
      end else begin
        uncopied[column] = written[drain_parity][column] <
            COPY_COUNT_W'(counts[drain_parity][column]);
      end
    end
  end

  // walks read each listed entry once, along the links
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    read_within_list :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        bank_read_valid[bank] |-> reads[issue_parity][bank] < listed[issue_parity][bank]);

    // a read issued as the previous response of its bank arrives takes that response's link
    read_follows_links :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        bank_read_valid[bank] |-> bank_read_entry[bank] == ((response_valid &&
        response_parity == issue_parity && response_bank == BANK_W'(bank) &&
        !bank_response_link_error[bank]) ? bank_response_link[bank].next :
        expected_entry[issue_parity][bank]));
  end

  // a kept record is written once, as the bank gave it
  record_written_as_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      response_valid && buffer_write |->
      buffer_write_word == response_word &&
      buffer_write_address == buffer_head[EVENT_INDEX_W-1:0]);

  // the descriptor spans exactly the records of its run and flags every record not copied
  run_spans_its_records :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      run_done |-> run_length == writes[drain_parity] &&
      (writes[drain_parity] == '0 || run_start == first_place[drain_parity]));

  run_flags_uncopied_columns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      run_done |-> (uncopied & ~run_truncated) == '0);

  // slot reads
  slot_read_before_deadline :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fetch_granted |-> CROSSING_W'(write_ptr - fetch_slot) < CROSSING_W'(SLOT_DEADLINE));

  next_slot_not_late :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fetch_known |-> CROSSING_W'(write_ptr - fetch_slot) < CROSSING_W'(SLOT_DEADLINE));

  store_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      store_read && store_write |-> store_read_index != store_write_index);

  // held return
  held_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      held_valid && !held_ready |=> held_valid && $stable(
      {held_list, held_list_bad, held_counts, held_counts_bad}
  ));

  held_return_carries_lists :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      run_done && finish_held |=> held_valid && held_list == $past(
      drain_lists
  ));

endmodule

bind khb_crossing_reader khb_reader_copy_checker u_copy_checker (
    .clk(clk),
    .rst_n(rst_n),
    .write_ptr(write_ptr),
    .fetch_known(fetch_known),
    .fetch_slot(fetch_slot),
    .fetch_granted(fetch_granted),
    .slot_load(slot_load),
    .slot_list(slot_data.list),
    .slot_counts(slot_data.column_count),
    .slot_counts_uncorrectable(slot_uncorrectable.column_count),
    .issue_parity(issue_parity),
    .run_done(run_done),
    .drain_parity(drain_parity),
    .bank_read_valid(bank_read_valid),
    .bank_read_entry(bank_read_entry),
    .response_valid(pipe2.valid),
    .response_bank(pipe2.bank),
    .response_parity(pipe2.parity),
    .bank_response_record(bank_response_record),
    .bank_response_record_error(bank_response_record_error),
    .bank_response_link(bank_response_link),
    .bank_response_link_error(bank_response_link_error),
    .buffer_write(buffer_write),
    .buffer_write_address(buffer_write_address),
    .buffer_write_word(buffer_write_codeword[EVENT_DATA_W-1:0]),
    .buffer_head(buffer_head),
    .run_start(run_start),
    .run_write_word(run_write_codeword[RUN_DATA_W-1:0]),
    .finish_held(finish_held),
    .held_valid(held_valid),
    .held_ready(held_ready),
    .held_list(held_list),
    .held_list_bad(held_list_bad),
    .held_counts(held_counts),
    .held_counts_bad(held_counts_bad),
    .drain_lists(drain_info.lists),
    .store_read(store_read),
    .store_read_index(stage_index),
    .store_write(slot_arrives),
    .store_write_index(request_index)
);
