module khb_cluster_field_count_harness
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
    input logic field_ready
);

  khb_cluster_context_if context_bus ();
  khb_cluster_overflow_if overflow_bus ();
  khb_cluster_field_if field_bus ();

  logic idle;
  logic cluster_field;
  logic raw_field;
  logic empty_field;
  logic parity_error;
  logic vote_disagree;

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
  assign field_bus.ready = field_ready;

  khb_cluster_emitter #(
      .TRIPLICATE(1'b1)
  ) u_emitter (
      .clk(clk),
      .rst_n(rst_n),
      .context_bus(context_bus),
      .overflow_bus(overflow_bus),
      .field_bus(field_bus),
      .idle(idle),
      .cluster_field(cluster_field),
      .raw_field(raw_field),
      .empty_field(empty_field),
      .parity_error(parity_error),
      .vote_disagree(vote_disagree)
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
  localparam int QUEUE_DEPTH = 3;

  logic [QUEUE_DEPTH-1:0] storage_whole;
  logic [QUEUE_DEPTH-1:0] storage_last;
  logic [QUEUE_DEPTH-1:0][WORD_W-1:0] storage_data;

  for (genvar index = 0; index < QUEUE_DEPTH; index++) begin : g_storage
    assign storage_whole[index] = u_emitter.storage[index].whole;
    assign storage_last[index]  = u_emitter.storage[index].last;
    assign storage_data[index]  = u_emitter.storage[index].data;
  end

  khb_cluster_field_ghost u_ghost (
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
      .storage_whole(storage_whole),
      .storage_last(storage_last),
      .storage_data(storage_data),
      .summary_word(u_emitter.summary_word)
  );

endmodule
