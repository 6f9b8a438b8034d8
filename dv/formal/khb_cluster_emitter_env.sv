module khb_cluster_emitter_env
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    // 2 asserts the framing and state facts of the field bus, 1 assumes them
    parameter int ROLE = 2
) (
    input logic clk,
    input logic rst_n,
    input logic check,

    // free inputs in place of the finder and the parser
    input logic handover_valid,
    input logic handover_context,
    input context_t descriptor,
    input seed_t seed,
    input store_word_t store_word,
    input logic overflow_valid,
    input logic overflow_close,
    input cluster_record_t overflow_record,

    // ready driven by the packer or left free
    khb_cluster_field_if field_bus,

    output logic handover_taken,
    output logic [FIELD_COUNT_W-1:0] handover_count,
    output logic fields_begun
);

  localparam int QUEUE_DEPTH = 3;

  khb_cluster_context_if context_bus ();
  khb_cluster_overflow_if overflow_bus ();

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

  assign overflow_bus.valid  = overflow_valid;
  assign overflow_bus.close  = overflow_close;
  assign overflow_bus.record = overflow_record;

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

  assign handover_taken = context_bus.handover_valid && context_bus.handover_ready;
  assign handover_count = descriptor.summary_seen ? descriptor.summary.record_count : '0;

  // event framing on the field bus
  logic [QUEUE_DEPTH-1:0] storage_whole;
  logic [QUEUE_DEPTH-1:0] storage_last;
  logic [QUEUE_DEPTH-1:0][WORD_W-1:0] storage_data;

  logic [WORD_W-1:0] held_summary;

  // queued items and the held summary as the field bus would carry them
  for (genvar index = 0; index < QUEUE_DEPTH; index++) begin : g_storage
    assign storage_whole[index] = u_emitter.frames[index].whole;
    assign storage_last[index] = u_emitter.frames[index].last;
    assign storage_data[index] = framed_word(
        u_emitter.frames[index].word_type,
        u_emitter.frames[index].record_count,
        u_emitter.storage[index]
    );
  end

  assign held_summary = framed_word(
      WORD_SUMMARY, u_emitter.tally.announced, u_emitter.summary_word
  );

  khb_cluster_field_ghost #(
      .ROLE(ROLE)
  ) u_field_ghost (
      .clk(clk),
      .rst_n(rst_n),
      .check(check),
      .handover_taken(handover_taken),
      .handover_count(handover_count),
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
      .summary_word(held_summary),
      .fields_begun(fields_begun)
  );

endmodule
