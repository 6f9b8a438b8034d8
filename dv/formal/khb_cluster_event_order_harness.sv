module khb_cluster_event_order_harness
  import khb_pkg::*;
  import khb_cluster_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic handover_valid,
    input logic handover_context,
    input context_t descriptor,
    input seed_t seed,
    input store_word_t store_word,
    input logic overflow_valid,
    input logic overflow_close,
    input cluster_record_t overflow_record,
    input logic ready,
    input logic service_valid,
    input logic [WORD_W-1:0] service_data,
    input logic out_credit_event,
    input logic out_credit_service
);

  khb_cluster_context_if context_bus ();
  khb_cluster_overflow_if overflow_bus ();
  khb_cluster_field_if field_bus ();
  khb_cluster_field_if bypass_bus ();
  khb_stream_if #(.WIDTH(WORD_W)) packed_words ();
  khb_stream_if #(.WIDTH(WORD_W)) service_words ();

  logic emitter_idle;
  logic cluster_field;
  logic raw_field;
  logic empty_field;
  logic parity_error;
  logic emitter_disagree;
  logic packer_empty;
  logic packer_disagree;
  logic out_valid;
  logic out_channel;
  logic [WORD_W-1:0] out_data;
  logic [1:0] credit_error;
  logic header_sent;
  logic payload_sent;
  logic tx_disagree;

  khb_cluster_context_source u_source (
      .clk(clk),
      .handover_valid(handover_valid),
      .handover_context(handover_context),
      .descriptor(descriptor),
      .seed(seed),
      .store_word(store_word),
      .context_bus(context_bus)
  );

  assign overflow_bus.valid = overflow_valid;
  assign overflow_bus.close = overflow_close;
  assign overflow_bus.record = overflow_record;

  // compressed mode only, so nothing comes from the bypass path
  assign bypass_bus.valid = 1'b0;
  assign bypass_bus.whole = 1'b1;
  assign bypass_bus.data = '0;
  assign bypass_bus.length = '0;
  assign bypass_bus.last = 1'b0;

  assign service_words.valid = service_valid;
  assign service_words.data = service_data;

  khb_cluster_emitter #(
      .TRIPLICATE(1'b1)
  ) u_emitter (
      .clk(clk),
      .rst_n(rst_n),
      .context_bus(context_bus),
      .overflow_bus(overflow_bus),
      .field_bus(field_bus),
      .idle(emitter_idle),
      .cluster_field(cluster_field),
      .raw_field(raw_field),
      .empty_field(empty_field),
      .parity_error(parity_error),
      .vote_disagree(emitter_disagree)
  );

  khb_cluster_packer #(
      .TRIPLICATE(1'b1)
  ) u_packer (
      .clk(clk),
      .rst_n(rst_n),
      .field_bus(field_bus),
      .bypass_bus(bypass_bus),
      .word_bus(packed_words),
      .empty(packer_empty),
      .vote_disagree(packer_disagree)
  );

  khb_cluster_tx #(
      .TRIPLICATE(1'b1)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .event_bus(packed_words),
      .service_bus(service_words),
      .out_valid(out_valid),
      .out_channel(out_channel),
      .out_data(out_data),
      .out_credit_event(out_credit_event),
      .out_credit_service(out_credit_service),
      .credit_error(credit_error),
      .header_sent(header_sent),
      .payload_sent(payload_sent),
      .vote_disagree(tx_disagree)
  );

  // reset in the first cycle
  logic initialized;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  // the finder stores only words taken as headers and summaries
  always_comb begin
    if (!initialized) begin
      assume (!rst_n);
    end
    if (handover_valid) begin
      assume (descriptor.header.word_type == WORD_HEADER);
      assume (!descriptor.summary_seen || descriptor.summary.word_type == WORD_SUMMARY);
    end
  end

  // event framing on the field bus
  localparam int FIELD_QUEUE_DEPTH = 3;

  logic [FIELD_QUEUE_DEPTH-1:0] field_whole;
  logic [FIELD_QUEUE_DEPTH-1:0] field_last;
  logic [FIELD_QUEUE_DEPTH-1:0][WORD_W-1:0] field_data;

  for (genvar index = 0; index < FIELD_QUEUE_DEPTH; index++) begin : g_fields
    assign field_whole[index] = u_emitter.storage[index].whole;
    assign field_last[index]  = u_emitter.storage[index].last;
    assign field_data[index]  = u_emitter.storage[index].data;
  end

  khb_cluster_field_ghost u_field_ghost (
      .clk(clk),
      .rst_n(rst_n),
      .check(initialized && rst_n),
      .handover_taken(context_bus.handover_valid && context_bus.handover_ready),
      .handover_count(descriptor.summary_seen ? descriptor.summary.record_count : '0),
      .field_valid(field_bus.valid),
      .field_ready(field_bus.ready),
      .field_whole(field_bus.whole),
      .field_last(field_bus.last),
      .field_data(field_bus.data),
      .phase(u_emitter.walk.phase),
      .announced_count(u_emitter.tally.announced),
      .sent_count(u_emitter.tally.sent),
      .stage_valid(u_emitter.stage.valid),
      .stage_last(u_emitter.stage.last),
      .queue_write(u_emitter.queue.write_index),
      .queue_read(u_emitter.queue.read_index),
      .queue_count(u_emitter.queue.count),
      .storage_whole(field_whole),
      .storage_last(field_last),
      .storage_data(field_data),
      .summary_word(u_emitter.summary_word)
  );

  // words on the output link
  localparam int WORD_QUEUE_DEPTH = 4;

  logic [WORD_QUEUE_DEPTH-1:0][WORD_W-1:0] word_data;
  logic event_end;

  for (genvar index = 0; index < WORD_QUEUE_DEPTH; index++) begin : g_words
    assign word_data[index] = u_packer.storage[index];
  end

  khb_cluster_word_ghost u_word_ghost (
      .clk(clk),
      .rst_n(rst_n),
      .check(initialized && rst_n),
      .item_taken(field_bus.valid && field_bus.ready),
      .item_whole(field_bus.whole),
      .item_last(field_bus.last),
      .item_length(field_bus.length),
      .item_data(field_bus.data),
      .out_valid(out_valid),
      .out_channel(out_channel),
      .out_data(out_data),
      .packer_open(u_packer.control.open),
      .packer_fill(u_packer.control.fill),
      .queue_write(u_packer.queue.write_index),
      .queue_read(u_packer.queue.read_index),
      .queue_count(u_packer.queue.count),
      .storage_data(word_data),
      .event_end(event_end)
  );

  // packer open flag for the induction, set once the first field of an event has passed
  always_comb begin
    if (initialized && rst_n) begin
      assert (u_word_ghost.open == (u_field_ghost.expected == 2'd2 &&
                                    u_field_ghost.fields_left !=
                                    u_field_ghost.announced[u_field_ghost.ahead_read]));
    end
  end

  always_comb begin
    if (initialized && rst_n) begin
      cover (event_end && u_packer.queue.count == 3'd2);
    end
  end

endmodule
